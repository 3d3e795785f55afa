.. ============================================================================
.. coverage.rst
.. Line, branch and cover-point coverage of the RTL
.. ============================================================================

=========================
Coverage
=========================

1 Measurement
=============

Coverage is measured with Verilator 5.052, because the simulator counts no
coverage. ``make coverage`` (dv/coverage/coverage.mk) builds each unit
testbench of dv/unit/ once and the top-level testbench ``tb_top`` once for
all top-level tests, with ``--coverage-line --coverage-user --timing
--assert``. It runs every unit testbench on the seeds in its ``seeds`` file
and every top-level test of ``TOP_TESTS`` with the program of dv/top/top.mk
at seed 1, and merges the data files with ``verilator_coverage``.
dv/coverage/summary.py then writes the summary of the files in rtl/ and of
the cover properties to ``$(BUILD)/coverage/summary.txt``, and
``$(BUILD)/coverage/annotate/`` holds the annotated sources.

The build settings are given in the following table.

==============================  =========  ================================================
variable                        default    use
==============================  =========  ================================================
``COV_JOBS``                    3          builds and runs in parallel
``COV_TOP_JOBS``                2          compiler jobs of the ``tb_top`` build
``COV_BUILD_JOBS``              1          compiler jobs of each unit testbench build
``COV_BUILD_JOBS_uop_cache``    6          compiler jobs of the uop-cache testbench build
``COV_CXX_OPT``                 ``-O1``    optimization of the generated C++
``COV_CXX_OPT_uop_cache``       ``-O0``    optimization of the uop-cache testbench's C++
``COV_CXX_OPT_top``             ``-O1``    optimization of the ``tb_top`` C++
==============================  =========  ================================================

The generated C++ is compiled at ``-O1``, because nearly all of the time
goes into these compilations and the runs take seconds. The testbench's
main coroutine, which holds every top-level test case, fills one C++ file
of about 12 MB, whose build at ``-O1`` took about 45 minutes on a loaded
machine. ``dv/coverage/top_opt.mk`` compiles that file alone at ``-O0``
and without the precompiled header, which must match the optimization
level. The ``tb_top`` build then took 202 s with six jobs on a loaded
machine, and hot_loop ran in 6 s and shape_wrong_path in 27 s, against 30 s
and 177 s with all of ``tb_top`` at ``-O0``. The ``tb_top`` build is
on the critical path, since every top-level test waits for it, so it gets
two compiler jobs by default (six in ``.ci/run``) and starts first. The
uop-cache testbench compiles to the largest C++ of the units: at ``-O1``
with two jobs its build took 36 minutes and ended the run alone, and at
``-O0`` with six jobs it took 495 s on a loaded machine, with its three
seeds run in 40 s, so it is built that way. The unit testbenches follow in the
order of the size of their testbench files, largest first, so that the
longest unit build (uop_cache) does not end the run alone.
dv/coverage/coverage.vlt switches coverage off for the testbench, model
and macro files, which the summary does not count. This removes the
counter updates from every inlined copy of a testbench function (an eighth
of the generated code of the uop_cache testbench).

A run counts only when it exits with status 0, prints ``TEST PASSED`` and
logs no error. Each run gets ``+verilator+error+limit+1000`` so that its
log shows the whole run, and any error still fails it. A top-level test
listed in dv/top/known_failures, or in dv/coverage/known_failures for a
failure under Verilator alone, that fails is reported as a known failure
and its data is left out, because the run was not checked to the end.

The figures are counted as follows.

* Points are merged over every instance and every run, so a point counts
  as hit when any instance was hit in any run.
* A line is a source line named by a Verilator line point. It counts as
  hit only when every line point that names it was hit.
* A branch is one arm of an ``if`` or ``case``, including an implicit
  ``else``.
* Verilator places line points on procedural statements only, so
  continuous assignments are not part of either figure. The arms of a
  conditional operator in a procedural statement count as branches.
  Expression coverage is not measured.
* The cover properties of the RTL (``FLU_COVER``) and of dv/cover/ are
  counted through ``--coverage-user`` and listed with their hits summed
  over every run. They are not part of the line and branch figures.

