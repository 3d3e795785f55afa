.. ============================================================================
.. design_review.rst
.. Failing cases found in the plan and their fixes
.. ============================================================================

========================
Fluela-IFU design review
========================

1 Findings
==========

Before design work started, the plan of the front end was broken down by
working concrete cases through it: operations that meet on the same state,
full queues, errors and resets in mid-operation, and the cycle and
throughput budgets. Findings DR-1 to DR-13 come from that review. A second
pass over the plan found the cases R2-1 to R2-6. Each fix has been made in
the plan and is stated as a rule in doc/architecture.rst or
doc/interface.rst. The last column names the test or run that shows the
case, all of which run in ``make test`` unless another target is named, and
says where no test exists yet, in most cases because the uop cache is not
built.

The findings are listed in the following table.

=====  ======================================  ============  ====================================  ============================================
id     failing case                            severity      fix                                   test or run
=====  ======================================  ============  ====================================  ============================================
DR-1   A 12-instruction loop of 4-byte         high, target  The predictor reads three             Predictor unit test, case dr1 (three windows
       instructions that starts at byte 20,    missed        consecutive windows per cycle from    a cycle at every 4-byte loop-head offset).
       24 or 28 spans three windows. At two                  four banks and writes up to three     The top-level hot-loop test at each offset
       windows per cycle it needs two                        FTQ entries.                          is not yet written, because the target needs
       prediction cycles (6.0 uops per cycle,                                                      the uop cache.
       5.5 with one fused pair), and training
       takes further cycles.
DR-2   With the uop-cache data banked by set,  high, target  Data banked by way, two way reads     Not yet written (uop cache not built).
       the two ways of a 12-uop window sit in  missed        per cycle, and a fill victim that
       one bank and need two cycles.                         avoids the ways filled just before.
DR-3   Uops are packed in cycle 2 but the      high,         A trim stage in cycle 4 after BP2.    Not yet written (uop cache not built).
       entry end is final only after BP2 in    wrong-path    The uop-cache latency is 5 cycles
       cycle 3, so uops past a taken branch    uops          with no spare stage.
       found by BP2 reach rename.
DR-4   The 16 data macros hold exactly the 32  medium,       A 64 x 8 parity flop array beside     Fetch unit test, tag and data parity
       KiB of data, so data parity has no      feature       each macro, written by the same       injection, and top test parity.
       storage.                                missing       fill.
DR-5   A look-ahead hit goes stale when a      high, wrong   Look-ahead marks are hints. A         Not yet written at the top (uop cache not
       fill or an inclusion invalidation       uops or hang  delivery check in cycle 4 uses the    built).
       replaces the marked ways before                       current tags and falls back to the
       delivery.                                             legacy path from the entry start.
DR-6   A look-ahead cannot know the entry      high, wrong   The exit vtype is part of the tag     Not yet written at the top (uop cache not
       vtype. A vsetvli in one entry changes   uops          and is compared at delivery, and a    built).
       LMUL, and the next entry, looked up in                mismatch falls back to the legacy
       the same cycle, delivers one uop where                path.
       four are needed.
DR-7   Several entries of a cold loop miss     high,         A commit replaces any way that holds  Not yet written at the top (uop cache not
       before the first fill commits, so two   repeated      the same window and entry parcel.     built).
       ways hold one window and both hit.      uops
DR-8   After a uop-cache delivery of a         high, lost    Carry-out flag per window, legacy     Aligner unit test (carried halves across
       carried first half, the legacy path     instructions  fetch from parcel -1 by reading the   windows and pages) and top test
       decodes the second half as an                         previous window again, carried-in     straddle_fault. A switch from a hit to a
       instruction start. A window holding                   entry in the tag, and windows with    miss is not yet written (uop cache not
       only a first half is never cached.                    no uops cached with carry-out set.    built).
