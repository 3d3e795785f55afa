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
case, all of which run in ``make test`` unless another target is named. A
test listed in ``dv/top/known_failures`` fails today for the reason given
there and in the README's known issues. DR-14 to DR-16 come from the review
of the multi-entry uop-cache delivery, DR-17 to DR-20 from the review of
the split uop-cache tag store, and DR-21 to DR-24 from the review of the
banked tag store and the rebuilt pack stage.

The findings are listed in the following table.

=====  ======================================  ============  ====================================  ============================================
id     failing case                            severity      fix                                   test or run
=====  ======================================  ============  ====================================  ============================================
DR-1   A 12-instruction loop of 4-byte         high, target  The predictor reads three             Predictor unit test, case dr1 (three windows
       instructions that starts at byte 20,    missed        consecutive windows per cycle from    a cycle at every 4-byte loop-head offset),
       24 or 28 spans three windows. At two                  four banks and writes up to three     and top tests hot_loop_0, hot_loop_4,
       windows per cycle it needs two                        FTQ entries.                          hot_loop_8, hot_loop_12, hot_loop_16,
       prediction cycles (6.0 uops per cycle,                                                      hot_loop (byte 20), hot_fuse_20,
       5.5 with one fused pair), and training                                                      hot_fuse_24, hot_fuse_28 and hot_wide_24
       takes further cycles.                                                                       with the uop cache on.
DR-2   With the uop-cache data banked by set,  high, target  Data banked by way, two way reads     Top test uc_two_ways (three 12-uop windows
       the two ways of a 12-uop window sit in  missed        per cycle, and a fill victim that     per iteration from the uop cache).
       one bank and need two cycles.                         avoids the ways filled just before.
DR-3   Uops are packed in cycle 2 but the      high,         A trim stage in cycle 4 after BP2.    Top tests uc_trim_bp2 (BP2 override on a
       entry end is final only after BP2 in    wrong-path    The uop-cache latency is 5 cycles     restart target) and
       cycle 3, so uops past a taken branch    uops          with no spare stage.                  mispredict_latency_uop_cache (5 cycles).
       found by BP2 reach rename.
DR-4   The 16 data macros hold exactly the 32  medium,       A 64 x 8 parity flop array beside     Fetch unit test, tag and data parity
       KiB of data, so data parity has no      feature       each macro, written by the same       injection, and top tests parity and
       storage.                                missing       fill.                                 uc_parity (parity errors on a line whose
                                                                                                   window the uop cache holds).
DR-5   A look-ahead hit goes stale when a      high, wrong   Look-ahead marks are hints. A         Top test uc_stale_hint.
       fill or an inclusion invalidation       uops or hang  delivery check in cycle 4 uses the
       replaces the marked ways before                       current tags and falls back to the
       delivery.                                             legacy path from the entry start.
DR-6   A look-ahead cannot know the entry      high, wrong   The exit vtype is part of the tag     Top test uc_vtype_exit.
       vtype. A vsetvli in one entry changes   uops          and is compared at delivery, and a
       LMUL, and the next entry, looked up in                mismatch falls back to the legacy
       the same cycle, delivers one uop where                path.
       four are needed.
DR-7   Several entries of a cold loop miss     high,         A commit replaces any way that holds  Top test uc_cold_loop (every warm uop once).
       before the first fill commits, so two   repeated      the same window and entry parcel.
       ways hold one window and both hit.      uops
DR-8   After a uop-cache delivery of a         high, lost    Carry-out flag per window,            Aligner unit test (carried halves across
       carried first half, the legacy path     instructions  carried-in entry (start -1) and its   windows and pages) and top tests
       decodes the second half as an                         previous line in the tag, windows     straddle_fault and uc_straddle_switch (299
       instruction start. A window holding                   with no uops cached with carry-out    first windows and 298 straddling loop heads
       only a first half is never cached.                    set. A legacy takeover after a        from the uop cache). uc_carried_patch is a
                                                             cached carry-out reads the previous   known failure (18 of 32 deliveries from the
                                                             entry again from parcel 15.           uop cache), with no stale delivery.
DR-9   A false BTB hit or an unpredicted       high, lost    A per-way mask of control-transfer    Decode unit test (early redirect, false hit)
       direct jump in a window delivered from  instructions  ends and direct jumps. Such entries   and top tests uc_btb_alias and uc_jump_lost
       the uop cache is never checked, and                   count as misses so that the decoder   (a cached window whose direct jump was
       the rest of the window is lost.                       redirects.                            cleared from the BTB by an aliased false
                                                                                                   hit).
DR-10  An entry cracked under a returned       high, wrong   Such entries and entries that hold a  Sequencer unit test (vsetvl stall, return,
       vtype is cached and hits under another  crack counts  vsetvl are not filled, vector         restore, tag life across a path switch) and
       vtype. A return from an older vsetvl                  lookups miss while vtype is unknown,  top tests vector_crack and vector_fused with
       overwrites a younger vtype setter.                    and a return applies only to the      the uop cache on, uc_vtype_return (cached
                                                             youngest setter.                      vector window after vsetvl under four
                                                                                                   vtypes), vsetvl_loop and vsetvl_after.