The target is 90 % of the lines and 90 % of the branches of the RTL, after
the exclusions of section 4, and a hit of every cover property. Files below
90 % are listed in the summary. The target fails when a build or run fails,
when a data file is missing, when a line of a data file or of the exclusion
list cannot be parsed, when a file of rtl/ that holds a module has no
coverage point and is not listed as having none, when an exclusion matches
no point, when the total line or branch figure is below 90 %, when a cover
property was never hit and is not excluded, when an excluded cover property
was hit, and when a cover property declared in rtl/ or dv/cover/ is absent
from the data. The figures are still written in that case, headed by the
list of missing runs, and each failed rule is printed.

2 Cover points of the test plan
===============================

The cover points of the test plan (doc/verification.rst, section 5.1) are
coded as concurrent cover properties in dv/cover/flu_top_cover.sv, which
dv/cover/flu_top_bind.sv binds into ``flu_top``. The RTL is not edited for
them. Most are written on the ports of the block, so that they survive
changes inside it. Four nets of the predictor are read through the bind:
the L0 BTB hit, the main BTB hit of the first window, and the restore and
restore pointer of the RAS. The outcome and split of the trim stage are read
the same way. A uop counts as delivered by the uop cache when
``uops_uop_cache`` is nonzero in the cycle of its transfer or in the next,
because the event lines are registered. Each property is listed in the
following table with the test of the plan that aims at it and the event it
counts.

========================  ============================  ================================================
property                  test                          counts
========================  ============================  ================================================
SecondPassIcache_C        straight_ipc                  a group whose first PC was delivered before,
                                                        with decoder uops and the uop cache off
WarmRedirects_C           mispredict_latency            the fourth mispredict to a delivered target
StraddlingFirst_C         mispredict_latency            a straddling instruction first after a
                                                        mispredict
UopCacheRedirects_C       mispredict_latency_uop_cache  the fourth first group after a mispredict
                                                        from the uop cache
LoopHead20_C              hot_loop, hot_fuse_20         a predicted-taken backward branch to byte 20
                                                        of a window two windows back
LoopHead24_C              hot_fuse_24, hot_wide_24      the same to byte 24, from the uop cache
LoopHead28_C              hot_fuse_28                   the same to byte 28, from the uop cache
FourPairsLoop_C           hot_fuse_20                   four fused uops between two loop heads
L0BtbHit_C                taken_l0                      an L0 BTB hit
MainBtbHit_C              taken_main_btb                a main BTB hit with the L0 BTB off
TvalNextPage_C            straddle_fault                a fault uop with ``TVAL_NEXT_PAGE``
Illegal16_C to            illegal                       an illegal-instruction uop of each length
IllegalLong_C
RomCsr_C to               system_rom                    ROM uops of CSR forms, ecall, ebreak, mret,
RomSfenceVma_C                                          sret, wfi, fence.i and sfence.vma
SfenceNoOperand_C to      system_rom, sfence_remap      ``RDR_SFENCE_VMA`` with each of the four
SfenceBoth_C                                            operand forms
VtypeReturn_C             vector_crack                  a vtype return
Lmul1_C to Lmul8_C,       vector_crack                  a vector uop at each integer LMUL and at a
LmulFractional_C                                        fractional LMUL
GroupHeld_C               backpressure                  a group valid while ``rename_ready_i`` is low
RedirectFirstCycle_C,     reset_traffic, reset_walk     a redirect and an invalidation accepted in the
InvalFirstCycle_C                                       first cycle of readiness after reset
RasRepairDeep_C           ras_repair                    a RAS restore to a depth of ten or more
FenceIBurst_C             fence_i_fill                  fence.i accepted with a burst outstanding
AsidSwitches_C            asid_switch                   the fifth ASID change without sfence.vma
FuseLuiAddi_C to          fusion_sp, ``_fused`` tests   a fused uop of each of the seven pairs
FuseAddLd_C
SpSync_C                  fusion_sp, ``_fused`` tests   a stack-pointer sync uop
RefetchAfterSync_C        sp_adjust_trap                ``RDR_REFETCH`` after a sync uop
InvalFetchedLine_C        inval_fetch                   an invalidation of a line delivered in the
                                                        last 24 cycles
