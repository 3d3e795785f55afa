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
pointers or the stage registers.

Some proofs follow one item that the proof chooses (a line, an event, an
instruction). The choice is a signal of the property module that nothing
drives, and the proof script turns every undriven signal into a free input
before the design is optimized, because an optimizer may otherwise give an
undriven signal a different value at each use. In simulation the same
choice is made at random or from the latest event.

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

One detail of ``flu_icache_miss`` exists only because the formal build has
windows narrower than an AXI beat. A read burst there uses an ``ARSIZE`` of
the window size and each beat is taken from the byte lanes of its window. In
the shipped build the window is the whole beat, so the detail reduces to the
shipped logic. A buffer waits to send its read address while other fills,
the window in F3 and the lines held for a restart hold every way of its
set, and the held lines give way when they and the window alone would
hold them all (fetch chapter, section 4). With two ways and eight
buffers the formal build waits there far more often than the shipped one.

An assumption of one proof should be an interface rule or a property that
another proof proves. Section 6 gives that chain for the partial flushes
that the predictor's overrides cause, section 3.4 for the restart that
both paths serve and section 9 for the three properties of the
specification, and they name the assumptions that are not yet discharged.

2 Runs
======

``make formal`` runs the proofs in the following table, two at a time, and
alongside them the simulator runs of section 10. ``make formal-proofs`` runs
the proofs alone. Each proof run has a time-out of 1,800 s, and a run that
times out or ends undecided fails. ``FORMAL_RUNS`` names the runs as
``file:task``, the longest first, and ``FORMAL_JOBS`` the number run at
once. In the last run the proofs (``make formal-proofs``) took 599 s of
wall time on a machine shared with other jobs (a load average of 4 to 7 on
eight cores). Their longest runs were ``align kept_bmc`` (406 s),
``icache stale_bmc`` (101 s) and ``ftq_uc order_bmc`` (65 s, bounded at
12 cycles for its time, section 3.3). A run before it, with the
longest runs not yet first and a load average of 8 to 18, took 804 s. The
simulator runs (``make formal-sim``) took 1,154 s at the higher load. The
two targets were started apart, so ``make formal`` as a whole was not
timed. Its wall time is that of the simulator runs, because the proofs run
alongside them and end first. The three runs added after that run were
timed together with ``make formal-proofs FORMAL_RUNS="icache:miss_bmc
icache:order_bmc trim:order"``, two at a time at a load average near 20,
and took 166 s of wall time: ``icache miss_bmc`` 165 s, ``icache
order_bmc`` 152 s and ``trim order`` 4 s. ``seq bmc`` took 77 s in ``make
formal-proofs FORMAL_RUNS="seq:bmc decoder:prove fusion:prove"``. These
four runs were not timed within a whole ``make formal-proofs`` run. The
last whole ``make formal``, in ``.ci/run`` beside ``make coverage``, passed
every run in 1,585 s of wall time for the proofs, with ``align kept_bmc``
the longest at 1,155 s of its time-out of 1,800 s and ``icache hit_bmc``
next at 389 s, and 1,146 s for the 274 simulator runs on the shared
machine.

====================  =========================  =================  ==========================
run                   cut                        engine             mode
====================  =========================  =================  ==========================
ftq_uc order_bmc      ``flu_ftq``, uop cache     abc bmc3           bounded, 12 cycles
                      on
ftq_uc offuc_bmc      same                       abc bmc3           bounded, 14 cycles
ftq_uc restart_prove  same                       abc pdr            unbounded
ftq restart_bmc       ``flu_ftq``, uop cache     abc bmc3           bounded, 15 cycles
                      off
ftq pc_bmc            same                       abc bmc3           bounded, 12 cycles
ftq progress_bmc      same                       abc bmc3           bounded, 15 cycles
ftq final_bmc         same                       abc bmc3           bounded, 18 cycles
bpu prove             ``flu_bpu``, tables cut    abc pdr            unbounded
align kept_bmc        ``flu_predecode`` and      smtbmc, bitwuzla   bounded, 9 cycles
                      ``flu_aligner``, final
                      entries kept
icache ready_prove    ``flu_icache``             abc pdr            unbounded
icache stale_bmc      ``flu_icache``, one line   smtbmc, bitwuzla   bounded, 12 cycles
icache order_bmc      ``flu_icache``, ITLB,      smtbmc, bitwuzla   bounded, 10 cycles
                      miss buffers, arrays,
                      invalidation and
                      prefetch cut
icache miss_bmc       ``flu_icache``             smtbmc, bitwuzla   bounded, 12 cycles
icache hit_bmc        ``flu_icache``             smtbmc, bitwuzla   bounded, 14 cycles
trim prove            ``flu_uc_trim``            abc pdr            unbounded
trim order            same                       abc pdr            unbounded
merge prove           ``flu_uc_merge``           abc pdr            unbounded
tracker bmc           ``flu_sp_tracker``, sums   abc bmc3           bounded, 6 cycles
                      cut
seq bmc               ``flu_sequencer``, vtype   abc bmc3           bounded, 12 cycles
                      tracker cut
uq lock_prove         ``flu_uop_queue_loop``,    abc pdr            unbounded
                      detection, replay and
                      table cut
decoder prove         ``flu_decoder``            abc pdr            unbounded
decode bmc            ``flu_decode``, decoders   smtbmc, yices      bounded, 8 cycles
                      cut
fusion prove          ``flu_fusion``             abc pdr            unbounded
====================  =========================  =================  ==========================

The FTQ runs check disjoint sets of the FTQ properties (sections 3.2 and
3.4) under the same assumptions. The runs with the uop cache on leave
``cfg_i.uop_cache_off`` free, so they cover the queue with the uop cache
off as well, and the order set runs there only. The other tasks of the
same files are not part of ``make formal``. They are listed in the
following table.

==============================  ===============================================================
task                            purpose
==============================  ===============================================================
``ftq.sby order``,              unbounded forms of the FTQ runs with the uop cache off
``restart``, ``pc``,            (abc pdr)
``progress``, ``final``
``ftq.sby order_bmc``           the order set with the uop cache off, depth 14
``ftq.sby order_lemma``         the unbounded order run with RedirectWithFlush_P and
                                FetchRestartOnce_P added as lemmas
``ftq.sby all_bmc``             bounded run of all FTQ properties together, depth 16
``ftq.sby cover``               reachability of the FTQ covers, depth 20
``ftq_uc.sby offuc_prove``      FetchOffUcPath_P unbounded
``ftq_uc.sby cover``            reachability of the uop-cache path covers and the loop-buffer
                                exit with the uop cache on, depth 14
``bpu.sby cover``               reachability of the predictor covers, depth 8
``align.sby bmc``               the aligner cut without FinalKept_M, depth 10. It shows the
                                case of section 5.4 and is expected to fail.
``align.sby prove``             unbounded forms of the two aligner runs
``kept_prove``
``icache.sby stale_prove``      unbounded form of the stale-line run
``icache.sby stale_cover``      reachability of the stale-line covers, depth 14
``icache.sby order_prove``      unbounded form of the order run (section 7.5)
``icache.sby order_cover``      reachability of the order covers, depth 10
``icache.sby miss_cover``       reachability of a hit and a miss window after a restart, depth 14
``trim.sby order_cover``        reachability of the trim-stage order covers, depth 6
``decode.sby prove``, ``kind``  unbounded forms of the decode run (abc pdr, k-induction)
``decode.sby cover``            reachability of the decode cover, depth 10
``fusion.sby cover``            reachability of the fusion cover, depth 4
``tracker.sby prove``           unbounded form of the stack tracker run
``tracker.sby cover``           reachability of the stack tracker covers, depth 6
``seq.sby prove``               unbounded form of the sequencer run (abc pdr)
``seq.sby cover``               reachability of the sequencer covers, depth 10
``uq.sby cover``                reachability of a loop-buffer lock with the table cut,
                                depth 12
==============================  ===============================================================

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
RetireSent_M               a retire names an entry that is allocated, delivered whole and not
                           retired. An entry that the trim stage split is delivered whole
                           only once the legacy path has delivered its rest.
RetireAfterTrim_M          while both paths serve a restart, only entries older than the
                           restart entry retire
ResolveSent_M              a mispredict resolution names an entry that is allocated,
                           delivered and not retired, counting a retire in its cycle
DecodeRedirectSent_M       the same for a decode redirect, and the entry is not older than
                           the restart entry of the last ``flush_all_o``, except in a cycle
                           in which the queue ignores decode, where it is free
OverrideOwnEntry_M         a BP1 or BP2 override names an entry allocated since the last whole
                           flush, not retired, counting a retire in its cycle
AllocContiguous_M          allocation valid bits are contiguous from bit 0
RestartAllocates_M         in a cycle of ``bp_restart_valid_o`` the predictor allocates
                           whenever ``bp_alloc_ready_o`` is high
Bp1OwnGroup_M              a BP1 update overrides an entry of the group allocated in the cycle
                           before and never comes in a restart cycle
Bp2OwnGroup_M              BP2 port k names entry k of the group allocated two cycles before,
                           which no restart and no BP2 override has dropped since, and never
                           comes in a restart cycle
LoopLockIdle_M             a lock comes with ``lb_active_i`` high, after a cycle in which it
                           was low, and never in a cycle of ``flush_all_o``
LoopLockDelivered_M        the entry before the lock entry, which closes the body, has been
                           delivered since the last ``flush_all_o``, is kept by the flushes
                           since and is not retired, counting a retire in the lock cycle
