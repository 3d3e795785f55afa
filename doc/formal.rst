.. ============================================================================
.. formal.rst
.. Formal proofs at the reduced sizes
.. ============================================================================

===========================
Formal proofs at small size
===========================

1 Design
========

The proofs run SymbiYosys on the design built with ``FLU_FORMAL``, which
selects a 4-entry FTQ, 8-byte windows of four parcels and 2-set by 2-way
caches. Each proof cuts the design at a unit boundary, drives every input of
the cut freely and constrains the inputs by assumptions taken from the
interface and unit chapters. A reference model in the proof wrapper keeps the
order that the inputs imply, and the properties compare the unit's outputs
with it. The properties use only unit ports and, where stated, the queue
pointers.

Every property is written twice through the macros of
``dv/formal/flu_formal.svh``. The proof reads a clocked assertion of one
expression, with reset folded into the expression, because that is the form
that the SystemVerilog reader of the proof tool accepts. The simulator reads
a concurrent assertion with ``disable iff`` on reset, in a temporal form
where one reads more clearly. In simulation every assumption is checked as
an assertion. The unit assertion macros of ``flu_assert.svh`` are not part
of the proofs, because the proof reader defines ``SYNTHESIS``.

The sizes of the formal build are given in the following table.

=====================  ======  =======================================
parameter              value   shipped value
=====================  ======  =======================================
FtqDepth               4       64
WindowBytes            8       32
Parcels                4       16
IcSets, IcWays         2, 2    64, 8
UcSets, UcWays         2, 2    64, 8
=====================  ======  =======================================

Reset is low in the first cycle of every proof and free after it. Registers
start from any value.

An assumption of one proof should be an interface rule or a property that
another proof proves. Section 6 gives that chain for the partial flushes
that the predictor's overrides cause, and names the assumptions that are
not yet discharged.

2 Runs
======

``make formal`` runs the proofs in the following table, two at a time, and
alongside them the simulator runs of section 7. ``make formal-proofs`` runs
the proofs alone. Each proof run has a time-out of 1,800 s, and a run that
times out or ends undecided fails. ``FORMAL_RUNS`` names the runs as
``file:task`` and ``FORMAL_JOBS`` the number run at once. The last ``make
formal`` run took 369 s of wall time, and the simulator runs were done
after 271 s, on a machine shared with other jobs.

================  =========================  =================  ==========================
run               cut                        engine             mode
================  =========================  =================  ==========================
ftq order_bmc     ``flu_ftq``, uop cache     abc bmc3           bounded, 14 cycles
                  off
ftq restart_bmc   same                       abc bmc3           bounded, 15 cycles
ftq pc_bmc        same                       abc bmc3           bounded, 12 cycles
ftq progress_bmc  same                       abc bmc3           bounded, 15 cycles
ftq final_bmc     same                       abc bmc3           bounded, 18 cycles
bpu prove         ``flu_bpu``, tables cut    abc pdr            unbounded
align kept_bmc    ``flu_predecode`` and      smtbmc, bitwuzla   bounded, 9 cycles
                  ``flu_aligner``, final
                  entries kept
================  =========================  =================  ==========================

The five FTQ runs check disjoint sets of the FTQ properties (section 3.2)
under the same assumptions. The other tasks of the same files are not part
of ``make formal``. They are listed in the following table.

==========================  ===============================================================
task                        purpose
==========================  ===============================================================
``ftq.sby order``,          unbounded forms of the five FTQ runs (abc pdr)
``restart``, ``pc``,
``progress``, ``final``
``ftq.sby all_bmc``         bounded run of all FTQ properties together, depth 16
``ftq.sby cover``           reachability of the FTQ covers, depth 20
``bpu.sby cover``           reachability of the predictor covers, depth 8
``align.sby bmc``           the aligner cut without FinalKept_M, depth 10. It shows the
                            case of section 5.4 and is expected to fail.
``align.sby prove``         unbounded forms of the two aligner runs
``kept_prove``
==========================  ===============================================================