DR-11  A window read from a line that is       high, stale   (set, way) travels with each window,  Fetch unit test (invalidation racing a
       invalidated before its fill commits is  instructions  broadcasts mark windows in flight,    fill), top tests inval_fetch, inval_fill,
       cached anyway, and a fill in flight at                and the fill buffer is dropped on     inval_retry, inval_last_beat, fence_i_line,
       sfence.vma caches code of the old                     fence.i and sfence.vma.               sfence_remap, their _uc variants and
       translation.                                                                                uc_inval_race, and the protocol models (make
                                                                                                   model).
DR-12  With the stack tracker disabled while   high, wrong   A disabled tracker still emits one    Stack-tracker unit test (disable with a
       the delta is not zero, later sp-based   address       sync uop for a nonzero delta and      nonzero delta) and top test sp_disable
       stores are no longer rebased.                         then holds zero.                      (disable at a delta of -48).
DR-13  After a reset of the block alone, a     high, wrong   The walker and the L2 port are reset  Fetch unit test and top tests reset_traffic
       walk response or R burst from before    instructions  with the block, and a response        (a fill outstanding) and reset_walk (a walk
       the reset answers the first request                   without a request is asserted.        and a fill outstanding, redirect in the
       after it.                                                                                   first cycle after reset).
DR-14  Two way reads per cycle across          high, target  Three way reads per cycle from        Top tests hot_fuse_20, hot_fuse_24,
       entries: a 12-instruction loop with     missed        distinct banks over up to three       hot_fuse_28 and hot_wide_24 (6.00 slots
       four fused pairs is 8 uops in three                   entries, 8 uops packed across         each).
       ways, and a loop head at byte 24 with                 entries, and a victim rule that
       one fused pair is 11 uops in four                     covers three consecutive windows.
       ways.
DR-15  A loop-buffer replay that ends          high, lost    Each locked entry keeps exit vtype    Top test lb_exit (64 exits after the
       mid-body at a predicted exit restores   instruction   and exit delta, and the replay end    straddle, 97 after the vsetvli) and the
       carry-out, vtype and stack delta set    or wrong      writes them as the next entry's       queue's unit test (mid-body exits).
       before the lock.                        crack         start. An entry that ends with an
                                                             open half is replayed only with the
                                                             entry after it, so a replay never
                                                             ends on a carry-out.
DR-16  A broadcast in the cycle of a delivery  medium,       A broadcast in the check cycle fails  Top tests uc_check_inval and
       check is not seen by it, and a restart  stale hit or  the check. A restart to parcel 15     latency_uc_straddle (32 of 32 warm
       to parcel 15 has no cycle-1 lookup of   latency       requests the target and the           mispredicts from the uop cache, worst 5
       the carried-in next window.             missed        carried-in next window in cycle 1,    cycles).
                                                             and the trim stage cuts or splits
                                                             the second entry.
DR-17  A cold loop of windows A, B and C       high, target  A commit that finds a valid copy of   Uop-cache unit test (covering and longer
       fills the FTQ with misses. Legacy       missed        the same window, entry parcel,        commits) and top test uc_cold_refill (loop
       deliveries of older iterations commit                 context and entry vtype whose end     heads from the uop cache from pass 2, 6.00
       A again and again, and each commit                    and carry-out cover it writes         of 6 slots).
       fails the record of a newer lookup of                 nothing and fails no record. A
       A, so the loop never leaves the legacy                longer fill replaces a shorter copy.
       path.
DR-18  An alternating if/else at parcel 6      high, target  End parcel and carry-out stay in the  Top test uc_alt_end (6.00 of 6 slots) and
       makes a short and a long copy of        missed        flop tags, so the range rule is       the uop-cache unit test (a shortened entry
       window A. With the range rule in the                  applied at lookup. Only the mask      in the middle of a beat).
       data row, a long entry hits at lookup                 checks read the data row.
       and fails in cycle 4, and refills of
       each copy fail the other's records.
DR-19  A clear or broadcast in the cycle of a  high, stale   Broadcasts, commits, clears and       Top tests uc_fence_i_target and
       lookup. A fence.i redirect to T clears  hit           context changes also fail records     uc_sfence_target (no old uop in 40 redirects
       the valid bits at the end of cycle 1,                 still in the lookup pipeline and a    each) and uc_inval_sweep (invalidations from
       while T's cycle-1 lookup reads the old                same-set lookup of the same cycle.    3 cycles before to 2 after the refetch).
       bits and leaves a record before T's                   The cycle-1 lookup of a fence.i or
       FTQ entry exists.                                     sfence.vma redirect misses.
DR-20  Inclusion reading three sets, three     medium,       Records copy the ways' uop counts     make synth-unit UNIT=flu_uop_cache (flop tag
       lookups and a commit compare make       cells and     and I-cache references at lookup.     bits and set reads in syn/README.rst) and
       seven set reads in a broadcast cycle,   timing        The broadcast is registered and       make synth (cell count in the README, over
       and the pack needs each recorded way's                compared in place against each way's  the budget).
       uop count.                                            reference fields.