LoopLockAfterTrim_M        no lock comes while both paths serve a restart
LoopActive_M               outside a whole-flush cycle, ``lb_active_i`` is high exactly from
                           the lock cycle to the exit cycle
LoopTakePresented_M        the loop buffer takes only presented entries whose ``final_end``
                           is 1
LoopExitAtBase_M           an exit comes during a replay, after a cycle of the replay in
                           which ``lb_flushed_o`` was high, with no take in its cycle and no
                           carry-out, and names the next entry owed
UcTakePresented_M          the uop cache takes only presented requests
UcFailDelivered_M          a failure outside a replay names an allocated entry that was
                           delivered or is the next entry owed, and is not retired. While
                           both paths serve a restart it names the restart entry or, for a
                           target in the last parcel, the entry after it.
TrimAfterHead_M            on both paths after a restart, the trim stage reports only after
                           the uop cache has taken the head request
TrimAfterFinal_M           on both paths after a restart, the trim stage reports only on an
                           allocated entry that a BP2 update, or a decode redirect that the
                           queue does not ignore, has named since its allocation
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
test (section 10).

LoopLockIdle_M is the uop-queue property LockIdle_P (section 8.7), proved
unbounded. The uop queue does not see a decode restart until its flush
shows, so a lock may come in the cycle in which the whole flush of a decode
restart shows, and the proof allows it. LoopLockDelivered_M therefore counts
from the last ``flush_all_o`` and not from the last whole flush, because a
decode restart keeps the entries older than its own.

LoopLockAfterTrim_M, RetireAfterTrim_M and TrimAfterFinal_M rest on the
merge and the trim stage. While both paths serve a restart the merge holds
every legacy uop (MergeLegacyHeld_P, section 8.5), and the trim stage passes
the uops of the restart entry only once the entry is final and reports with
the group that holds its last uop. The path leaves that mode in the cycle
after the report. The closing entry of a loop body and every entry that
retires have reached rename whole, so a lock and such a retire come only
after the report. They are checked in simulation in every top-level test.
DecodeRedirectSent_M bounds the redirect from below because ``flush_all_o``
empties decode, so no instruction of an older entry is left to redirect.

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
dropped and replayed. A lock in the cycle of a decode restart can move it
back past that restart's entry, so a partial flush cuts the delivery pointer
by its distance from the retire pointer. A uop-cache failure moves it back to the failing
entry, from which the legacy path delivers again. The exception is a
failure of the carried-in window while both paths serve a restart, with
``uc_fail_carried_i`` set. The legacy path then goes on without a flush and
delivers that window from its own fetch (FTQ chapter, section 10.3), so the
delivery pointer stays. After a restart that both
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
FetchAllocated_P           an ordinary request (neither a restart nor a carried request)
                           outside a replay names an allocated entry
FetchPc_P                  an ordinary request outside a replay carries the PC that allocation
                           gave its entry, or its window after a split
UcInOrder_P                uop-cache requests taken on the uop-cache path name the next entries
                           owed, all allocated
UcHeadIsRestart_P          on both paths after a restart, the uop cache takes requests only for
                           the restart entry and, for a target in the last parcel, the entry
                           after it
UcHeadAllocated_P          on both paths after a restart, the uop cache takes a request only
                           once the restart entry is allocated or in the cycle of its
                           allocation, unless a whole flush is taken in that cycle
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
UcInOrder_P, UcHeadIsRestart_P and UcHeadAllocated_P hold vacuously in the
runs with the uop cache off. The order run with the uop cache on (section 3.4) checks them to
its depth.

The runs check the properties in the following sets.

==============  ==============================================================================
run             properties
==============  ==============================================================================
order           FetchInOrder_P, FetchCarriedBefore_P, FetchStopsInReplay_P,
                FetchAllocated_P, UcInOrder_P, UcHeadIsRestart_P,
                UcHeadAllocated_P, LoopInOrder_P, AllocAtTail_P, RetireBehindTail_P,
                TailMatchesModel_P, RetireMatchesModel_P
restart         FetchRestartOnce_P, RestartNextCycle_P
pc              FetchRestartPc_P, FetchPc_P
progress        FetchWithinBound_P
final           PartialFlushKeepsFinal_P
==============  ==============================================================================

3.3 Results
-----------

The results of the last run of the FTQ proofs, two at a time through
their ``make formal-proofs`` targets, are given in the following table. A
bounded run of depth n checks steps 0 to n - 1 from reset. The
cover task ``ftq.sby cover`` reaches a loop-buffer exit (LoopExit_R) at
step 9 on the present rules, so the bounded FTQ runs include replays that
lock, take entries and exit.

==================  ==========  ===============================  ==========
run                 depth       result                           wall time
==================  ==========  ===============================  ==========
ftq_uc order_bmc    12          no failure in steps 0 to 11      97 s
ftq_uc offuc_bmc    14          no failure in steps 0 to 13      23 s
ftq_uc              unbounded   proved                           13 s
restart_prove
ftq restart_bmc     15          no failure in steps 0 to 14      207 s
ftq pc_bmc          12          no failure in steps 0 to 11      101 s
ftq progress_bmc    15          no failure in steps 0 to 14      127 s
ftq final_bmc       18          no failure in steps 0 to 17      106 s
==================  ==========  ===============================  ==========

The order set with the uop cache on is bounded at 12 cycles to keep the
proofs within the time of a landing run. At 14 cycles it took 1,165 s in
the previous ``make formal`` run, on the RTL before the present path
choice. The time of abc bmc3 more than doubles with each step (steps 10 and 11
ended after 21 s and 53 s of the present run, and after 73 s and 167 s of
a run at a higher load), so steps 12 and 13 would add several times the
run's present time. The task ``ftq_uc.sby cover`` shows what
12 cycles contain with the uop cache on. A request is taken on the
uop-cache path (UcTake_R) and a failure is reported there (UcFailOnPath_R)
at step 7, the path switches from the uop cache back to the legacy path
(UcSwitchOut_R) at step 8, and a loop-buffer exit (LoopExit_R) is reached
at step 9. Each of these is followed by at least two checked steps. Orders
that need more than one switch in and out of the uop cache, or a second
switch after a loop-buffer exit, are beyond the bound.

The order set with the uop cache off (``ftq.sby order_bmc``) checked steps
0 to 13 with no failure in an earlier run alone. It was not run on the
present RTL and is not part of ``make formal``.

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

Two further attempts were made on the order set with the assumptions of
section 3.4 in force, each stopped undecided at a limit of 900 s. The plain
run (``ftq.sby order``) reached frame 19 of abc pdr with five of its ten
properties proved. The run with RedirectWithFlush_P and FetchRestartOnce_P
added as lemmas (``ftq.sby order_lemma``) reached frame 15 with seven of its
twelve properties proved. The FTQ sets therefore stay bounded, at the
depths of the table above. No invariant was written that relates the
model's delivery pointer to the queue's fetch, path and loop pointers, so
the engine has to find those relations itself.

Earlier forms of the twelve properties were proved unbounded on the queue
before the path choice and the loop-buffer side were added, in 2,452 s, and
eleven of them on the queue with the path choice and the uop cache off, in
973 s. With the loop-buffer inputs free, FetchInOrder_P and
FetchAllocated_P failed at step 7, because the loop buffer delivers
entries that the fetch pointer then skips. The loop-buffer assumptions of
section 3.1 and the delivery pointer of section 3.2 were added for that
case.

When the loop-buffer lock began to withdraw a held fetch request,
``restart_bmc`` failed FetchRestartOnce_P at step 14 and ``progress_bmc``
failed FetchWithinBound_P at step 8, both in one case. A decode restart was
taken in cycle 3. In cycle 4, which showed its whole flush and its restart
request, fetch was not ready and the loop buffer locked at the restart
entry. The lock withdrew the restart request, so the restart stayed owed
while fetch was ready, and the first request taken after the exit was an
ordinary one. That was a design fault, because the first request taken
after a whole flush must be its restart request, which the I-cache order
runs take as RedirectToEmpty_M (section 7.4). The lock now leaves a restart
request in place, and fetch takes it in the next cycle (FTQ chapter,
section 4.2). No property or assumption was changed. Run alone on the
mended queue, ``restart_bmc`` and ``progress_bmc`` checked steps 0 to 14
with no failure in 34 s and 27 s, and ``pc_bmc`` and the ``order_bmc`` run
of ``ftq_uc.sby`` passed at their depths in 27 s and 53 s.

3.4 Restart with the uop cache on
---------------------------------

The runs of ``ftq_uc.sby`` take the same cut with the uop cache enabled and
the same assumptions, plus the four of the following table, which the runs
with the uop cache off take as well.
RestartOffUcPath_P states that fetch holds no restart request on the
uop-cache path, and FetchOffUcPath_P that it holds no request at all there.
RedirectWithFlush_P states that a restart request is shown only in the
cycle of its whole flush or in the cycle after it.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
ReadyAfterFlush_M          fetch is ready in the cycle after a whole flush
TrimOutsideFlush_M         the trim stage reports no outcome in a cycle of ``flush_all_o``
UcFailOutsideFlush_M       the merge reports no uop-cache failure in a cycle of
                           ``flush_all_o``