An unbounded FTQ run is started with, for example, ``make formal-proofs
FORMAL_RUNS="ftq:order"``.

3 FTQ
=====

3.1 Cut and assumptions
-----------------------

The proof takes ``flu_ftq`` whole, with the path choice and the FTQ side of
the loop buffer. The properties are bound into the queue and read
``head_q``, ``retire_q`` and ``tail_q``. The uop cache is assumed disabled
(``cfg_i.uop_cache_off``, ``flu_formal_uc_off.sv``), so the path choice
stays on the legacy path and the uop-cache ports are free but unused. The
loop buffer is not disabled. The inputs follow the assumptions in the
following table. All other inputs are free, including the prediction fields
of the predictor updates, decode transfer reports, sequencer checkpoints,
read pointers, the stream fields that the loop buffer compares, and every
ready.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
StartFirst_M               no retire or resolution before the first trap-and-redirect
RetireSent_M               a retire names an entry that is allocated, delivered and not
                           retired
ResolveSent_M              a mispredict resolution names an entry that is allocated,
                           delivered and not retired, counting a retire in its cycle
DecodeRedirectSent_M       the same for a decode redirect, except in a cycle in which the
                           queue ignores decode, where it is free
OverrideOwnEntry_M         a BP1 or BP2 override names an entry allocated since the last whole
                           flush, not retired, counting a retire in its cycle
AllocContiguous_M          allocation valid bits are contiguous from bit 0
Bp1OwnGroup_M              a BP1 update overrides an entry of the group allocated in the cycle
                           before and never comes in a restart cycle
Bp2OwnGroup_M              BP2 port k names entry k of the group allocated two cycles before,
                           which no restart and no BP2 override has dropped since, and never
                           comes in a restart cycle
LoopLockIdle_M             a lock comes only while no replay is active, and never in a cycle
                           of a whole flush or of ``flush_all_o``
LoopLockDelivered_M        the entry before the lock entry, which closes the body, has been
                           delivered since the last whole flush and is not retired, counting
                           a retire in the lock cycle
LoopActive_M               outside a whole-flush cycle, ``lb_active_i`` is high exactly from
                           the lock cycle to the exit cycle
LoopTakePresented_M        the loop buffer takes only presented entries whose ``final_end``
                           is 1
LoopExitAtBase_M           an exit comes during a replay, after a cycle of the replay in
                           which ``lb_flushed_o`` was high, with no take in its cycle and no
                           carry-out, and names the next entry owed
UcTakePresented_M          the uop cache takes only presented requests
UcFailDelivered_M          a failure outside a replay names an entry that was delivered and
                           not retired
TrimAfterHead_M            on both paths after a restart, the trim stage reports only after
                           the uop cache has taken the head request
=========================  ==================================================================

The queue ignores decode in the cycle of a whole flush or a legacy-path
flush, and from a loop-buffer lock to the cycle after its exit. A decode
redirect then comes only from an item that is dropped.

The loop-buffer rules are those of the FTQ contract in the uop queue
chapter (sections 3.2, 4, 5 and 7). The uop queue locks one cycle after the
group with the closing branch has transferred to rename, and its lock and
exit pulses are gated by ``flush_all_o``. It replays the entries that
follow the closing entry and takes only valid, final stream entries
(TakeFinal_A). Its exit record names the first entry not replayed, never
has a carry-out (ExitNotCarried_A) and is sent only after ``path_idle_i``,
which includes ``lb_flushed_o``, has been high at least three cycles after
the lock. Every loop-buffer and uop-cache assumption is checked as an assertion
against the real uop queue, uop cache and trim stage in every top-level
test (section 7).

LoopLockIdle_M is stronger than the uop queue in one case. The lock pulse
is gated by ``flush_all_o`` only, so a lock could come in the cycle in which
the whole flush of a decode restart shows. No top-level test has reached
that case, and the proof does not cover it.

The group model of Bp1OwnGroup_M and Bp2OwnGroup_M is the one of the
predictor properties of section 4, kept from the same ports.