InvalBeforeBeats_C,       inval_fill                    an invalidation of a line whose burst has no
InvalBetweenBeats_C                                     beat, or one beat
RequestAfterKill_C        inval_retry                   a request of a line killed before
FenceIOldLine_C           fence_i_line                  fence.i with a burst outstanding of a line
                                                        whose code was delivered before
SlverrBothBeats_C         axi_error                     SLVERR on both beats of a burst
AccessFault_C             axi_error                     a fetch access-fault uop
DataParity_C,             parity                        each parity event
TagParity_C
SfenceDuringWalk_C        sfence_walk                   sfence.vma accepted during a walk
ResetWalkBurst_C          reset_walk                    reset with a walk and a burst outstanding
TrapNonzeroDelta_C,       trap_sp_adjust                ``RDR_TRAP`` with a nonzero delta, and after
TrapAfterSync_C                                         a sync uop
VsetvlAtRefetch_C         vsetvl_tags                   ``RDR_REFETCH`` while a vsetvl is valid at
                                                        rename
MaskedFmaLmul1_C,         masked_fma                    the merge uop of a masked floating-point
MaskedFmaLmul8_C,                                       multiply-add at LMUL 1 and 8, and of a
                                                        widening one at LMUL 1/2
MaskedWideningHalf_C
TargetLastParcel_C        latency_uc_straddle           a mispredict to the last parcel of a window
Bp2ThenUopCache_C         uc_trim_bp2                   uop-cache delivery within 8 cycles of a BP2
                                                        override
ShortenedAfterVset_C      uc_vtype_exit                 a predicted-taken uop behind a vsetvli in one
                                                        group, from the uop cache
FalseHitUopCacheOn_C      uc_btb_alias                  a decode redirect with the uop cache on
InvalRaceOffsets_C        uc_inval_race                 invalidations at every offset from 2 to 13
                                                        cycles after a refetch redirect
UopCacheLineRefetch_C     uc_evict                      a request of a line delivered from the uop
                                                        cache and not invalidated since
AsidAliasUopCache_C       uc_asid_alias                 a uop-cache delivery of a PC cached before
                                                        under another ASID
ResetInDelivery_C         uc_reset_delivery             reset in the cycle after a uop-cache delivery
UopCacheDelivery_C        ``_uc`` tests                 a group delivered by the uop cache
LoopReplay_C              hot_loop_lb                   a replayed loop of three windows
LoopReplayLegacy_C        hot_loop_lb_legacy            a replay with the uop cache off
LoopCall_C                lb_call                       a replayed call
LoopFenceI_C              lb_fence_i                    fence.i within 16 cycles of a replay
LoopInval_C               lb_inval                      an invalidation within 16 cycles of a replay
LoopHead0_C to            hot_loop_0 to hot_loop_16     a predicted-taken backward branch to byte 0, 4,
LoopHead16_C                                            8, 12 or 16 of a window, from the uop cache
UcDataParity_C,           uc_parity                     a data or tag parity error with the uop cache on,
UcTagParity_C                                           after a uop-cache delivery
ReturnBehindVsetvli_C     uc_vtype_return               a vtype return with a vsetvli delivered behind
                                                        the vsetvl, uop cache on
JumpCachedAfterLoss_C     uc_jump_lost                  a predicted-taken jump from the uop cache within
                                                        32 cycles of a decode redirect
PageFaultSv48Hole_C       noncanonical_sv48             a fetch page-fault uop at 0xFFFF_8000_0000_0000
AccessFaultAtZero_C       noncanonical_bare             a fetch access-fault uop at pc 0
VtypeReturnAtTrap_C       vtype_trap_return             a vtype return in the cycle of an ``RDR_TRAP``
VsetvlKeeps_C,            vsetvl_loop                   a vtype return equal to the last one, and one
VsetvlChanges_C                                         that differs
VsetvlAfterLmuls_C        vsetvl_after                  a vsetvl after vector uops of all four integer
                                                        LMULs
RestoreReturnedTag_C      vtype_restore                 a mispredict carrying an unknown vtype whose tag
                                                        had a return