LegacyLastFetched_M        the merge reports the last legacy uop of an entry only when fetch
                           has taken a request for that entry since the last
                           ``flush_all_o`` or ``legacy_flush_o`` and no flush has dropped
                           the entry since. A flush drops the entries from its pointer to
                           the tail, and also a restart request taken before its entry was
                           allocated.
=========================  ==================================================================

A restart that both paths serve shows its request and its whole flush in
cycle 1, and the trim stage, which reads that flush, reports no outcome in
cycle 1. Fetch is ready in cycle 2 at the latest, so the restart request
is taken in cycle 1 or 2. When the trim stage keeps the uop cache, the path
choice moves to the uop-cache path one cycle after the report, so in cycle
3 at the earliest, when the request is no longer held. The duplicate
restart found by the earlier bounded run with free trim-stage and ready
inputs, in which fetch took the held restart request in the first cycle on
the uop-cache path, therefore cannot happen in the design.
FetchOffUcPath_P also covers a switch from the legacy path, whose last
legacy uop before the switch point needs the request of that entry taken.

The same holds when the uop cache reports a failure of the entry after the
restart entry, which hands delivery to the legacy path with a legacy-path
flush one cycle later. The merge reports no failure in cycle 1, so that
flush comes in cycle 3 at the earliest and drops a restart request taken in
cycle 2.

ReadyAfterFlush_M is the I-cache property ReadyAfterFlush_P (section 7),
because the I-cache sees every whole flush of the FTQ. TrimOutsideFlush_M is
the trim-stage property DoneOutsideFlush_P and UcFailOutsideFlush_M the
merge property FailOutsideFlush_P, because the ``flush_all_i`` of both units
is the FTQ's ``flush_all_o``. All three are proved unbounded, the merge's on
the merge before its rebuild.
LegacyLastFetched_M is a rule of the merge, which holds its last legacy uop
in a register cleared by those two flushes. It is checked in simulation
only, against the real merge in every top-level test.

The run ``restart_prove`` proves RestartOffUcPath_P and
RedirectWithFlush_P unbounded in 15 s alone. The same run with
LegacyLastFetched_M removed also proves both, so the restart handover rests
only on assumptions that other proofs discharge and on those of section
3.1.

FetchOffUcPath_P, which also covers the switch from the legacy path,
failed at step 13 in ``offuc_bmc`` on the earlier rules. The trace was
analysed and is not a design fault. A back-end restart at entry 2 had its
restart request taken before entry 2 was allocated, and a decode redirect
of entry 0, delivered before that restart, then restarted at entry 1. The
fetch mark of entry 2 survived that flush, because the model of
LegacyLastFetched_M cleared only allocated entries, so the merge could
report the last legacy uop of entry 2 from the dropped request, and the
switch to the uop-cache path completed while fetch held the new request
for entry 2. Neither input can occur: a ``flush_all_o`` empties decode, so
no older entry is left to redirect, and a flush drops the uops of every
entry from its pointer on. DecodeRedirectSent_M and LegacyLastFetched_M now
state both rules.

The order set with the uop cache on (``order_bmc`` of ``ftq_uc.sby``)
failed LoopInOrder_P at step 6 on the earlier rules. The trace was
analysed and is not a design fault either. The loop buffer locked one cycle
after a back-end restart that both paths served, before the trim stage
reported on the restart entry, and the report then moved the delivery
pointer past the entry that the replay took. In the design the closing
entry reaches rename only through the merge, which holds legacy uops while
both paths run, and the trim stage, whose report ends that mode, so
LoopLockAfterTrim_M now states that no lock comes in that mode. The runs
that followed showed four further gaps in the rules, each from a trace at
step 6 or 7. A retire came for an entry split by the trim stage before the
legacy path had delivered its rest, and another for the restart entry
before the trim stage reported (RetireSent_M, RetireAfterTrim_M). The uop
cache failed an entry that was not allocated (UcFailDelivered_M). The trim
stage reported on an entry that was not yet final (TrimAfterFinal_M).
FetchAllocated_P also covered carried requests, which name the entry
before the next entry owed, so it now leaves them to FetchCarriedBefore_P,
as section 3.2 states.

When legacy fetch began to send the carried-in window of a restart to the
last parcel while both paths run, ``order_bmc`` failed FetchInOrder_P and
FetchAllocated_P at step 7 and ``offuc_bmc`` failed FetchOffUcPath_P at
step 7. Both traces show a design fault. In the order trace the restart
request for entry 0 was taken in the cycle of its whole flush, and the
request for entry 1 was formed in the next cycle, in which the uop cache
failed entry 1. The request was taken one cycle later together with the
legacy-path flush, which the I-cache applies before the transfer of its
cycle, and the legacy path resumed at entry 1 and fetched it a second time.
In the fetch-off trace the request for entry 1 was held with fetch not
ready until the trim stage kept the uop cache, and it was still presented
in the first cycle on the uop-cache path. The path choice now withdraws a
held carried-in window request in the cycle of the legacy-path flush that
ends both paths (FTQ chapter, section 4.2). The properties were left as
they were. The delivery model follows the rule of the FTQ chapter, section
10.3, that a failed carried-in window after a target that holds only an
open first half leaves delivery with the legacy path (section 3.2). The
next run failed FetchInOrder_P at step 8 on an input that cannot occur: the
uop cache failed entry 2 while both paths served a restart at entry 0, and
only entries 0 and 1 had been requested from it. The carried-in window
fetch had moved the next entry owed to entry 2, which UcFailDelivered_M
then allowed. UcFailDelivered_M now limits a failure on both paths to the
entries that UcHeadIsRestart_P allows the uop cache to take. On the mended
path choice, run two at a time, ``order_bmc`` and ``offuc_bmc`` passed at
their depths in 31 s and 16 s, and ``ftq_uc restart_prove``, ``ftq
restart_bmc``, ``pc_bmc``, ``progress_bmc`` and ``final_bmc`` passed in 5
s, 38 s, 27 s, 24 s and 45 s. The narrower UcFailDelivered_M and the other
FTQ properties held in the simulator forms of nine top-level tests with the
uop cache on at seed 1, among them latency_uc_straddle, uc_straddle_switch,
uc_overlap_switch and rom_target_latency_uc, which then failed only its own
check of ROM-first targets.

On the present rules ``offuc_bmc`` checks FetchOffUcPath_P in steps 0 to 13
and ``order_bmc`` the order set in steps 0 to 11, both with no failure, and
both runs are part of ``make formal``. The order run with the uop cache on
leaves the configuration free, so it replaces the order run with the uop
cache off there. The new rules of sections 3.1 and 3.4 are checked as
assertions against the real units in every top-level test (section 10).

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

The proof took 33 s in the last ``make formal`` run. The cover task reaches
a BP2 update at step 4. A BP1 override needs the 512-cycle table sweep
first, which the cover task does not reach, so the overrides are shown
reachable by simulation only (section 10).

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

The kept run checked steps 0 to 8 in 406 s in the last ``make
formal-proofs`` run, which runs it to that depth of 9 cycles. It is the
longest proof run, and it is not cut to 8 cycles, because step 8 is the
first step at which the free run fails SlotInOrder_P (section 5.4), so a
shorter run would not reach the case that FinalKept_M excludes. The same task run alone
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
simulation only. RestartAllocates_M follows from the predictor's
allocation, which in a restart cycle waits only for ``bp_alloc_ready_i``,
and is checked in simulation only.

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

7 I-cache
=========

7.1 Cut and assumptions
-----------------------

The proof takes ``flu_icache`` whole at the formal size, with its ITLB,
replay queue, miss buffers, prefetcher and arrays. Every input is free.
The stale-line runs follow one physical line and one event on it, an
accepted invalidation of the line or a fence.i, both chosen by the proof,
and constrain the inputs as the following table gives.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
RedirectWithFlush_M        a restart request comes only in a cycle of a whole flush or in the
                           cycle after one (RedirectWithFlush_P of the FTQ)
BeatOpen_M                 an R beat names an ID with an open burst
BeatLast_M                 a burst has two beats, with ``axi_r_last_i`` on the second
BeatBytes_M                a beat of the line whose burst was requested in the cycle of the
                           event or later carries the new bytes of its window in its byte
                           lanes, and a beat of a burst requested earlier carries other bytes
NoTranslation_M            M mode or Bare mode, so the window address is the physical address
NoWalk_M                   no walk response, because no walk is requested without translation
=========================  ==================================================================

BeatBytes_M is the L2 rule of the interface chapter (section 4.8) for a
request issued in or after the cycle in which an invalidation was
accepted. For a fence.i it is the rule of section 5 of that chapter that
fetch after a fence.i takes its bytes from bursts requested after the
fence.i transfer. ``fence_i_i`` reaches the I-cache in the cycle after
that transfer, so a request in the cycle of ``fence_i_i`` already follows
it. The assumption makes every old copy of the line differ from the new
bytes, so a stale window shows at the output.

7.2 Properties
--------------

The properties are listed in the following table.

=====================  ===============================================================
property               rule
=====================  ===============================================================
ReadyAfterFlush_P      ``fetch_req_ready_o`` is high in the cycle after a whole flush
NoStaleHit_P           after the event and a later whole flush, a window (or the next
                       parcel of a straddling window) of the line is returned without a
                       fault only once a beat of a burst requested in the cycle of the
                       event or later has written that half line
NoStaleWindow_P        after the event and a later whole flush, every window of the line
                       returned without a fault holds the new bytes
NoStaleNextParcel_P    the same for the next parcel of a straddling window
=====================  ===============================================================