3.2 Properties
--------------

The reference model counts the allocation pointer, the delivery pointer and
the retire pointer from the transfers at the ports. The delivery pointer
names the next entry that a path owes. A fetch request taken outside a
replay, a uop-cache request taken on the uop-cache path and an entry taken
by the loop buffer each move it on by one. A whole flush restarts the model
at ``bp_restart_o.next_ftq`` and a partial flush cuts it at
``fetch_flush_o.from``, both applied before the transfers of the cycle in
which the flush output shows. A loop-buffer lock moves the delivery pointer
back to the lock entry, because the uops of the entries from there on are
dropped and replayed. A uop-cache failure moves it back to the failing
entry, from which the legacy path delivers again. After a restart that both
paths serve, the restart entry counts as delivered when the trim stage
keeps the uop cache, with the entry after it for a target in the last
parcel, and a restart request not yet taken is then no longer owed. When
the trim stage splits the entry, the legacy path delivers again from it,
and its first request may start inside the entry. A carried request, which
fetches the last parcel of the entry before the next entry owed for an
instruction that the uop cache leaves open, delivers no entry. A
uop-cache failure during a replay names a dropped entry and is ignored. The properties are listed in the following table.

=========================  =====================================================================
property                   rule
=========================  =====================================================================
FetchInOrder_P             every fetch request taken outside a replay, other than a carried
                           request, names the next entry owed
FetchCarriedBefore_P       a carried request taken outside a replay names the entry before the
                           next entry owed
FetchStopsInReplay_P       from a lock to its exit, the only request taken is the one held in
                           the fetch request register at the lock
FetchRestartOnce_P         a request taken is a restart request exactly when a whole flush has
                           asked for one that has not yet been taken
FetchRestartPc_P           the restart request carries the restart PC
FetchAllocated_P           an ordinary request outside a replay names an allocated entry
FetchPc_P                  an ordinary request outside a replay carries the PC that allocation
                           gave its entry, or its window after a split
UcInOrder_P                uop-cache requests taken on the uop-cache path name the next entries
                           owed, all allocated
UcHeadIsRestart_P          on both paths after a restart, the uop cache takes requests only for
                           the restart entry and, for a target in the last parcel, the entry
                           after it
LoopInOrder_P              the loop buffer takes entries only during a replay, from the next
                           entry owed, all allocated
AllocAtTail_P              ``bp_alloc_ftq_o`` is the model's tail while allocation is ready
RetireBehindTail_P         head <= retire <= tail and tail - head <= depth
TailMatchesModel_P         the queue tail equals the model's
RetireMatchesModel_P       the retire pointer equals the model's
RestartNextCycle_P         a trap-and-redirect, a mispredict resolution or a decode redirect
                           that the queue does not ignore shows the restart request and
                           ``bp_restart_valid_o`` in the next cycle
FetchWithinBound_P         with a restart waiting, or with an entry waiting that has had no
                           uop-cache hit mark since its allocation while the legacy path has
                           delivered alone for two cycles, and fetch ready, a request is
                           taken within 2 cycles
PartialFlushKeepsFinal_P   a partial flush drops no entry that an ``align_info`` port has
                           returned with ``final_end`` = 1 since the entry was allocated,
                           counting the reads of the flush cycle
=========================  =====================================================================

FetchInOrder_P, UcInOrder_P, LoopInOrder_P, FetchAllocated_P and
AllocAtTail_P together state that entries are delivered in allocation
order, by whichever path, with none lost or duplicated between flushes.
FetchWithinBound_P leaves out the cycles in which the loop buffer or a
switch to the uop cache holds legacy fetch, because the queue holds it for
as long as they need. PartialFlushKeepsFinal_P reads only ports. The read
pointers are free, so it covers every entry that the aligner could read.
UcInOrder_P and UcHeadIsRestart_P hold vacuously in the proof, which keeps
the uop cache off. They are checked in simulation only.