WalkPageFault_C,          walk_faults                   a walker answer with a page fault, and one with
WalkAccessFault_C                                       an access fault
InvalLastBeat_C,          inval_last_beat,              an invalidation of a line in the cycle of its
InvalLastBeatUc_C         inval_last_beat_uc            last beat, uop cache off and on
AccessFaultFirstHalf_C,   axi_error_straddle            an access-fault uop at parcel 15 with tval at the
AccessFaultSecondHalf_C                                 pc, and one with tval at the next page
SpDisableSync_C           sp_disable                    a sync uop within 64 cycles of the write that
                                                        disables the tracker
UcAltEnd_C                uc_alt_end                    a uop from the uop cache past the parcel of a
                                                        predicted-taken end that the uop cache delivered
                                                        in the same window before
UcColdLoopHead_C          uc_cold_refill                a loop head from the uop cache within its first
                                                        20 deliveries, the head being the target at byte
                                                        0 of a window of a taken mispredict or of a
                                                        predicted-taken branch back across three windows
UcVtypeChange_C           uc_vector_loop                a vector uop from the uop cache under another
                                                        vtype than the last vector uop from the uop
                                                        cache
LoopManyEntries_C         lb_many_entries               a replay after a loop body of 20 or more
                                                        predicted-taken uops, its backward branch
                                                        included
UcBankLoop_C              uc_bank_collide               a predicted-taken uop from the uop cache whose
                                                        target lies in another window of the same tag
                                                        bank (set bits [1:0])
UcShortenedHit_C          uc_long_end                   a predicted-taken uop from the uop cache whose
                                                        next instruction in the window came from the uop
                                                        cache before
UcTargetSplit_C           uc_flip_target                a split reported by the trim stage within 8
                                                        cycles of a mispredict
StraddleIntoStartZero_C   uc_overlap_switch             a straddling instruction (offset -1) into a
                                                        window that the uop cache delivered from parcel
                                                        0 before, uop cache on
JumpCachedL0Off_C         uc_jump_lost_l0_off           a predicted-taken direct jump from the uop cache
                                                        with the L0 BTB off
UcUnknownVtype_C          uc_vtype_tag_life             a group from the uop cache whose first uop
                                                        carries an unknown vtype
FenceITargetCached_C      uc_fence_i_target             fence.i whose target window came from the uop
                                                        cache since the last fence.i or sfence.vma
InvalSweepOffsets_C       uc_inval_sweep                invalidations at every offset from 3 cycles
                                                        before to 2 cycles after a CSR refetch
========================  ============================  ================================================

uc_long_target aims at ``LegacyDropped_C`` of flu_uc_merge, a legacy group
at the merge while the path choice is on the uop-cache path, which the
merge drops. Every restart of that test goes to a cached window of 22 uops,
three beats of the uop cache, and the trim stage passes it with its third
beat, 4 cycles after the whole flush. The path takes the uop cache one
cycle later, together with its legacy flush, which is the cycle in which
the sequencer presents its first group of the target at the merge. A target
of one beat passes 2 cycles after the flush, and the legacy flush then
comes before any legacy group reaches the merge.

priv_checks, priv_checks_uc and uc_sfence_target have no cover property of
their own. A property for uc_sfence_target written like
``FenceITargetCached_C`` was not hit in a run of the test in the simulator,
and the cause was not analysed.

The corner cases of the specification are coded twice, with the uop cache
on and off (names ending in ``Uc_C`` and ``Legacy_C``), as given in the
following table. The uop cache counts as on when the last write of the
disable register left bit 4 clear.

========================  ================================================
property                  counts
========================  ================================================
StraddleFault             a fault uop with ``TVAL_NEXT_PAGE``, a 32-bit
                          instruction straddling a window into a faulting
                          page
SplitPair                 a back-end redirect or mispredict whose target
                          is the second instruction of a pair delivered
                          fused before