The later whole flush stands for the restart that follows a fence.i and
drops fetches that read the line before the event. A fetch that read the
line in the cycle of the event or earlier may return the old bytes (section
5 of the interface chapter), so the properties do not cover the time
between the event and that flush. Eviction, the victim choice and fills
that an invalidation kills are all inside the cut. Parity errors cannot
occur, because the arrays hold what was written, so the parity
invalidation is not exercised. Translation, the ITLB and sfence.vma are
outside the stale-line runs. The uop-cache part of property 2 waits for the
rebuilt uop-cache tag store.

7.3 Results
-----------

ReadyAfterFlush_P is proved unbounded. The stale-line run of ``make
formal`` checks steps 0 to 11 of the three stale-line properties with no
failure, in 33 s when run alone. Run alone to depths of 13 and 14 it
checked steps 0 to 12 and 0 to 13 with no failure, in 116 s and 590 s.
The cover task (``stale_cover``) reaches StaleChecked_R at step 5 and
TrackedBeat_R at step 6. The checked case is reachable within 12 steps:
before the first two changes below, the run failed at step 11, and before
the third at step 9, with a window of the line returned after the event
and the flush.

The earlier runs failed in three cases. In the first, the fetch unit read the
next page for a straddling window from a new restart request that it had
not accepted, while an older request was issued from the replay queue. The
FTQ never shows a restart request to a queue that holds requests without a
whole flush, which RedirectWithFlush_P proves (section 3.4), and the run
now takes that rule. In the second, three fills of one set were in flight
with two ways, so two fills were given the same way, and the line of one
was installed with the bytes of the other. Only the formal build can have
more miss buffers than ways, and its buffers now wait for a free way
(section 1). In the third, a miss buffer whose read transferred in the
cycle of a fence.i kept its read through the kill, as the design intends,
and installed the old bytes that BeatBytes_M gave that read. The read
follows the fence.i transfer, so the interface requires the new bytes for
it, and BeatBytes_M now gives them to a read in the event's cycle (section
7.1).

7.4 Window order
----------------

The order runs (``icache.sby order_bmc``, ``order_prove``) take
``flu_icache`` with its ITLB, miss buffers, arrays, invalidation unit and
prefetcher cut to free values (``flu_itlb``, ``flu_icache_miss``,
``flu_icache_store``, ``flu_icache_inval``, ``flu_prefetch``). The replay
queue, the F1 select, F2 and F3 are kept, so the order holds whatever hit,
miss, fault, wake-up, kill or parity outcome the cut units report, in any
cycle. A model in ``flu_icache_order_props`` holds the requests owed a
window, oldest first, with the FTQ entry, start parcel and redirect flag of
each, and follows the rules of sections 2.3 and 2.5:

* a window that leaves removes the oldest request
* a fault window at the output drops every younger request and stops the
  stream, and while it is stopped a request other than a redirect is
  dropped, until a whole flush, a redirect or a partial flush that drops
  the faulting entry
* a whole flush drops every request accepted before its cycle
* a partial flush drops every request whose entry is not older than
  ``from``, including one accepted in its cycle

The proof also follows one request that it chooses freely, with its window
address. The input rules are given in the following table.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
OrderRedirectWithFlush_M   RedirectWithFlush_M of section 7.1
RedirectToEmpty_M          a restart request is accepted only in a whole-flush cycle or when
                           no request is owed
ReqInFtqOrder_M            a request that is neither a restart nor accepted in a whole-flush
                           cycle names an entry not older than the newest request owed
LiveWindow_M               the entries of the requests owed, of a new request, of the pointer
                           of a partial flush and of the faulting entry while the stream is
                           stopped lie within FtqDepth - 1 entries of the oldest of them
FenceWithFlush_M           ``fence_i_i`` comes only in a whole-flush cycle
=========================  ==================================================================

RedirectWithFlush_M is RedirectWithFlush_P of the FTQ (section 3.4, proved
unbounded). RedirectToEmpty_M follows from it and FetchRestartOnce_P
(section 3.2, bounded at 15 cycles), because the first request taken after
a whole flush is its restart request. ReqInFtqOrder_M is FetchInOrder_P and
FetchCarriedBefore_P (bounded at 12 cycles with the uop cache on), because
the FTQ hands fetch the next entry owed, or the entry before it for a
carried request. LiveWindow_M holds because all of these entries are
allocated at once: a request is owed only until its entry is delivered, the
FTQ sends a partial flush only when it drops an allocated entry, and a
faulting entry is not retired before the restart that the fault causes.
It is an FTQ rule that no proof covers. FenceWithFlush_M is the FTQ
assertion FenceWithFlush_A, checked in simulation. The properties are
listed in the following table.

=====================  ===============================================================
property               rule
=====================  ===============================================================
WindowInOrder_P        every window shown at ``fetch_resp_o`` is the oldest request
                       owed, with its FTQ entry, start parcel and redirect flag
WindowTracked_P        the window of the chosen request carries its window address
OwedInRange_P          the model never holds more than six requests
=====================  ===============================================================

Together they state that windows leave in request order, each accepted
request at most once, and none is skipped, across whole and partial
flushes, misses, refills, walks, kills and fault windows. That every
request owed is answered in the end is not part of them (section 9.3).

7.5 Order results
-----------------

The order run of ``make formal`` (``order_bmc``) checks steps 0 to 9 of the
three order properties with no failure, in 152 s in the run of section 2.
Run alone to a depth of 12, it checked steps 0 to 10 with no failure in
11 minutes and was stopped during step 11, so ``make formal`` keeps 10
cycles. That depth holds a fault window and a partial flush that keeps
some requests (the covers below). The cover task
(``order_cover``) reaches the chosen request's window (TrackedWindow_R), a
fault window leaving (FaultWindow_R) and a partial flush that keeps some
requests and drops others (PartialKeeps_R) at step 4, and a window leaving
with more than two requests owed (WindowBehindTwo_R) at step 5.
With one fault planted in each of two copies of the replay queue (a failed
request issued again one entry late, and a partial flush that keeps every
held request), the bounded run fails WindowInOrder_P at steps 6 and 7.

The unbounded run (``order_prove``, abc pdr) was tried twice and ended
undecided both times. With a model of eight requests and without
FenceWithFlush_M it was stopped after 900 s at frame 11 with no property
proved, and with the model of six requests and FenceWithFlush_M after
1,200 s at frame 9, also with none proved, both on a machine shared with
other jobs (a load average near 28 on eight cores). No invariant was
written that relates the model's requests to the replay queue's entries,
which differ for one cycle after a fault window completes in F2, so the
engine has to find that relation itself.

The first bounded runs failed three times, and each trace was analysed.
In the first, the model lost the chosen request's address when a whole
flush dropped it and a new request was chosen in the same cycle, a fault
of the model. In the next two, a partial flush named an entry more than
FtqDepth - 1 entries from a request owed, so the wrap-bit compare of the
replay queue and that of the model ordered it differently. The FTQ sends
no partial flush when an override drops nothing, so its pointer always
names an allocated entry, which LiveWindow_M states. FenceWithFlush_M was
added with the second unbounded attempt. Without it a fence.i could kill a
fault window in F3 any number of times, and the requests accepted meanwhile,
which the replay queue drops at once, would stay in the model until the
window shows again, so the model would need more than six places.

7.6 Restart latency on a miss
-----------------------------

The run ``icache.sby miss_bmc`` takes ``flu_icache`` whole, without cuts,
and follows the first request after reset, which is a restart, from the
cycle a in which it is taken until its window shows. The input rules are
given in the following table.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
MissFirstRestart_M         the first request taken after reset is a restart request taken in
                           a whole-flush cycle
MissNoEventAtRestart_M     no line invalidation, fence.i or sfence.vma in cycle a
MissQuiet_M                from cycle a + 1 until the window shows, no flush, fence.i,
                           sfence.vma or line invalidation
MissReady_M                until the window shows, ``fetch_resp_ready_i`` and
                           ``axi_ar_ready_i`` are high
MissNoRedirect_M           no redirect request until the window shows, because a redirect
                           comes with a whole flush or to an empty queue
MissNoPrefetch_M           no prefetch request
MissNoTranslation_M,       NoTranslation_M and NoWalk_M of section 7.1
MissNoWalk_M
MissBeatOpen_M,            BeatOpen_M and BeatLast_M of section 7.1
MissBeatLast_M
MissBeatOkay_M             every R beat has the response OKAY
=========================  ==================================================================

The properties are listed in the following table.

=====================  ===============================================================
property               rule
=====================  ===============================================================
MissArInBound_P        until the window shows, the AR of the restart's line has
                       transferred by cycle a + 3
MissWindowInBound_P    the window shows no later than 4 cycles after the second R beat
                       of that burst
=====================  ===============================================================

By the stage plan of the fetch chapter (section 2.1) a hit shows its window
in cycle a + 2, which section 7.7 checks. With these properties a miss shows
it no later than in cycle a + 7 + L, where L counts the cycles from the AR
transfer to the second R beat. The run of ``make formal`` checks steps 0 to
11 with no failure, in 165 s in the run of section 2. With a restart taken
in step 1 at the earliest and L at least 2, that depth checks the window
bound for L of 2 and 3. Run alone to a depth of 14, which checks L up to 5,
it found no failure in 364 s on the shared machine (104 s of processor
time). The cover task (``miss_cover``, not part of ``make formal``) reaches
a hit window at step 4 and the window of a miss at step 10, with the
restart taken in step 1, the AR in step 4 and the second beat in step 6, so
the bound is met with no cycle to spare. That run was stopped after both
covers were reached, while it wrote the second trace.