The runs check the properties in the following sets.

==============  ==============================================================================
run             properties
==============  ==============================================================================
order           FetchInOrder_P, FetchCarriedBefore_P, FetchStopsInReplay_P,
                FetchAllocated_P, UcInOrder_P,
                UcHeadIsRestart_P, LoopInOrder_P, AllocAtTail_P, RetireBehindTail_P,
                TailMatchesModel_P, RetireMatchesModel_P
restart         FetchRestartOnce_P, RestartNextCycle_P
pc              FetchRestartPc_P, FetchPc_P
progress        FetchWithinBound_P
final           PartialFlushKeepsFinal_P
==============  ==============================================================================

3.3 Results
-----------

The results of the last ``make formal`` run are given in the following
table, with the progress run repeated alone after the last change of
FetchWithinBound_P. A bounded run of depth n checks steps 0 to n - 1 from reset. The
cover task ``ftq.sby cover`` reaches a loop-buffer exit (LoopExit_R) at
step 9, so every bounded FTQ run of ``make formal`` includes replays that
lock, take entries and exit.

================  ==========  ===============================  ==========
run               depth       result                           wall time
================  ==========  ===============================  ==========
ftq order_bmc     14          no failure in steps 0 to 13      114 s
ftq restart_bmc   15          no failure in steps 0 to 14      57 s
ftq pc_bmc        12          no failure in steps 0 to 11      76 s
ftq progress_bmc  15          no failure in steps 0 to 14      56 s
ftq final_bmc     18          no failure in steps 0 to 17      59 s
================  ==========  ===============================  ==========

The unbounded order run (``ftq.sby order``) proved all ten properties of
its set on the queue before its latest change, in 560 s alone and in 625 s
within ``make formal``. It states that entries are delivered in allocation
order, with none lost or duplicated, through the legacy path and the loop
buffer. UcInOrder_P and UcHeadIsRestart_P hold in it vacuously. On the
current queue the same run was stopped after 11 minutes at frame 19 of abc
pdr with seven of the ten properties proved, so ``make formal`` runs the
bounded form. The other unbounded runs did not finish within the time of a
landing run. On the queue before its latest change ``ftq.sby final`` was
stopped after 16 minutes with its property undecided, and ``restart``
(then with the properties of ``pc``) and ``progress`` were stopped after 5
to 12 minutes with none proved. The wall times are those of a machine
shared with other jobs and vary from run to run.

Earlier forms of the twelve properties were proved unbounded on the queue
before the path choice and the loop-buffer side were added, in 2,452 s, and
eleven of them on the queue with the path choice and the uop cache off, in
973 s. With the loop-buffer inputs free, FetchInOrder_P and
FetchAllocated_P failed at step 7, because the loop buffer delivers
entries that the fetch pointer then skips. The loop-buffer assumptions of
section 3.1 and the delivery pointer of section 3.2 were added for that
case.

4 Predictor
===========

4.1 Cut
-------

The proof takes ``flu_bpu`` whole with its table macros and flop arrays.
After the read, every memory of the design is removed and its read data
becomes a free value in each cycle. This takes in the BTB, the bimodal and
tagged tables, the indirect table, the L0 BTB, the RAS, the update buffer
and the BP2 stage arrays, so the proof holds for any table contents and any
BP2 stage data. The control registers of the three stages, the sweep and
the update engine are kept. The inputs are free, and there is no
assumption other than reset in the first cycle.

``tage_slot_tag`` in ``flu_bpu_pkg`` takes the parcel's upper bits by a
shift, so that the function also elaborates with the 2-bit parcel of the
formal build.

4.2 Properties
--------------

The properties keep a model of the groups in BP1 and BP2 from the ports.
A group is the set of entries that one cycle allocates. It enters BP1 in the
next cycle, and it enters BP2 one cycle later unless a restart or a BP2
override comes in its BP1 cycle. The properties are listed in the following
table.

