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
doc/interface.rst. The last column names the test or run meant to show the
case. A test marked "planned" is being written with its unit, and "not yet
written" means that no test exists yet, in most cases because the unit is
not built.

The findings are listed in the following table.

=====  ======================================  ============  ====================================  ==============================
id     failing case                            severity      fix                                   test or run
=====  ======================================  ============  ====================================  ==============================
DR-1   A 12-instruction loop of 4-byte         high, target  The predictor reads three             planned in the predictor unit
       instructions that starts at byte 20,    missed        consecutive windows per cycle from    test (three windows per cycle,
       24 or 28 spans three windows. At two                  four banks and writes up to three     bubbles). The hot-loop
       windows per cycle it needs two                        FTQ entries.                          throughput test at each
       prediction cycles (6.0 uops per cycle,                                                      loop-head offset is not yet
       5.5 with one fused pair), and training                                                      written.
       takes further cycles.
DR-2   With the uop-cache data banked by set,  high, target  Data banked by way, two way reads     not yet written (uop cache not
       the two ways of a 12-uop window sit in  missed        per cycle, and a fill victim that     built)
       one bank and need two cycles.                         avoids the ways filled just before.
DR-3   Uops are packed in cycle 2 but the      high,         A trim stage in cycle 4 after BP2.    not yet written (uop cache not
       entry end is final only after BP2 in    wrong-path    The uop-cache latency is 5 cycles     built)
       cycle 3, so uops past a taken branch    uops          with no spare stage.
       found by BP2 reach rename.
DR-4   The 16 data macros hold exactly the 32  medium,       A 64 x 8 parity flop array beside     planned in the fetch unit test
       KiB of data, so data parity has no      feature       each macro, written by the same       (parity injection)
       storage.                                missing       fill.
DR-5   A look-ahead hit goes stale when a      high, wrong   Look-ahead marks are hints. A         not yet written (uop cache not
       fill or an inclusion invalidation       uops or hang  delivery check in cycle 4 uses the    built)
       replaces the marked ways before                       current tags and falls back to the
       delivery.                                             legacy path from the entry start.
DR-6   A look-ahead cannot know the entry      high, wrong   The exit vtype is part of the tag     not yet written (uop cache not
       vtype. A vsetvli in one entry changes   uops          and is compared at delivery, and a    built)
       LMUL, and the next entry, looked up in                mismatch falls back to the legacy
       the same cycle, delivers one uop where                path.
       four are needed.
DR-7   Several entries of a cold loop miss     high,         A commit replaces any way that holds  not yet written (uop cache not
       before the first fill commits, so two   repeated      the same window and entry parcel.     built)
       ways hold one window and both hit.      uops
DR-8   After a uop-cache delivery of a         high, lost    Carry-out flag per window, legacy     planned in the aligner unit
       carried first half, the legacy path     instructions  fetch from parcel -1 by reading the   test (carry). A test of a
       decodes the second half as an                         previous window again, carried-in     switch from a hit to a miss is
       instruction start. A window holding                   entry in the tag, and windows with    not yet written.
       only a first half is never cached.                    no uops cached with carry-out set.
DR-9   A false BTB hit or an unpredicted       high, lost    A per-way mask of control-transfer    planned in the decode unit
       direct jump in a window delivered from  instructions  ends and direct jumps. Such entries   test (early redirect). The
       the uop cache is never checked, and                   count as misses so that the decoder   uop-cache case is not yet
       the rest of the window is lost.                       redirects.                            written.
DR-10  An entry cracked under a returned       high, wrong   Such entries are not filled, vector   planned in the sequencer unit
       vtype is cached and hits under another  crack counts  lookups miss while vtype is unknown,  test (vsetvl cases). The
       vtype. A return from an older vsetvl                  and a return applies only to the      cached-window case is not yet
       overwrites a younger vtype setter.                    youngest setter.                      written.
DR-11  A window read from a line that is       high, stale   (set, way) travels with each window,  planned in the fetch unit test
       invalidated before its fill commits is  instructions  broadcasts mark windows in flight,    (invalidation racing a fill)
       cached anyway, and a fill in flight at                and the fill buffer is dropped on     and in the protocol model run.
       sfence.vma caches code of the old                     fence.i and sfence.vma.               sfence.vma with a remapped
       translation.                                                                                page is not yet written.
DR-12  With the stack tracker disabled while   high, wrong   A disabled tracker still emits one    not yet written (tracker not
       the delta is not zero, later sp-based   address       sync uop for a nonzero delta and      built)
       stores are no longer rebased.                         then holds zero.
DR-13  After a reset of the block alone, a     high, wrong   The walker and the L2 port are reset  planned in the fetch unit test
       walk response or R burst from before    instructions  with the block, and a response        (reset with a walk and a fill
       the reset answers the first request                   without a request is asserted.        outstanding)
       after it.
R2-1   An interrupt or breakpoint at an        high, wrong   Traps and refetches echo the delta    not yet written (tracker not
       unretired ``addi sp, sp, -32`` echoes   sp            and vtype after the last retired      built)
       the delta after it, and the addi runs                 uop. A sync uop retires separately,
       again after xret. A squashed sync uop                 before its instruction.
       loses an adjustment.
R2-2   A mispredict after a vsetvl whose       high, hang    Unknown vtype carries the vsetvl's    planned in the sequencer unit
       return was already used restores an                   tag, returns are kept while a live    test (vsetvl cases)
       unknown vtype that no return will                     uop or entry carries the tag, and a
       resolve.                                              restored unknown state uses them.
R2-3   One uop per vector register cannot      high, wrong   Cracks follow data dependencies       planned in the sequencer unit
       express operations with more than       results       through temporary vector registers,   test (crack counts)
       three sources (masked multiply-add,                   so no uop reads more than three
       gather).                                              registers.
R2-4   On the uop-cache path the tracker       high, wrong   The delta after each uop is kept in   not yet written (tracker and
       counts uops that cycle 4 trims away,    address       cycle 3, and cycle 4 forwards the     uop cache not built)
       and a trimmed instruction's sync uop                  delta after the last kept uop to the
       can be lost.                                          tracker before its next group.
R2-5   A hit shortened by a taken branch       high, wrong   A shortened hit clears carry-out and  not yet written (uop cache not
       applies the exit vtype and carry-out    crack counts  takes the exit vtype from the last    built)
       of the whole cached window.                           vtype setter kept, else the entry
                                                             vtype.
R2-6   ``lui`` or ``auipc`` with 0x80000 and   high, wrong   Such a pair is not fused.             not yet written (fusion not
       a negative low immediate needs a        value                                               built)
       33-bit fused immediate.
=====  ======================================  ============  ====================================  ==============================