The first runs failed three times, and each trace was analysed. A first
split of the bound into 2 cycles to the AR and 5 after the beat failed,
because F2 finds the miss in cycle a + 1, the buffer is allocated in a + 2
and its AR register is valid in a + 3. Then an invalidation of another line
accepted in cycle a, and in the next run a fence.i and an sfence.vma in
cycle a, failed the restart's first read in F2 with no wait, so it was
issued again and its AR came in a + 5. MissNoEventAtRestart_M now excludes
these cases, which section 9.3 lists. The run does not cover a restart
that finds other miss buffers busy or waiting to send, prefetches, walks,
error responses or an AR channel that is not ready.

7.7 Restart latency on a hit
----------------------------

The run ``icache.sby hit_bmc`` takes ``flu_icache`` whole, without cuts,
and follows one restart that the proof picks through a free signal, among
free traffic before it: earlier requests, misses, prefetches, and R beats
of open bursts in any cycle. The restart is taken in cycle a and enters F1
in that cycle. The input rules are given in the following table.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
HitNoEventNear_M           no line invalidation, fence.i or sfence.vma in cycles a - 1 and a
HitQuiet_M                 in cycles a + 1 and a + 2, no flush, line invalidation, fence.i or
                           sfence.vma
HitNoRedirect_M            no other redirect request in cycles a + 1 and a + 2
HitNoTranslation_M,        as MissNoTranslation_M and MissNoWalk_M
HitNoWalk_M
HitBeatOpen_M,             as MissBeatOpen_M, MissBeatLast_M and MissBeatOkay_M
HitBeatLast_M,
HitBeatOkay_M
=========================  ==================================================================

The property is given in the following table.

=====================  ===============================================================
property               rule
=====================  ===============================================================
HitWindowInBound_P     a restart whose tags hit in F2 in cycle a + 1 shows its window
                       in cycle a + 2
=====================  ===============================================================

The run of ``make formal`` checks steps 0 to 13 with no failure, in 62 s on
the shared machine when run with the other four I-cache runs of ``make
formal``, two at a time. In a copy whose beat register writes its oldest
beat when a beat arrives with both entries full and RREADY high, the run
fails HitWindowInBound_P at step 11. The cover task (``hit_cover``, not part of ``make
formal``) reaches the window of a hit whose restart read met a beat that was
taken into the beat register at step 10 (HitUnderBeats_R), and one whose
restart read met a beat held on the R channel by ``axi_r_ready_o`` low at
step 12 (HitUnderStall_R). The property is not bound into the simulator runs, because its
input rules hold only around the followed restart.

A restart that hits can show its window late in three ways, which the
property covers: a fill write into the macro of its hit way in its F1
cycle makes F2 issue the read again (9 + 2 cycles at the ports), a victim
choice in the set of the window in F3 would send the window back to be
read again, and a victim choice in its F2 cycle could take the way that F2
hits. The beat register with ``axi_r_ready_o`` and the victim choice keep
all three from a restart (fetch chapter, sections 4 and 5). The R channel
of the proof offers a beat of an open burst in any cycle, and a beat that
is not taken need not be offered again, which covers every L2 that holds
it. The formal build, with two ways and two sets, meets these cases far
more often than the shipped one.

8 Decode and uop path
=====================

8.1 Decoder
-----------

The proof ``decoder.sby`` takes one ``flu_decoder`` with a free slot.
DecoderPlace_P states that every slot, compressed or not and with or
without a fetch fault or an illegal encoding, gives one unfused uop with
the slot's FTQ entry, parcel offset, length (``len32`` clear exactly for a
compressed slot) and entry end. It is proved unbounded. DecoderSingle_P states that
every uop has ``last`` = 1, ``crack_idx`` = 0 and ``crack_cnt`` = 1, and
DecoderClass_P that a ROM uop is a system uop with the ROM crack shape and
that a vector uop has another shape and a nonzero ``field_uops``, so that
the sequencer forms at least one uop for it. Both are proved unbounded
with DecoderPlace_P, in 10 s for the three. The proof does not
check the expansion of a compressed encoding against an independent
expander. The top-level tests check it against the instruction set
simulator's commit log.

8.2 Decode stage
----------------

The proof ``decode.sby`` takes ``flu_decode`` with its six decoders cut:
their outputs are free except for the decoder property above, taken as
DecoderPlace_M, so the redirect and control-flow reports of the decoders
are free too. The other inputs follow the rules of the following table.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
SlotsContiguous_M          ``slot_valid_i`` is contiguous from slot 0 (SlotsContiguous_P of
                           the aligner)
SlotsInFtqOrder_M          slot FTQ pointers do not go back within a group, nor below the
                           newest instruction still in the stage
SlotsLive_M                slot FTQ pointers and the pointer of a partial flush lie within
                           FtqDepth entries of the oldest instruction in the stage
=========================  ==================================================================

The proof numbers the instructions that the stage keeps (every valid slot
up to and including the first redirecting one, none while the stage drops
slots after a redirect) and counts the ones that leave to the sequencer. It
follows one kept instruction, chosen freely. DecodeInOrder_P states that
the instruction leaving at its number is that one, with its FTQ entry,
offset and length, DecodeNotSkipped_P that the count never passes it, and
DecodeLeavesInBound_P that it leaves within 2 cycles in which the sequencer
is ready. A partial flush drops an unknown number from the end, so the
numbers are taken up again once the stage is empty. A whole flush that
comes from a decode redirect drops only the slots that arrive with it, and
the stage keeps the older instructions it holds.

8.3 Fusion
----------

The proof ``fusion.sby`` takes ``flu_fusion`` with free inputs, a
contiguous group of unfused uops (FuseInContiguous_M, FuseInUnfused_M, the
decoder and decode stage properties). It walks the output group: output
slot k starts at the input slot after the ones that slots 0 to k - 1
covered, and a fused uop covers two. FuseInOrder_P states that each output
uop has the FTQ entry, offset and length of its first input, and a fused
uop the offset, length, entry end and FTQ entry of its second.
FuseNoneLost_P states that the output covers every valid input slot, and
FuseOutContiguous_P and FuseReadyPass_P that the output is contiguous and
that the group transfers whole. All four are proved unbounded. Fusion holds
no instruction, so this covers fused pairs with none lost or duplicated.

8.4 Results
-----------

DecoderPlace_P, DecoderSingle_P, DecoderClass_P and the four fusion
properties are proved unbounded, in a few seconds each. The decode run of ``make formal`` checks steps 0 to 7 of
the three decode properties with no failure, and the cover task reaches a
tracked instruction leaving at a number above 6 at step 4. The unbounded
run (abc pdr) was stopped undecided after 12 minutes at frame 11, and a
bounded run did not finish step 8 within 10 minutes with either engine, so
the decode stage is bounded at 8 cycles. Its first runs failed until the
input rules SlotsLive_M and SlotsInFtqOrder_M were added and the whole flush
of a decode redirect was modelled as one that keeps the stage.

8.5 Merge
---------

The proof ``merge.sby`` takes ``flu_uc_merge`` with free inputs. The merge
holds no uop, so its order properties are stated on one cycle. Its input
rules are interface rules that the neighbouring units guarantee, and they
are given in the following table.

=====================  ===================================================================
assumption             rule
=====================  ===================================================================
BeatInOrder_M          the slots of a uop-cache beat are contiguous from slot 0 and their
                       entry numbers name one of the beat's three entries and do not go
                       back, which is how the pack stage of the uop cache fills a beat
UcSourceMatchesMode_M  ``uc_source_i`` is high exactly when ``mode_i`` is not
                       ``PATH_LEGACY``. The path choice registers the source select
                       beside its mode from the same next mode (its assertion
                       UcSourceMatches_A), so the two never differ.
CarryInAtSwitch_M      ``carry_in_i`` is high only on the uop-cache path in the first
                       cycle after the legacy path, because the path choice raises it
                       one cycle after a switch in from the legacy path
=====================  ===================================================================

Without UcSourceMatchesMode_M the proof fails MergeBeatPass_P at step 2,
where the free source select picks the legacy group while ``mode_i`` names
the uop-cache path. That trace is outside the interface and shows no fault
of the merge. The properties are listed in the following table.

=====================  ===================================================================
property               rule
=====================  ===================================================================
MergeLegacyPass_P      on the legacy path outside a legacy-flush or hold cycle, the
                       sequencer group leaves whole and unchanged, and the sequencer is
                       ready exactly when the tracker is
MergeLegacyStopped_P   on the legacy path in a legacy-flush or hold cycle, no uop leaves
MergeLegacyWaits_P     on the legacy path in a hold cycle, the sequencer is not ready
MergeLegacyHeld_P      while both paths run, the sequencer is never ready, so legacy uops
                       are held
MergeBeatPass_P        on the other two paths the output is a prefix of the beat's slots,
                       each uop unchanged, marked as a uop-cache uop and named by
                       ``uc_base_i`` plus its entry number
FailOutsideFlush_P     no failure is reported in a cycle of ``flush_all_i``
=====================  ===================================================================

