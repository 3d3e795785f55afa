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

2 Runs
======

``make formal`` runs the proofs in the following table. Each run has a
time-out of 30 minutes, and a run that times out or ends undecided fails.

============  =====================  =============================  ==========================
run           cut                    engine                         mode
============  =====================  =============================  ==========================
ftq prove     ``flu_ftq``            abc pdr                        unbounded
align bmc     ``flu_predecode`` and  smtbmc, bitwuzla               bounded, 10 cycles
              ``flu_aligner``
align         the same, with the     smtbmc, bitwuzla               bounded, 9 cycles
timed_bmc     override timing
              assumption
============  =====================  =============================  ==========================

The FTQ file also holds a bounded task (``ftq.sby bmc``, depth 24), and the
aligner file unbounded tasks (``prove``, ``timed_prove``). They are not part
of ``make formal``.

3 FTQ
=====

3.1 Cut and assumptions
-----------------------

The proof takes ``flu_ftq`` whole. The properties are bound into the queue
and read ``head_q``, ``retire_q`` and ``tail_q``. The inputs follow the
assumptions in the following table. All other inputs are free, including the
non-overriding predictor updates, decode transfer reports, sequencer
checkpoints, read pointers and every ready.

=========================  ==================================================================
assumption                 rule
=========================  ==================================================================
StartFirst_M               no retire or resolution before the first trap-and-redirect
RetireSent_M               a retire names an entry that is allocated, sent to fetch and not
                           retired
ResolveSent_M              a mispredict resolution names an entry that is allocated, sent to
                           fetch and not retired, counting a retire in its cycle
DecodeRedirectSent_M       the same for a decode redirect, except in the cycle of a whole
                           flush, where it is free
OverrideOwnEntry_M         a BP1 or BP2 override names an entry allocated since the last whole
                           flush, not retired, counting a retire in its cycle
AllocContiguous_M          allocation valid bits are contiguous from bit 0
=========================  ==================================================================

3.2 Properties
--------------

The reference model counts the allocation pointer, the fetch pointer and the
retire pointer from the transfers at the ports. A whole flush restarts it at
``bp_restart_o.next_ftq`` and a partial flush cuts it at
``fetch_flush_o.from``, both applied before the transfers of the cycle in
which the flush output shows. The properties are listed in the following
table.

=======================  =====================================================================
property                 rule
=======================  =====================================================================
FetchInOrder_P           every fetch request taken names the model's next entry
FetchRestartOnce_P       a request taken is a restart request exactly when a whole flush has
                         asked for one that has not yet been taken
FetchRestartPc_P         the restart request carries the restart PC
FetchAllocated_P         an ordinary request names an allocated entry
FetchPc_P                an ordinary request carries the PC that allocation gave its entry
AllocAtTail_P            ``bp_alloc_ftq_o`` is the model's tail while allocation is ready
RetireBehindTail_P       head <= retire <= tail and tail - head <= depth
TailMatchesModel_P       the queue tail equals the model's
RetireMatchesModel_P     the retire pointer equals the model's
RestartNextCycle_P       a trap-and-redirect, a mispredict resolution or a decode redirect
                         outside a whole-flush cycle shows the restart request and
                         ``bp_restart_valid_o`` in the next cycle
FetchWithinBound_P       with an allocated entry or a restart waiting and fetch ready, a
                         request is taken within 2 cycles
=======================  =====================================================================

FetchInOrder_P, FetchAllocated_P and AllocAtTail_P together state that
entries leave to fetch in allocation order with none lost or duplicated
between flushes.

3.3 Results
-----------

The results of the last run are given in the following table.

=======================  ===============================================
property                 result
=======================  ===============================================
AllocAtTail_P            proved unbounded
FetchAllocated_P         proved unbounded
FetchInOrder_P           proved unbounded
FetchPc_P                proved unbounded
FetchRestartOnce_P       proved unbounded
FetchRestartPc_P         proved unbounded
FetchWithinBound_P       proved unbounded
RestartNextCycle_P       proved unbounded
RetireBehindTail_P       proved unbounded
RetireMatchesModel_P     proved unbounded
TailMatchesModel_P       proved unbounded
=======================  ===============================================