==================  ==========================================================================
property            rule
==================  ==========================================================================
Bp1OwnGroup_P       a BP1 update has ``overrides`` set, names an entry of the group in BP1
                    and is not sent in a restart cycle
Bp2OwnGroup_P       BP2 port k names entry k of the group in BP2, only for a group of more
                    than k entries, and is not sent in a restart cycle
==================  ==========================================================================

They are the FTQ assumptions Bp1OwnGroup_M and Bp2OwnGroup_M, stated on the
predictor's side of the same ports.

4.3 Results
-----------

The results of the last run are given in the following table.

==================  ===============================================
property            result
==================  ===============================================
Bp1OwnGroup_P       proved unbounded
Bp2OwnGroup_P       proved unbounded
==================  ===============================================

The proof took 47 s in the last ``make formal`` run. The cover task reaches
a BP2 update at step 4. A BP1 override needs the 512-cycle table sweep
first, which the cover task does not reach, so the overrides are shown
reachable by simulation only (section 7).

5 Predecode and aligner
=======================

5.1 Cut and assumptions
-----------------------

The wrapper ``flu_align_formal`` holds ``flu_predecode`` and ``flu_aligner``,
a model of the FTQ entries and a model of the I-cache responses. Entries are
allocated on the predicted path: each starts at the next PC of the entry
before it (its target when taken, else the parcel after its end), and only
the first entry after a whole flush starts at a free PC. A live entry
becomes final in any later cycle that a free input chooses and then stays
final, until its slot is allocated again. Its read port returns
``final_end`` = 1 only then, and a free entry reads ``final_end`` = 0.
Window contents and faults are free.

The model gives every entry its final fields from allocation on. In the
RTL, a BP1 or BP2 override can still change the fields of an entry that is
not final. The aligner reads no field of an entry whose ``final_end`` is 0
(all such reads are gated by ``head_final``, ``next_enter`` or
``carried_ready``), so the model covers those cases. This was found by
reading the RTL and is not itself proved.

The assumptions are listed in the following table.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
EndAfterStart_M            an entry's end parcel is not ahead of its start parcel
RespAllocated_M            responses come in entry order, for allocated entries only
RespNotInFlush_M           no response in a flush cycle
RespEndBoundary_M          a not-taken end below the last parcel is an instruction boundary
CarryStartsWindow_M        the entry after a carried first half starts at parcel 0
PartialFlushInside_M       a partial flush keeps at least one entry and drops at least one
NoTakeInFlush_M            decode takes no group in a flush cycle
FinalKept_M                (``kept`` runs only) a partial flush drops no entry that is
                           final, counting from the flush pointer to the tail before the
                           flush
=========================  ==================================================================

``next_valid`` is always 0 in responses, so the parcel of the next window is
never supplied with a response.

5.2 Properties
--------------

The wrapper keeps the last slot taken. The properties are listed in the
following table.

==================  ========================================================================
property            rule
==================  ========================================================================
SlotInOrder_P       within an entry, or into an instruction carried to the next entry, a
                    slot's PC is the PC of the slot before it plus its length. After an
                    entry end the slot is the start PC of the next entry, in that entry or,
                    when that entry's only instruction is carried, in the one after it.
                    No slot follows a fault slot.
SlotPcAtOffset_P    a slot's PC is its entry's window at its offset, or the last parcel of
                    the window before for offset -1
SlotsContiguous_P   ``slot_valid_o`` is contiguous from slot 0
SlotWithinBound_P   a window that ends its entry (no open half at its end) leads to a slot
                    within 3 cycles while decode is ready, nothing is flushed and every
                    answered entry is final. No window is owed a slot from a fault slot
                    to the next whole flush, because the aligner stops there.
==================  ========================================================================

5.3 Results
-----------

The results of the last runs are given in the following table.