All four are proved unbounded, in 5 s in the last ``make formal-proofs``
run. On
the uop-cache path the merge drops
legacy uops on purpose, because the FTQ delivers those entries on that
path (section 3.2), and a beat is cut at the first entry whose check fails,
which the FTQ then hands to the legacy path.

8.6 Stack tracker
-----------------

The proof ``tracker.sby`` takes ``flu_sp_tracker`` with free inputs and the
delta sums (``flu_sp_tracker_sums``) cut to free values, so the properties
hold for every sync, overflow and second-adjustment decision. The input
rules are given in the following table.

=====================  ===================================================================
assumption             rule
=====================  ===================================================================
InContiguous_M         ``uq_valid_i`` is contiguous from slot 0
InNoSync_M             no uop taken is a sync uop (``CLS_ALU``, ``OP_SP_SYNC``), because
                       the sequencer never forms one and the uop cache is filled from the
                       sequencer
=====================  ===================================================================

The proof counts the uops taken and not yet left, leaving out sync uops,
and follows one uop taken, chosen freely, with the number of uops that must
leave ahead of it. A flush or a cut drops everything the tracker holds and
restarts the count. The tracked fields are the FTQ entry, offset, length,
class, crack index, last flag and the two source flags, which the tracker
never changes. The properties are listed in the following table.

=====================  ===================================================================
property               rule
=====================  ===================================================================
TrackInOrder_P         the uop that leaves at the tracked position is the tracked one
TrackNoneInvented_P    no more uops leave than were taken, sync uops not counted
TrackNotSkipped_P      the tracked uop stays owed until it leaves
SyncAhead_P            every sync uop is followed in its group by the uop it is for, with
                       the same FTQ entry, offset and source flag, so a sync uop is never
                       the last slot of a group and two never stand together
=====================  ===================================================================

Together they state that the tracker passes every uop once and in order,
with each sync uop counted apart and placed right ahead of its uop.

The run of ``make formal`` checks steps 0 to 5 with no failure, in 34 s
in the last ``make formal-proofs`` run. The cover
task reaches a sync uop at the output and the tracked uop leaving behind
more than two others, both at step 3. A bounded run did not finish step 7
within 8 minutes with abc bmc3 or step 6 within 5 minutes with smtbmc and
yices, and the unbounded run (abc pdr) was stopped undecided at frame 4
after 10 minutes, all on a machine shared with other jobs. The tracker is
therefore bounded at 6 cycles, which covers a group split across two
cycles by its sync uops behind an earlier group.

8.7 Loop-buffer lock
--------------------

The proof ``uq.sby`` takes ``flu_uop_queue_loop`` alone with free inputs.
Its detection front end (``flu_uop_queue_xfer``), its replay unit
(``flu_uop_queue_replay``) and its table of locked entries
(``flu_uop_queue_table``) are cut to free values, so the lock timing is
proved whatever they report. The uop queue connects its ``flush_all_i``,
``lb_lock_valid_o`` and ``lb_active_o`` straight to this unit. LockIdle_P
states that a lock comes with ``lb_active_o`` high, after a cycle in which
it was low, and never in a cycle of ``flush_all_i``. It is the FTQ
assumption LoopLockIdle_M and is proved unbounded, in 2 s in the last
``make formal-proofs`` run. With the table cut, the cover task
(``uq.sby cover``) reaches a lock (Lock_R) at step 5, so the proof is not
met by a unit that never locks. Before the table moved into a unit of its own, the
same proof with the detection and replay units kept also passed, but spent
most of its 27 minutes in reading the design on the shared machine, so the
run cuts them.

8.8 Trim stage order
--------------------

The proof ``trim.sby order`` takes ``flu_uc_trim`` with free inputs. The
stage holds no uop, so its order properties are stated on the transfer
cycle, with registers in ``flu_trim_order_props`` that follow one restart
target from the rise of ``active_i`` to its fall or a whole flush. They keep
whether a uop of the target has left or been dropped and the last parcel of
the newest one that left. The input rules are given in the following table.

======================  ==================================================================
assumption              rule
======================  ==================================================================
InContiguous_M          ``in_valid_i`` is contiguous from slot 0
TargetLast_M            outside a whole-flush cycle, while ``active_i`` is high, every
                        valid slot after a uop of the target is also a uop of the target
TargetInParcelOrder_M   outside a whole-flush cycle, the last parcels of the target's uops
                        do not go back, within a group and from one group taken to the
                        next
TargetInRecord_M        outside a whole-flush cycle, with a valid record that hit, no uop
                        of the target ends past the record's end parcel
ActiveEndsAfterDone_M   ``active_i`` is low in the cycle after ``done_o``, unless that
                        cycle is a whole-flush cycle
TargetInfoStable_M      once ``info_i.final_end`` is set, the entry's fields stay until
                        ``active_i`` falls or a whole-flush cycle, in which they may
                        change
TargetRecordStable_M    once ``record_valid_i`` is set, it and ``record_i`` stay until
                        ``active_i`` falls or a whole-flush cycle
DropOffTarget_M         ``drop_i`` and ``drop_all_i`` are low while ``active_i`` is high
DropLast_M              outside a whole-flush cycle, every valid slot after a uop that a
                        drop names is also named
PairTakenStable_M       once a uop of the target has been taken, ``pair_taken_i`` stays
                        until ``active_i`` falls or a whole-flush cycle
======================  ==================================================================

DropOffTarget_M rests on DropOffBoth_A of the path choice, which the
simulation checks, and DropLast_M on the one source of a group and the
entry order of a beat. No proof covers either. PairTakenStable_M rests on
the path choice setting the flag at the target's allocation, before the uop
cache takes any request of the target (UcHeadAllocated_P, section 3.2), and
is checked in the simulator runs of section 10.

TargetLast_M rests on UcHeadIsRestart_P of the FTQ (section 3.2, bounded
at 12 cycles), by which the uop cache serves only the target and the entry
before it while both paths run, on MergeLegacyHeld_P (section 8.5,
unbounded), by which the merge holds legacy uops then, and on the pack
stage, which packs entries in order. TargetInParcelOrder_M rests on the
same pack order, on MergeBeatPass_P and on TrackInOrder_P and SyncAhead_P
of the stack tracker (section 8.6, bounded at 6 cycles), because a sync
uop carries the offset of the uop it precedes. The pack order itself,
TargetInRecord_M, InContiguous_M, the two stability rules and
ActiveEndsAfterDone_M are rules of the uop cache, the merge, the tracker,
the FTQ entries and the path choice (doc/uop_cache.rst section 9.2,
doc/ftq.rst section 10.3), which no proof covers. The path choice leaves
the mode of both paths in the cycle after every report. A back-end restart
in the cycle of a report or while both paths run starts both paths on a new
target, so ``active_i`` stays high and the restart's whole flush follows in
the next cycle. A new target therefore begins in that flush cycle. Without
the rule a target that failed on a missing record could pass a later group, which
TrimKeptBeforeDrop_P reports. TargetInfoStable_M matches
PartialFlushKeepsFinal_P (section 3.2, bounded at 18 cycles), because a
final entry is not dropped by a partial flush. The properties are listed in
the following table.

======================  ==================================================================
property                rule
======================  ==================================================================
TrimOutSame_P           every output slot is the input slot of the same number, unchanged
TrimOutPrefix_P         outside a whole-flush cycle, ``out_valid_o`` is a contiguous subset
                        of ``in_valid_i``
TrimTransfer_P          outside a whole flush, a group leaves exactly when it is taken and
                        keeps a uop
TrimDropTarget_P        a uop dropped in a transfer is a uop-cache uop of the target, with
                        ``cut_o`` and ``done_o`` high in that cycle, or a uop-cache uop
                        that ``drop_i`` or ``drop_all_i`` names, with ``cut_o`` high
TrimDropNamed_P         every uop that ``drop_i`` or ``drop_all_i`` names in a transfer is
                        dropped
TrimFailWhole_P         a failed target (``done_o`` without ``pass_o``) has had no uop
                        leave, so the legacy path delivers it once
TrimKeptBeforeDrop_P    no uop of the target leaves after one of its uops was dropped
TrimSplitOrder_P        at a split, every uop of the target that left ends before
                        ``split_parcel_o`` and every uop dropped ends at or after it
TrimShortenOrder_P      at a pass that is not a split, every uop of the target that left
                        ends at or before the final end and every uop dropped ends after it
======================  ==================================================================

Together they state that the stage passes the uops it takes once, in order
and unchanged, drops only the target's uops past its cut, and keeps the
part of a split target that lies before the parcel from which the legacy
path delivers the rest. The queue takes nothing in a whole-flush cycle, so
TrimOutPrefix_P leaves that cycle out. All eight are proved unbounded, in
5 s alone. The
cover task (``trim.sby order_cover``) reaches a split and a shortened pass
after a group of the target has left, both at step 3, and a failed target
dropped whole at step 2. With one fault planted in each of three copies of
the stage (a cut one parcel early, an invalidation that fails a started
target, and a split parcel one too low), the run fails TrimShortenOrder_P,
TrimFailWhole_P and TrimSplitOrder_P at step 2 or 3. Each of the seven
assumptions is needed, because with any one of them removed a property
fails.

In the first simulator runs TargetLast_M failed in the top-level test
uc_flip_target, in the cycle of a restart's whole flush, where the tracker
still showed a group of two entries from the uop-cache path before it. The
flush drops that group, so the three rules on the target's uops now leave
that cycle out.