DR-21  Tag-store budget. Three lookups and     medium,       Flop tags in four banks by set bits   make synth-unit of flu_uop_cache_tags and
       the commit compare each select 760      cells and     [1:0]. Each bank reads one set a      flu_uop_cache (both still over budget and
       bits from 64 sets of flop tags, so the  timing        cycle and compares its ways with its  the clock, doc/uop_cache.rst section 11),
       tag store alone takes about 266,000     budget        winner, and lookups of one window     the uop-cache unit test (one tag bank, set
       cells and the uop cache misses its      missed        share a read. A look-ahead lookup     wrap) and top test latency_uc_straddle.
       clock.                                                that loses its bank is held on its
                                                             port and reads later, and the
                                                             lookups of a redirect never wait.
DR-22  Window B is cached with 7 uops on a     high, target  Uops are placed by the counts each    Uop-cache unit test, case shortened before
       first pass that ran to parcel 15, and   missed or     entry keeps, from the uop ends of     younger (3 of 7 uops kept, then the next
       later entries of B end at parcel 7      holes at      the data row against the entry's      entry's uops in the same beat), and top
       with 3 uops. Placing 6 + 7 uops for 9   rename        final end, and a shortened entry      tests uc_alt_end and uc_long_end (second
       real ones leaves holes in the beat and                ends the take of its cycle.           window cached with a longer end).
       delivers about 5.5 uops per cycle.
DR-23  The cycle-1 lookup has no range rule    high, lost    The cycle-4 trim splits or fails an   Trim stage unit test, cases end past cached
       for an end that is not final. Window T  instructions  entry whose final end lies past its   and end past cached after jump (split at the
       is cached with end 7 while its branch                 record's end parcel, and the legacy   parcel after the cached end), and top test
       is taken. A redirect to T hits in                     path delivers the parcels past the    uc_flip_target (mispredict to a cached
       cycle 1, BP2 then predicts the branch                 cached end.                           target whose branch flips to not taken,
       not taken and the entry ends at 15. If                                                      every PC checked).
       the check passes, parcels 8 to 15
       never reach rename.
DR-24  A commit waiting for its bank is        high, stale   A commit counts as part of the fill   Uop-cache unit test (held commit, with
       invisible. fence.i between a commit's   hit or        buffer until its tag write. fence.i,  fence.i and a broadcast in each cycle up to
       compare and its write makes the old     duplicate     sfence.vma and a broadcast of its     the write, and held cold loop) and top tests
       bytes valid, and two commits of a one-                lines cancel it, a clear beats a      uc_cold_loop and fence_i_fill.
       window cold loop compare a cycle apart                write of its cycle, one commit at
       and both write.                                       most is in flight, and a compare in
                                                             an older commit's write cycle sees
                                                             that write.
R2-1   An interrupt or breakpoint at an        high, wrong   Traps and refetches echo the delta    Top tests sp_adjust_trap (refetch at stack
       unretired ``addi sp, sp, -32`` echoes   sp            and vtype after the last retired      adjustments) and trap_sp_adjust (trap at an
       the delta after it, and the addi runs                 uop. A sync uop retires separately,   unretired addi sp with a handler and xret),
       again after xret. A squashed sync uop                 before its instruction.               both with the echoed delta.
       loses an adjustment.
R2-2   A mispredict after a vsetvl whose       high, hang    Unknown vtype carries the vsetvl's    Sequencer unit test (restore of an unknown
       return was already used restores an                   tag, returns are kept while a live    vtype whose return has arrived) and top test
       unknown vtype that no return will                     uop or entry carries the tag, and a   vtype_restore (27 such mispredicts).
       resolve.                                              restored unknown state uses them.
R2-3   One uop per vector register cannot      high, wrong   Cracks follow data dependencies       Sequencer unit test (crack sequences and
       express operations with more than       results       through temporary vector registers,   counts), and the reference model checks the
       three sources (masked multiply-add,                   so no uop reads more than three       counts of every vector instruction in the
       gather).                                              registers.                            top tests.
R2-4   On the uop-cache path the tracker       high, wrong   The delta after each uop is kept in   Stack-tracker unit test (trim as a group
       counts uops that cycle 4 trims away,    address       cycle 3, and cycle 4 forwards the     leaves) and top test uc_trim_bp2.
       and a trimmed instruction's sync uop                  delta after the last kept uop to the
       can be lost.                                          tracker before its next group.
R2-5   A hit shortened by a taken branch       high, wrong   A shortened hit clears carry-out and  Uop-cache unit test (shortened hit after a
                                                                                                   vsetvli) and top test uc_vtype_exit.
       applies the exit vtype and carry-out    crack counts  takes the exit vtype from the last
       of the whole cached window.                           vtype setter kept, else the entry
                                                             vtype.
R2-6   ``lui`` or ``auipc`` with 0x80000 and   high, wrong   Such a pair is not fused.             Fusion unit test (lui 0x80000 with a
       a negative low immediate needs a        value                                               negative low immediate) and top test
       33-bit fused immediate.                                                                     fusion_sp.
=====  ======================================  ============  ====================================  ============================================