The proof of the queue as shipped took 1,720 s of wall time on one core of a
shared machine (``make formal FORMAL_RUNS=ftq:prove``). With the path
choice (``flu_ftq_path``) in the queue, the proof reads it and assumes the
uop cache disabled (``flu_formal_uc_off.sv``), so every entry takes the
legacy path that the properties describe. That run passed in 973 s. The
path choice itself is checked by its unit test, not by a proof. A bounded run of all eleven properties found no failure in
the first 15 cycles before it was stopped.

4 Predecode and aligner
=======================

4.1 Cut and assumptions
-----------------------

The wrapper ``flu_align_formal`` holds ``flu_predecode`` and ``flu_aligner``,
a model of the FTQ entries and a model of the I-cache responses. Entries are
allocated on the predicted path: each starts at the next PC of the entry
before it (its target when taken, else the parcel after its end), and only
the first entry after a whole flush starts at a free PC. Every live entry is
final, and its read port returns the fields it was allocated with. A free
entry reads ``final_end`` = 0. Window contents and faults are free. The
assumptions are listed in the following table.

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
OverrideBeforeResponse_M   (timed runs only) a partial flush drops no entry whose window has
                           been answered, as the predictor's override latency ensures
=========================  ==================================================================

``next_valid`` is always 0 in responses, so the parcel of the next window is
never supplied with a response.

4.2 Properties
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
                    within 3 cycles while decode is ready and nothing is flushed
==================  ========================================================================

4.3 Results
-----------

The results of the last runs are given in the following table.

==================  ===============================  ===============================
property            align bmc                        align timed_bmc
==================  ===============================  ===============================
SlotInOrder_P       fails at cycle 8                 no failure in cycles 0 to 8
SlotPcAtOffset_P    no failure before cycle 8        no failure in cycles 0 to 8
SlotsContiguous_P   no failure before cycle 8        no failure in cycles 0 to 8
SlotWithinBound_P   no failure before cycle 8        no failure in cycles 0 to 8
==================  ===============================  ===============================

The free run took 149 s to find its failure. The timed run checked
cycles 0 to 8 in 48 s and had not finished cycle 9 after 9 minutes, so
``make formal`` runs it to a depth of 9 cycles.

The failure of SlotInOrder_P in the free run is the following case. Entry 0
starts at parcel 3 and falls through, and parcel 3 opens a 32-bit
instruction, so the instruction is carried into entry 1. The windows of
entries 0 and 1 are both in the fetch buffer when a partial flush with
``from`` = 1 arrives. The carried instruction leaves with the second half
from the dropped window, and the refetched window of entry 1 is then entered
at its start parcel instead of after the carried half. The parcel at the
start of entry 1 therefore leaves twice, once as the upper half of the
carried instruction and once as an instruction of its own. The order
expected after the carried instruction at PC p (4 bytes) is p + 4, and p + 2
was seen. Section 4.5 of the decode path chapter keeps a carry only for an
entry older than ``from``, so the carry should have been dropped and formed
again from the kept window. With the override latency of the predictor the
case needs a BP1 or BP2 override that arrives after the next entry's window,
which the timed runs exclude.

5 Properties not yet proved
===========================

The three properties of the specification are covered as follows.

* Order of instruction PCs is proved for the FTQ to fetch and checked to a
  bound at the aligner output. The decode stage and fusion are not in a cut
  yet, so fused pairs are not counted.
* No hit returning an entry filled before an accepted invalidation is not
  proved. The uop cache is not in the RTL, and the I-cache at the formal
  size truncates each 256-bit AXI beat to the 64-bit window in
  ``flu_icache_miss``, so a line fill does not hold the data it reads.
* A redirect yields a restart fetch request in the next cycle (proved), and
  a window that ends its entry yields a slot within 3 cycles (bounded). The
  I-cache, and so the whole path from redirect to a uop or a fault, is not
  in a cut.

The predictor does not build at the formal size. ``flu_bpu_pkg`` selects
parcel bits [1:2] in ``tage_slot_tag``, which the proof reader refuses.