The stage decides only while ``active_i`` is high. A uop of the target
that reaches it after the report passes as an ordinary uop. That none
does rests on the tracker, which drops the group it takes and its skid in
the cycle of a cut, on the merge, which drops uop-cache beats on the legacy
path, and on the uop cache sending nothing of the target after its last
beat. No proof covers that hand-over.

8.9 Sequencer
-------------

The proof ``seq.sby`` takes ``flu_sequencer`` as the top level connects it,
with ``OutputStage`` = 0, so ``uq_o`` comes from the first register stage.
The ROM, the sequence engine and the six descriptor units are kept. The
vtype tracker (``flu_seq_vtype``) is cut to free values, so the properties
hold for every vtype, tag decision and return, and the other inputs are
free. The input rules are given in the following table.

=====================  ===================================================================
assumption             rule
=====================  ===================================================================
SeqInContiguous_M      ``dec_valid_i`` is contiguous from slot 0 (FuseOutContiguous_P)
SeqInHeld_M            a group that is offered and not taken is offered again unchanged
                       in the next cycle unless ``flush_all_i`` is high, compared on the
                       valid bits and on each slot's FTQ entry, entry end, ROM and vector
                       kind, ROM length, vsetvl and vtype-setting flags and the place
                       fields (offset, length, fuse kind, second offset and length)
SeqInSingle_M          every valid slot is one uop with ``last`` = 1, ``crack_idx`` = 0
                       and ``crack_cnt`` = 1
SeqInClass_M           a ROM slot has class ``CLS_SYSTEM`` and the ROM crack shape, and a
                       vector slot has another shape and a nonzero ``field_uops``
=====================  ===================================================================

SeqInHeld_M is the rule of the sequencer chapter (section 2.1) that a group
stays unchanged until it is taken. Decode holds its output register until
the sequencer is ready, and fusion samples its configuration only at an
entry start with no group held. No proof checks that rule. SeqInSingle_M
and SeqInClass_M are the decoder properties DecoderSingle_P and
DecoderClass_P (section 8.1), carried by the decode stage register and by
fusion, which gives a fused uop the same single-uop fields. That the decode
stage and fusion carry them is not proved. All three rules are checked as
assertions against the real decode stage and fusion in every top-level
test.

The proof counts the instructions of the groups taken and the
instructions that end at the output, each at a uop with ``last`` set that
leaves with ``uq_ready_i`` high outside a flush. It follows one instruction
of a group, chosen freely in the first cycle that the group is offered,
with the number of instructions that must end ahead of it. Its length is
2 for the ROM ops of the table in section 4 of the sequencer chapter and 1
for every other ROM op and every scalar uop or fused pair. A vector
instruction takes the length of the descriptor that the engine loads for
it: 1 for a fault, else the descriptor's ``total``. A flush drops
everything and restarts the counts. The properties are listed in the
following table.

=====================  ===================================================================
property               rule
=====================  ===================================================================
SeqInOrder_P           every uop of the tracked instruction in the output stage carries
                       its FTQ entry, offset, length and fuse kind, and for a fused pair
                       the second offset and length
SeqCount_P             the k-th of those uops has ``crack_idx`` = k modulo 32,
                       ``crack_cnt`` = the length (0 from 32 on) and ``last`` exactly
                       when k is the length minus 1
SeqNotSkipped_P        the tracked instruction never falls behind the instructions ended
SeqNoneInvented_P      no more instructions end than were taken or are on offer
SeqLoadOnce_P          the engine loads the tracked instruction at most once, and never a
                       scalar one
=====================  ===================================================================

Together they state that every instruction of a taken group leaves once and
in order with the number of uops that its ROM or crack rule gives and one
``last``, across back-pressure and flushes. Fifteen further properties
relate the counts to the decode position, the engine's position and length
and the output stage (SeqOwedStage_P, SeqAheadOwed_P, SeqEnginePos_P and
others in ``flu_seq_props.sv``). They are invariants written for the
unbounded engines and are checked with the others. A one-uop instruction
whose uop left from the head step keeps the engine busy for one cycle with
its position equal to its length, and SeqEngineInRange_P, SeqStageOpen_P
and SeqOwedStage_P allow that cycle. The proof does not check
the descriptor's ``total`` against the crack tables of the sequencer
chapter (section 5), nor the uop fields other than those above.

The run of ``make formal`` (``seq bmc``) checks steps 0 to 11 with no
failure, in 77 s of ``make formal-proofs`` run with it, the decoder and the
fusion runs on a machine shared with other jobs, and in 43 s and 66 s in two
runs alone on the sequencer with the head step. Run alone to a depth of 14
it checked steps 0 to 13 with no failure in 216 s. The cover
task reaches an instruction that ends behind three others in one cycle
(EndsBehind_R) at step 4, a two-uop ROM sequence that ends (RomEnds_R) at
step 5 and a vector crack of more than four uops that ends (LongCrack_R)
at step 5, so each is followed by at least six checked steps.