==================  ===============================  ===============================
property            align bmc (not in the target)    align kept_bmc
==================  ===============================  ===============================
SlotInOrder_P       fails at step 8                  no failure in steps 0 to 8
SlotPcAtOffset_P    no failure in steps 0 to 7       no failure in steps 0 to 8
SlotsContiguous_P   no failure in steps 0 to 7       no failure in steps 0 to 8
SlotWithinBound_P   no failure in steps 0 to 7       no failure in steps 0 to 8
==================  ===============================  ===============================

The kept run checked steps 0 to 8 in 263 s in the last ``make formal``
run, which runs it to that depth of 9 cycles. The same task run alone
to a depth of 10 cycles found no failure in steps 0 to 9 in 1,218 s. The
free run found its failure in 145 s.

The unbounded task ``kept_prove`` found a failure of an earlier form of
SlotWithinBound_P at step 10, beyond the bounded depth. That form owed a
slot to a window answered after a fault slot, which the aligner never
delivers, as SlotInOrder_P requires. The property was wrong and now
excludes that time. With the corrected property, on the aligner before
its parcel-mask change, ``kept_prove`` ended undecided after 50 minutes.

5.4 Case without the assumption
-------------------------------

Without FinalKept_M, SlotInOrder_P fails. In the trace of the last free run
a partial flush at step 4 drops final entries whose windows have been
answered, and a later slot breaks the order. An earlier run recorded the
following instance of the case. Entry 0 starts at parcel 3 and falls through, and parcel 3 opens a 32-bit
instruction, so the instruction is carried into entry 1. Both entries are
final, and the windows of entries 0 and 1 are both in the fetch buffer when
a partial flush with ``from`` = 1 arrives. The carried instruction leaves
with the second half from the dropped window, and the refetched window of
entry 1 is then entered at its start parcel instead of after the carried
half. The parcel at the start of entry 1 therefore leaves twice, once as the
upper half of the carried instruction and once as an instruction of its
own. Section 4.5 of the decode path chapter keeps a carry only for an entry
older than ``from``, so the carry should have been dropped and formed again
from the kept window.

The case needs a partial flush that drops a final entry. In the integrated
design that cannot happen, as section 6 shows.

6 Override timing
=================

A partial flush comes from a BP1 or BP2 override of entry e and drops the
entries from e + 1 on. The aligner steers only entries whose read port
returns ``final_end`` = 1, and BP2 sets ``final``. The predictor corrects a
group in BP1 one cycle after its allocation and writes it final in BP2 one
cycle later, in allocation order, and BP2 sends valid updates only up to its
own override. Entry e + 1 is allocated with e or after it, so its BP2
update comes no earlier than that of e, and in the same cycle only when e
is not overridden. An override of e therefore always comes before e + 1
is final. The queue cuts its tail at the edge that ends the override cycle,
and the flush shows one cycle later, so in the flush cycle the dropped
entries are no longer live and read ``final_end`` = 0 (TailMatchesModel_P
gives the tail equal to ``from`` in that cycle).

The assumptions of this argument are discharged as given in the following
table.

=======================  ==========================================  ===============================
assumption               discharged by                               status
=======================  ==========================================  ===============================
FinalKept_M (aligner)    PartialFlushKeepsFinal_P (FTQ)              bounded, 18 cycles
Bp1OwnGroup_M (FTQ)      Bp1OwnGroup_P (predictor, tables cut)       proved unbounded
Bp2OwnGroup_M (FTQ)      Bp2OwnGroup_P (predictor, tables cut)       proved unbounded
=======================  ==========================================  ===============================

OverrideOwnEntry_M of the FTQ follows from Bp1OwnGroup_M and Bp2OwnGroup_M
except for its retire part, which rests on the interface rule that an entry
retires only after its instructions have reached rename and retired
(doc/interface.rst, section 4.4), many cycles after BP2. AllocContiguous_M
is the predictor's assertion AllocContiguous_A, which is checked in
simulation only.

The chain does not need the I-cache latency. With the latencies of the
RTL the dropped windows are in any case not yet answered: a request for
e + 1 is taken one cycle after that of e at the earliest, its window is
valid two cycles after that, and the I-cache drops a window in F3 in the
cycle that its flush shows. After a restart, whose request is taken in the
allocation cycle of e, the response of e + 1 and the flush of a BP2
override of e fall in the same cycle, so there is no margin in that case.