FenceIFillLine            fence.i whose next instruction lies in a line
                          delivered by the decoders in the last 32 cycles
                          (uop cache on), or a fence.i that transfers
                          while a line fill is outstanding (uop cache
                          off; fence_i_fill_no_uc checks that the fill is
                          the patched line's)
AsidAlias                 a delivery of a PC delivered before under
                          another ASID (``AsidAliasUopCache_C`` with the
                          uop cache on, ``AsidAliasLegacy_C`` off)
RasRepairDeep             a RAS restore to a depth of ten or more
========================  ================================================

The tests run with the uop cache on unless they switch it off themselves.
The ``Legacy_C`` properties are hit by the variants that run with it off
(fusion_sp_no_uc, fence_i_fill_no_uc, asid_switch_no_uc, ras_repair_no_uc
and straddle_loop_no_uc). ``FenceIFillLineLegacy_C`` counts a fence.i that
transfers while any line fill is outstanding, because the patched line is
not seen at the ports, and fence_i_fill_no_uc checks that the fill is the
patched line's.

The following cover points of the plan are not coded, because they are not
seen at the ports of the block: the middle window of two ways
(hot_wide_24), the 12-uop windows in two ways (uc_two_ways), the stale
look-ahead hit and the failed third entry (uc_stale_hint), the commit near
a delivery (uc_cold_loop), the carried first half at a switch
(uc_straddle_switch), the carried line invalidated under a cached way
(uc_carried_patch), the broadcast in the delivery check cycle
(uc_check_inval), the old window behind the held fence.i
(uc_fence_i_fill), the loop exits of lb_exit, the 33-bit lui pair and the
split and straddling pairs of fusion_sp, the prefetch of an error line
(axi_error) and the old code fetched ahead of a held sfence.vma
(sfence_remap). Some of them are counted in part by cover properties of the
RTL (``ThreeRecords_C`` and ``BeatFailed_C`` of flu_uc_merge,
``Shortened_C`` of flu_uc_trim, ``SwitchOut_C`` of flu_ftq_path).

3 Results
=========

``make coverage COV_JOBS=8 COV_TOP_JOBS=6 COV_BUILD_JOBS=2`` on the RTL of
this release, in its ``.ci/run``, measured 99.3 % of the lines (4,505 of
4,535) and 99.1 % of the branches (2,144 of 2,164) after the exclusions, so
the 90 % target is met, and every cover property but the excluded
``ResolveDropped_C`` was hit. Every build and all 58 unit runs passed.

Of the 262 top-level tests, 255 passed, and the seven known failures
(uc_carried_patch, uc_jump_lost_l0_off, hot_lb_nested, hot_lb_rom,
hot_rom, hot_lb_vsetvl and hot_lb_csr) failed. Their data is left out.

The files below 95 % of their lines or branches are given in the following
table. The last column gives the excluded line and branch points.

============================  ==========  ========  ==========  ========  =========
file                          lines       line      branches    branch    excluded
============================  ==========  ========  ==========  ========  =========
flu_ftq_cut.sv                21/21       100.0 %   5/6         83.3 %    3/2
flu_ftq_flush.sv              61/63       96.8 %    24/26       92.3 %    0/0
flu_ftq_path.sv               184/200     92.0 %    102/104     98.1 %    0/0
flu_ftq_train.sv              17/17       100.0 %   12/14       85.7 %    2/2
flu_icache_inval.sv           32/32       100.0 %   9/10        90.0 %    0/0
flu_top.sv                    32/32       100.0 %   13/14       92.9 %    0/0
total                         4505/4535   99.3 %    2144/2164   99.1 %
============================  ==========  ========  ==========  ========  =========

In flu_ftq_path.sv the arm that ends both paths one cycle after a predictor
cut of the carried-in window of a restart pair, once the uop cache has
delivered the target (14 lines), and the default arm of the mode case were
not reached under Verilator. Whether a top-level test reaches the cut arm
in the simulator was not measured.

The missing branches of flu_ftq_cut.sv, flu_ftq_train.sv and
flu_icache_f3.sv are treated as follows.

* flu_icache_f3.sv: the clear of ``next_valid`` while a straddling window
  waits in F3 and the line of its next parcel is invalidated. The I-cache
  unit testbench now reaches both arms (case "next line invalidated under a
  held straddling window"). It holds the output not ready, invalidates the
  next line and checks that the register is cleared and that no next parcel
  is delivered.
* flu_ftq_cut.sv: the arm of ``last < 0`` in the end parcel of a
  resolution. Only the carried half of a 32-bit instruction has offset -1,
  so a resolution with offset -1 always has ``len32`` set and ends on
  parcel 0 without the clamp. The arm is unreachable for a resolution that
  keeps the interface, and ``CarriedResolve32_A`` asserts it. The arm is
  still evaluated in cycles without a resolution, whose fields are not
  used.
* flu_ftq_train.sv: the head clamp of a decode cut and of a BP2 override.
  Both name an entry that has not retired, because decode works on an entry
  before any later entry can retire and an override names an entry
  allocated in the cycle before. The new tail therefore never lies before
  the head step, the clamp is never taken, and ``CutTailLive_A`` asserts
  it.

Of the 163 cover properties of dv/cover/ and the RTL, 162 were hit and
``ResolveDropped_C`` is excluded (section 4).

The run took 1,797 s of wall time beside ``make formal``, most of it for
the build of ``tb_top`` with six jobs on the loaded machine. The whole
``.ci/run`` took 52 minutes, of which coverage and formal side by side
took 30.

The uop_cache build is long because Verilator copies the testbench's
functions into each of the many places that call them (1.3 million lines
of C++, against 0.9 million for ``tb_top``), so CI should give the unit
builds two jobs and enough memory. Nearly all of the processor time goes
into the builds, and most of the 228 top-level tests and the 57 unit runs
take a few seconds each.

3.1 Tests that fail under Verilator alone
-----------------------------------------

dv/coverage/known_failures lists the top-level tests that pass in the
simulator and fail under Verilator, each with its reason. They count as
known failures in ``make coverage`` only.

No test is listed at present. The testbench draws its random stimulus
from streams of its own seeded from ``+seed`` (doc/verification.rst,
section 1), so both simulators see the same stimulus at one seed.
uc_vtype_exit was run at seeds 1 to 7 with ``make top-tests`` and with the
top build of ``make coverage`` run by hand. It passed at every seed, and
every printed figure was the same in the two runs of a seed.
latency_uc_straddle passes in the simulator at seeds 1 to 7 (its run of
``make top-tests`` at each seed), and at every seed the uop cache serves
each warm mispredict to the straddling target (32 to 41 a seed) within 5
cycles. It has not been run under Verilator on the current RTL.

3.2 Cover properties never hit
------------------------------

No cover property was never hit in the run, apart from the excluded
``ResolveDropped_C``. ``AccessFaultFirstHalf_C`` is coded on the parcel of
the pc and is hit by axi_error_straddle, and ``EmptyDropped_C`` of the fill
former is hit by the fill-former case of two entries without uops.

4 Exclusions
============

The exclusions are listed in dv/coverage/exclusions, each with its reason,
and are given in the following table.

====================  ==========================  ==================================================
file                  points                      reason
====================  ==========================  ==================================================
flu_decoder_vec.sv    lines of function           Verilator 5.052 records no hit on the case arms of
                      ``defined_categories``      a function called from a continuous assignment,
                                                  even when every arm is taken (shown with a small
                                                  module), so the arms of ``defined_categories``
                                                  always read zero. The categories it returns are
                                                  compared with the reference model by the
                                                  decode_ref testbench.
flu_ram_sp.sv         all                         Every instance is mapped to a macro, so no
                                                  testbench elaborates the flop branch, which holds
                                                  the only statements of the file.
flu_ftq_flush.sv      ``ResolveDropped_C``        A mispredict resolution outside the live entries
                                                  is a protocol violation (doc/interface.rst,
                                                  section 5). ``ResolveInQueue_A`` of flu_ftq
                                                  asserts it when no redirect transfers in the same
                                                  cycle, and a resolution that meets a redirect
                                                  names a uop younger than the redirecting one,
                                                  which is still live. No run that keeps the
                                                  protocol reaches it.
flu_ftq_cut.sv        lines and branches of       Verilator 5.052 records no hit on an if arm of a
                      function                    function that ends in a return, even when the arm
                      ``update_below_cut``        is taken (shown with a small module whose function
                                                  returns early on a toggling input). The arms for a
                                                  redirect and a resolution cut read zero although
                                                  both occur in every top-level test.
flu_ftq_train.sv      lines and branches of       The same for the arms of the free-pick and
                      function ``head_cut``       pending-training checks.
====================  ==========================  ==================================================

An exclusion names its points by a range of source lines, by a function
(``function:NAME``, the lines from its header to its ``endfunction``) or,
for a cover property, by its name.