DR-9   A false BTB hit or an unpredicted       high, lost    A per-way mask of control-transfer    Decode unit test (early redirect, false
       direct jump in a window delivered from  instructions  ends and direct jumps. Such entries   hit). The uop-cache case is not yet written.
       the uop cache is never checked, and                   count as misses so that the decoder
       the rest of the window is lost.                       redirects.
DR-10  An entry cracked under a returned       high, wrong   Such entries are not filled, vector   Sequencer unit test (vsetvl stall, return,
       vtype is cached and hits under another  crack counts  lookups miss while vtype is unknown,  restore). The cached-window case is not yet
       vtype. A return from an older vsetvl                  and a return applies only to the      written.
       overwrites a younger vtype setter.                    youngest setter.
DR-11  A window read from a line that is       high, stale   (set, way) travels with each window,  Fetch unit test (invalidation racing a
       invalidated before its fill commits is  instructions  broadcasts mark windows in flight,    fill), top tests inval_fetch, inval_fill,
       cached anyway, and a fill in flight at                and the fill buffer is dropped on     inval_retry, fence_i_line and sfence_remap,
       sfence.vma caches code of the old                     fence.i and sfence.vma.               and the protocol models (make model).
       translation.
DR-12  With the stack tracker disabled while   high, wrong   A disabled tracker still emits one    Stack-tracker unit test (disable with a
       the delta is not zero, later sp-based   address       sync uop for a nonzero delta and      nonzero delta).
       stores are no longer rebased.                         then holds zero.
DR-13  After a reset of the block alone, a     high, wrong   The walker and the L2 port are reset  Fetch unit test and top tests reset_traffic
       walk response or R burst from before    instructions  with the block, and a response        (a fill outstanding) and reset_walk (a walk
       the reset answers the first request                   without a request is asserted.        and a fill outstanding, redirect in the
       after it.                                                                                   first cycle after reset).
R2-1   An interrupt or breakpoint at an        high, wrong   Traps and refetches echo the delta    Top tests sp_adjust_trap (refetch at stack
       unretired ``addi sp, sp, -32`` echoes   sp            and vtype after the last retired      adjustments) and trap_sp_adjust (trap at an
       the delta after it, and the addi runs                 uop. A sync uop retires separately,   unretired addi sp with a handler and xret),
       again after xret. A squashed sync uop                 before its instruction.               both with the echoed delta.
       loses an adjustment.
R2-2   A mispredict after a vsetvl whose       high, hang    Unknown vtype carries the vsetvl's    Sequencer unit test (restore of an unknown
       return was already used restores an                   tag, returns are kept while a live    vtype whose return has arrived).
       unknown vtype that no return will                     uop or entry carries the tag, and a
       resolve.                                              restored unknown state uses them.
R2-3   One uop per vector register cannot      high, wrong   Cracks follow data dependencies       Sequencer unit test (crack sequences and
       express operations with more than       results       through temporary vector registers,   counts), and the reference model checks the
       three sources (masked multiply-add,                   so no uop reads more than three       counts of every vector instruction in the
       gather).                                              registers.                            top tests.
R2-4   On the uop-cache path the tracker       high, wrong   The delta after each uop is kept in   Not yet written (uop cache not built).
       counts uops that cycle 4 trims away,    address       cycle 3, and cycle 4 forwards the
       and a trimmed instruction's sync uop                  delta after the last kept uop to the
       can be lost.                                          tracker before its next group.
R2-5   A hit shortened by a taken branch       high, wrong   A shortened hit clears carry-out and  Not yet written (uop cache not built).
       applies the exit vtype and carry-out    crack counts  takes the exit vtype from the last
       of the whole cached window.                           vtype setter kept, else the entry
                                                             vtype.
R2-6   ``lui`` or ``auipc`` with 0x80000 and   high, wrong   Such a pair is not fused.             Fusion unit test (lui 0x80000 with a
       a negative low immediate needs a        value                                               negative low immediate) and top test
       33-bit fused immediate.                                                                     fusion_sp.
=====  ======================================  ============  ====================================  ============================================