The other assumptions of the aligner cut are not discharged by a proof.
RespNotInFlush_M is stronger than the I-cache, which can return a window
of a surviving entry in the cycle of a partial flush.

7 Simulation
============

``make formal-sim`` runs the concurrent forms of the properties in the
simulator, two simulations at a time (``FORMAL_SIM_JOBS``). The predictor
properties are bound into the predictor unit test on its eight seeds, and
the FTQ and predictor properties are bound into every top-level test
(``dv/formal/top_sim.f``), with the uop cache and the loop buffer as each
test configures them. There every FTQ assumption is checked as an
assertion against the real predictor, decode, uop cache, uop queue and
back-end model. A run fails on any property or assumption report. A
top-level test of the known failures may fail its own measurement, but not
a property.

In the last ``make formal-sim`` run no property or assumption failed in
the eight predictor runs or in the 95 top-level tests, which took 222 s of
wall time. The known failures uc_carried_patch and uc_vtype_return failed
their own checks only, and every other test passed. In the ``make formal``
run before it, FetchWithinBound_P failed in uc_vtype_exit, where a switch
to the uop cache held legacy fetch at an entry whose hit mark a later
lookup had cleared. The property now leaves out every entry that had a hit
mark since its allocation.

Earlier forms of the FTQ properties described the legacy path only, and
with the uop cache and the loop buffer connected they failed in 69 of the
76 tests. The delivery pointer of section 3.2 follows all three paths.
With LoopInOrder_P and UcInOrder_P inverted in a copy of the properties,
hot_loop_lb and hot_loop report failures, so both properties are exercised
by the tests that use the loop buffer and the uop cache.

The FTQ unit test with the properties bound (``dv/formal/ftq_sim.f``) is
not part of the target. Its models drive inputs outside the assumptions on
purpose (resolutions and decode redirects for entries that are not live,
BP1 updates without an override), so assumption checks fail there and the
reference pointers lose track.

8 Properties not yet proved
===========================

The three properties of the specification are covered as follows.

* Order of instruction PCs is checked to a bound for the FTQ to fetch and
  the loop buffer, with the uop cache off, and at the aligner output. It
  was proved unbounded for the FTQ on the queue before its latest change. In
  simulation the same properties follow every delivery path, the uop cache
  included. The decode stage and fusion are not in a cut yet, so fused
  pairs are not counted.
* No hit returning an entry filled before an accepted invalidation is not
  proved. The uop cache is in no proof, and the I-cache at the formal size
  truncates each 256-bit AXI beat to the 64-bit window in
  ``flu_icache_miss``, so a line fill does not hold the data it reads.
* A redirect yields a restart fetch request in the next cycle, and a window
  that ends its entry yields a slot within 3 cycles, both to a bound. The
  I-cache, and so the whole path from redirect to a uop or a fault, is not
  in a cut.

The path choice with the uop cache on (a switch only at an entry boundary,
and every entry delivered once by exactly one path, in order) is in no
proof. It is checked by the path choice's unit test and, through
UcInOrder_P, UcHeadIsRestart_P and the delivery pointer, in the top-level
tests with the uop cache on. A bounded run of the order set with the uop
cache on and its inputs free except for the rules of section 3.1 fails
FetchInOrder_P at step 6 in the following case. After a restart that both
paths serve, fetch is not ready until the trim stage keeps the uop cache.
In the first cycle on the uop-cache path the restart request is still
valid, while ``legacy_flush_o`` is high, and fetch takes it. The restart
entry then goes to fetch after the uop cache has delivered it. Whether
fetch can stay not ready for that long after a restart is not shown. With
that case excluded, the run fails at step 7 because the rules do not yet
give the loop buffer's lock a distance from a restart, so a proof with the
uop cache on needs timing rules for the uop-cache and trim-stage inputs
first.