The unbounded run (``seq.sby prove``, abc pdr) did not finish in two
attempts. The first, with the five properties of the table alone, was
stopped undecided after about 10 minutes. The second added fourteen of the
invariants and was stopped at its limit of 25 minutes, at frame 53 of abc
pdr, with nine of its nineteen properties proved and the five of the table
open. With the fifteen invariants of the present file it was stopped at
the same limit with twelve of twenty proved, and with the counts narrowed
to five bits it was stopped after 18 minutes at frame 30, again with
twelve proved, SeqLoadOnce_P among them. SeqInOrder_P, SeqCount_P,
SeqNotSkipped_P, SeqNoneInvented_P and the invariants SeqOwedStage_P,
SeqAheadOwed_P, SeqEnginePos_P and SeqEngineLength_P stayed open in every
run. A run with
all properties joined into one output (ABC's ``orpos`` ahead of pdr) reached
frame 5 in 6 minutes. k-induction (smtbmc, yices) failed its induction step
at depths 2, 4 and 8 on states that the invariants do not exclude, and
those traces were not analysed to the end. The invariants that stay open
relate the 8-bit engine position, the loaded length and the signed counts
by arithmetic, which the bit-level engine learns slowly. The sequencer is
therefore bounded at 12 cycles.

With ``OutputStage`` = 1, as the sequencer's own default, the run was not
made.

9 The three properties
======================

9.1 Instruction order
---------------------

Property 1 is covered as a chain of unit proofs. The links are listed in
the following table, in the order of the legacy path, with the assumptions
of each proof and what discharges them (P: proved by another link, I: an
interface rule checked in simulation only).

=================  =========================  ===================================  ============
link               proof                      assumptions                          status
=================  =========================  ===================================  ============
predictor groups   Bp1OwnGroup_P,             none, tables cut                     proved
                   Bp2OwnGroup_P                                                   unbounded
FTQ to fetch, uop  order set of section 3.2   Bp1OwnGroup_M, Bp2OwnGroup_M,        bounded,
cache and loop     with the uop cache on      ReadyAfterFlush_M,                   12 cycles
buffer             (``ftq_uc order_bmc``)     TrimOutsideFlush_M,
                                              UcFailOutsideFlush_M,
                                              LoopLockIdle_M (P). The other
                                              rules of sections 3.1 and 3.4 (I).
FTQ restart        RestartOffUcPath_P,        same                                 proved
handover           RedirectWithFlush_P                                             unbounded
FTQ, fetch off     FetchOffUcPath_P           same                                 bounded,
the uop-cache                                                                      14 cycles
path
I-cache            WindowInOrder_P,           RedirectWithFlush_M (P),             bounded,
                   WindowTracked_P,           RedirectToEmpty_M (P, bounded 15),   10 cycles
                   OwedInRange_P              ReqInFtqOrder_M (P, bounded 12),
                   (section 7.4)              LiveWindow_M, FenceWithFlush_M (I)
aligner            SlotInOrder_P              FinalKept_M (P, bounded 18),         bounded,
                                              RespAllocated_M and the other        9 cycles
                                              rules of section 5.1 (I)
decoder            DecoderPlace_P,            none                                 proved
                   DecoderSingle_P,                                                unbounded
                   DecoderClass_P
decode stage       DecodeInOrder_P,           DecoderPlace_M,                      bounded,
                   DecodeNotSkipped_P         SlotsContiguous_M (P),               8 cycles
                                              SlotsInFtqOrder_M, SlotsLive_M (I)
fusion             FuseInOrder_P,             the decoder and decode-stage         proved
                   FuseNoneLost_P             rules (P)                            unbounded
sequencer          SeqInOrder_P, SeqCount_P,  SeqInContiguous_M (P),               bounded,
                   SeqNotSkipped_P,           SeqInSingle_M, SeqInClass_M (P at    12 cycles
                   SeqNoneInvented_P,         the decoder, I through the decode
                   SeqLoadOnce_P              stage and fusion), SeqInHeld_M (I)
merge              MergeLegacyPass_P,         BeatInOrder_M,                       proved
                   MergeBeatPass_P,           UcSourceMatchesMode_M,               unbounded
                   MergeLegacyHeld_P,         CarryInAtSwitch_M (I)
                   MergeLegacyStopped_P,
                   MergeLegacyWaits_P
stack tracker      TrackInOrder_P,            InContiguous_M, InNoSync_M (I)       bounded,
                   TrackNoneInvented_P,                                            6 cycles
                   TrackNotSkipped_P,
                   SyncAhead_P
trim stage         TrimOutSame_P,             TargetLast_M (P, bounded 12),        proved
                   TrimOutPrefix_P,           TargetInParcelOrder_M (P, bounded    unbounded
                   TrimTransfer_P,            6, and the pack order, I),
                   TrimDropTarget_P,          InContiguous_M, TargetInRecord_M,
                   TrimDropNamed_P,           ActiveEndsAfterDone_M,
                   TrimFailWhole_P,           TargetInfoStable_M,
                   TrimKeptBeforeDrop_P,      TargetRecordStable_M,
                   TrimSplitOrder_P,          DropOffTarget_M,
                   TrimShortenOrder_P         DropLast_M (I),
                                              PairTakenStable_M
                   (section 8.8)
uop queue          LockIdle_P (lock timing    none                                 proved
                   only)                                                           unbounded
=================  =========================  ===================================  ============

The chain is not closed. The I-cache returns windows in request order,
each once and none skipped, across flushes, misses, refills and fault
windows, to the bound of the table with its ITLB, miss buffers, arrays and
invalidation unit cut, but the aligner's cut still takes the responses as
an assumption (RespAllocated_M), which also asks that they name allocated
entries. The sequencer emits every instruction of a taken group once and
in order, with the number of ROM or crack uops that its rule gives and one
``last``, to the depth of the table. Its length of a vector crack is the
descriptor's, which no proof checks against the crack tables, and its
input rules on the held group and the decoded fields are checked in
simulation only. The trim stage passes the uops it takes once, in order
and unchanged, and drops only the target's uops past its cut, with the
kept part of a split ahead of the legacy rest, unbounded. Its hand-over
after the report (section 8.8) is in no proof, nor are the uop queue's
order, count and loop-buffer replay. The merge passes legacy groups whole
and a prefix of each uop-cache beat, and the stack tracker passes every uop
once and in order with its sync uops counted apart, each to the depth of
the table. In simulation the FTQ order properties follow every path in
every top-level test, and the I-cache order, sequencer, trim order, merge,
tracker and lock properties are bound there too.

9.2 No stale hit
----------------

Property 2 is proved for the I-cache as section 7 gives, to a bound. The
uop cache is in no proof.

9.3 Redirect to a uop or a fault
--------------------------------

The bound of property 3 holds with ``rename_ready_i`` high, no further
redirect, no invalidation or fence.i of the target line and no vtype return
awaited by the first instruction. It is counted from cycle 0, the cycle in
which the redirect transfers. Its parts are given in the following table. A proved part holds
for every input that meets the assumptions of its proof. A budget part is
the design's stage plan (architecture chapter, section 4.1) and is
measured, not proved.

===========================================  ======================  ==============================
part                                         cycles                  basis
===========================================  ======================  ==============================
restart request at fetch                     1                       RestartNextCycle_P, bounded
request taken by the I-cache                 at most 1 more          ReadyAfterFlush_P, unbounded
ITLB and I-cache hit to window               2                       HitWindowInBound_P, bounded,
                                                                     translation off
ITLB miss                                    W + 4                   read from the RTL
I-cache miss                                 L + 5                   MissArInBound_P,
                                                                     MissWindowInBound_P, bounded,
                                                                     from an idle I-cache
window to slot                               3                       SlotWithinBound_P, bounded
slot to sequencer                            2                       DecodeLeavesInBound_P
sequencer to rename                          3                       budget, architecture 4.1
===========================================  ======================  ==============================

W is the number of cycles from the walk request transfer to the walk
response, and L the number of cycles from the AR transfer to the second R
beat, which is the L of the interface chapter (section 7) while the AR
channel is ready. With these, a redirect yields a uop or a fault uop at rename no later
than cycle 12 on an ITLB and I-cache hit, and no later than cycle 21 + W +
L when it misses in both. The interface target of 9 cycles for a hit is
tighter, because the per-link bounds are worst cases of each link alone.
The row for an ITLB miss is read from the RTL (the wait and wake timing of
the replay queue) and is neither proved nor measured. The row for an
I-cache miss is checked to a bound for a restart taken by an idle I-cache
with the AR channel ready (section 7.6). The AR of the line transfers no
later than 3 cycles after the request is taken and the window shows no
later than 4 cycles after the second R beat, so a miss adds L + 5 cycles to
the hit's 2. An invalidation of any line, a fence.i or an sfence.vma in the
cycle in which the restart is taken added 2 more cycles in the traces of
section 7.6, because the first read of the restart then fails in F2 and is
issued again. The conditions above exclude a fence.i and an invalidation of
the target line, but not an invalidation of another line or an sfence.vma.
The bound for a target held in the uop cache is the interface target of 5
cycles and is not proved.

10 Simulation
=============

``make formal-sim`` runs the concurrent forms of the properties in the
simulator, four simulations at a time (``FORMAL_SIM_JOBS``). The predictor
properties are bound into the predictor unit test on its eight seeds, and
the uop-cache unit testbench runs at the reduced sizes of the proofs
(doc/uop_cache.rst, section 10), as do the directed restart cases of the
FTQ unit testbench (doc/ftq.rst, section 9). The
FTQ, predictor, I-cache, I-cache order, trim-stage, trim-stage order,
merge, decoder, decode-stage, fusion, sequencer, stack-tracker and
loop-lock properties are bound into every top-level test
(``dv/formal/top_sim.f``), with the uop cache and the loop buffer as each
test configures them. There every assumption is checked as an assertion
against the real neighbouring units and the back-end, walker and L2 models.
The simulator follows the line of the latest accepted invalidation for
NoStaleHit_P, a randomly chosen instruction for the decode properties,
a random slot of each group offered while none is followed for the
sequencer and a randomly chosen uop for the stack tracker.
The stale-line properties that compare bytes need the proof's L2 model and
run in the proof only. A run fails on any property or assumption report. A
top-level test of the known failures may fail its own measurement, but not
a property.

In the ``make formal`` run of this release (``.ci/run``), all 240 runs of
``make formal-sim`` passed with no property or assumption report: the eight
predictor seeds, the 228 top-level tests, the three uop-cache seeds at the
reduced sizes and the FTQ restart cases at the reduced sizes. The two
top-level tests of the known failures failed only their own measurements.
The run took 513 s of wall time on a machine shared with other jobs.

In a copy of the sequencer properties in which a property fails whenever
the followed instruction ends, vector_crack reported the end of a followed
vector crack of more than one uop once and system_rom the end of a
followed ROM sequence 11 times, so the order and count checks are reached
in those tests. That check was made on an earlier RTL.

In a run before the last change to LegacyLastFetched_M, that assumption
failed in lb_exit. Its model then dropped on a partial flush the fetch mark
of an entry that had retired, while the merge still held the last legacy
uop of that entry, which it keeps until a flush that clears the legacy
path. The model now keeps the marks of entries older than the flush
pointer, and lb_exit passed.

In an earlier run an assumption that the merge never reports the last
legacy uop of the entry whose request fetch holds failed in 11 top-level
tests. Its cause was not analysed, and LegacyLastFetched_M replaced it. Before that,
FetchWithinBound_P failed in uc_vtype_exit, where a switch to the uop cache
held legacy fetch at an entry whose hit mark a later lookup had cleared.
The property now leaves out every entry that had a hit mark since its
allocation.

Earlier forms of the FTQ properties described the legacy path only, and
with the uop cache and the loop buffer connected they failed in 69 of the
76 tests. The delivery pointer of section 3.2 follows all three paths.
With LoopInOrder_P and UcInOrder_P inverted in a copy of the properties,
hot_loop_lb and hot_loop report failures, so both properties are exercised
by the tests that use the loop buffer and the uop cache.

After the I-cache order and trim-stage order properties were bound in,
the 116 top-level tests were run one at a time through the targets of
``make formal-sim`` (``formal-sim-top-<test>.<program>``), which took
1,814 s in all, and no property or assumption failed. 114 passed their own
checks, and lb_exit and uc_carried_patch failed them as known failures of
the top-level tests. The predictor runs were not repeated. In an earlier
run of eight of these tests, before the rule was corrected, TargetLast_M
failed in uc_flip_target (section 8.8).

The FTQ unit test with the properties bound (``dv/formal/ftq_sim.f``) is
not part of the target. Its models drive inputs outside the assumptions on
purpose (resolutions and decode redirects for entries that are not live,
BP1 updates without an override), so assumption checks fail there and the
reference pointers lose track.

11 Properties not yet proved
============================

The three properties of the specification are covered as follows.

* Order of instruction PCs is proved as a chain of links (section 9.1),
  unbounded for the predictor groups, the restart handover with the uop
  cache on, the decoder, fusion, the merge, the trim stage and the
  loop-buffer lock timing, and to a bound for the FTQ with the uop cache
  on, the I-cache (with its ITLB, miss buffers, arrays and invalidation
  unit cut), the aligner, the decode stage, the sequencer (which counts ROM
  and crack uops) and the stack tracker. The trim stage's hand-over after
  its report and the uop queue's order, count and replay are in no proof.
  In simulation the FTQ properties follow every delivery path.
* No stale hit is proved for the I-cache to 12 cycles, with translation
  off, and not for the uop cache.
* The bound of a redirect to a uop or a fault is stated in section 9.3. Its
  I-cache hit and miss latencies and the stages from the sequencer to
  rename are not proved.

The FTQ's unbounded runs remain undecided (section 3.3), and so do the
unbounded runs of the stack tracker (section 8.6), the I-cache order
(section 7.5) and the sequencer (section 8.9).
