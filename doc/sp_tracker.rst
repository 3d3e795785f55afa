.. ============================================================================
.. sp_tracker.rst
.. Stack-pointer tracker datasheet
.. ============================================================================

======================
Stack-pointer tracker
======================

1 Design
========

``flu_sp_tracker`` keeps a speculative stack delta, a signed 12-bit value
that must be added to the renamed sp (x2) to give the architectural sp. It
absorbs ``addi sp, sp, imm`` into the delta, rebases sp-based accesses and
address computations by adding the delta to their immediate, and inserts a
sync uop that writes the delta into sp before any other use of sp. The
unit sits between ``flu_sequencer`` and ``flu_uop_queue`` and is the
register stage of cycle 7 on the legacy path. A uop taken in cycle 7 is
valid at the queue in cycle 8.

Each cycle the unit takes a group of up to eight uops (``DeliverWidth``),
classifies every slot, forms the delta before and after every slot, places
each uop and its sync uop in the output register and keeps the delta after
the last uop it placed. A legacy group places at most one adjustment a
cycle, so every delta of a placed slot is the current delta plus at most
one immediate. A uop-cache beat brings with each uop its delta relative to
the start of its entry, stored by the fill former (section 6.1), so each slot
adds the base of its own entry and no sum runs over the beat.

2 Rules
=======

The uops are classified as in the following table, in this order. A
single uop is one with ``crack_idx`` = 0 and ``last`` = 1, which includes
every fused uop. sp is ``RC_INT`` register 2.

=========  ====================================================  ======================================
kind       condition                                             action
=========  ====================================================  ======================================
adjust     single ``CLS_ALU`` ``OP_ADD`` with dst sp, src[0]     delta += imm. The uop becomes
           sp and src[1] ``RC_NONE``                             ``OP_SP_ADJUST`` with dst and src[0]
                                                                 ``RC_NONE`` and keeps imm.
rebase     single ``CLS_LOAD`` or ``CLS_STORE`` (integer or      imm += delta, delta unchanged
           floating point), or ``CLS_ALU`` ``OP_ADD`` with
           src[1] ``RC_NONE``, with src[0] sp and no other
           operand sp
other      any other uop that names sp in dst or src[0..2]       sync uop first when the delta is not
                                                                 zero, then delta = 0, uop unchanged
none       any other uop                                         unchanged
=========  ====================================================  ======================================

An adjustment whose sum does not fit in 12 signed bits is overflow. A sync
uop carrying the delta before it goes first, the delta restarts from zero,
and the adjustment is absorbed, so the delta after it is its own
immediate. A sync uop is never emitted for a delta of zero.

Every output uop carries in ``sp_delta`` the delta in force after it. A
sync uop carries 0. The incoming ``sp_delta`` field is replaced.

The first uop of a multi-uop instruction (a ROM sequence or a vector crack)
is treated as "other" when any uop of that instruction names sp, in
whichever input groups its uops arrive. Its sync uop then precedes the
whole instruction. For example, ``csrrw x0, mscratch, sp`` is ``OP_DRAIN``
followed by ``OP_CSRRW``, and the sync goes ahead of ``OP_DRAIN``, also
when ``OP_DRAIN`` arrives alone at the head of a group. The sequencer marks
such a first uop on ``seq_sp_i``, and the unit reads the mark on a legacy
uop without ``last``, so a crack that became one fault uop gets no sync.
The later uops of a marked instruction find a delta of zero, so the unit
classifies each slot from its own uop and mark and never looks ahead in the
group. A uop-cache beat brings the first uop as a stored reset point
(section 6.1).

3 Sync uop
==========

A sync uop is a separate uop that retires on its own, before the
instruction that it precedes. A fault on that instruction leaves the sync
uop retired, and the delta echoed at the redirect is the one after the
sync, which is zero. The back end tells a sync uop from the instruction by
its ``op``. Its fields are given below. Fields not listed are zero.

==============  ================================================================
field           value
==============  ================================================================
cls             ``CLS_ALU``
op              ``OP_SP_SYNC`` (addi sp, sp, delta)
dst             sp
src[0]          sp
src[1]          ``RC_NONE``, so the immediate is read
imm             the delta before the sync, sign-extended to 32 bits
offset          ``offset`` of the uop it precedes
len32           ``len32`` of the uop it precedes
crack_cnt       1
last            1
ftq             ``ftq`` of the uop it precedes
vstate          ``vstate`` of the uop it precedes, or for a ``CLS_VSET`` uop the
                vstate before it (that of the previous uop, or the restored
                value after a flush)
sp_delta        0
from_rom        ``from_rom`` of the uop it precedes, so that the sync uop is
                counted with that uop's source
from_uop_cache  ``from_uop_cache`` of the uop it precedes, so that the trim stage
                keeps or drops both together and the sync uop is counted with
                that uop's source
==============  ================================================================

Because the sync uop has ``last`` set and the offset and length of the
instruction it precedes, the uop queue must not set ``pred_taken`` on a
uop whose op is ``OP_SP_SYNC``.

4 Stage
=======

The ports are listed in the following table.

==================  ===  ======================  ===============================================
port                dir  type                    meaning
==================  ===  ======================  ===============================================
uq_valid_i          in   logic [8]               sequencer slots, contiguous from slot 0
uq_i                in   uq_uop_t [8]            sequencer uops
uq_ready_o          out  logic                   the input skid is empty (registered)
seq_sp_i            in   logic [8]               the sequencer's slot holds the first uop of
                                                 a ROM or vector instruction that names sp
uq_valid_o          out  logic [8]               registered slots, contiguous from slot 0
uq_o                out  uq_uop_t [8]            uops with ``sp_delta``, selected from registers
uq_ready_i          in   logic                   the queue takes all valid slots
uc_rel_i            in   sp_delta_t [8]          stored delta before each beat uop (section 6.1)
uc_abs_i            in   logic [8]               that delta is absolute
uc_reset_i          in   logic [8]               the beat uop is a reset point
uc_entry_i          in   uc_beat_entry_t [8]     beat entry of each slot
uc_end_i            in   logic [8]               the slot holds the last uop of its entry
uc_net_i            in   sp_delta_t [3]          net delta of each beat entry
uc_net_abs_i        in   logic [3]               that net delta is absolute
flush_all_i         in   logic                   back-end redirect
restore_valid_i     in   logic                   pulse with ``flush_all_i``
restore_sp_delta_i  in   sp_delta_t              delta after the flush
restore_vstate_i    in   vstate_t                vstate after the flush, used for sync uops
cfg_i               in   cfg_t                   ``sp_tracker_off``
cut_valid_i         in   logic                   the trim stage cut the output group as it left
cut_delta_i         in   sp_delta_t              delta after the last kept uop
cut_vstate_i        in   vstate_t                vstate after the last kept uop
out_start_delta_o   out  sp_delta_t              delta before the output group
out_start_vstate_o  out  vstate_t                vstate before the output group
sp_ckpt_valid_o     out  logic                   an FTQ entry started in the group placed
sp_ckpt_ftq_o       out  ftq_ptr_t               FTQ pointer of that entry
sp_ckpt_delta_o     out  sp_delta_t              delta before its first uop and before its sync
sp_ckpt_vstate_o    out  vstate_t                vstate before its first uop
==================  ===  ======================  ===============================================

The unit takes uops from ``flu_uc_merge``, which passes legacy groups
unchanged and uop-cache beats with one slot per cached uop. Its output
goes through the trim stage ``flu_uc_trim`` to the queue.

The ``uc_*`` inputs come from the beat unchanged and are read only for a
group whose uops have ``from_uop_cache`` set. ``seq_sp_i`` comes from the
sequencer's output register, bypasses the merge and is read only for a
legacy group.

The output register advances when it is empty or ``uq_ready_i`` is high.
A uop and its sync are placed in consecutive output slots and never split.
``uq_ready_o`` is high while the input skid register is empty, so it does
not depend on ``uq_i`` or ``uq_ready_i``. A group taken in that state is
placed at once when the output register advances and the group fits. When
the uops of a group and their syncs need more than eight slots, the unit
places what fits, keeps the group in the skid register, and places the rest
from the first unplaced slot in the next cycle, with ``uq_ready_o`` low. A
group taken while the output register is held also waits in the skid. The
unit also stops after an overflowing adjustment, because the sums of the
later slots assumed no overflow, and in a legacy group ahead of a second
adjustment, which then heads the next cycle. The skid adds no cycle when
the unit is empty.

An FTQ entry starts at the first uop after reset, after ``flush_all_i`` and
at every uop whose ``ftq`` differs from that of the uop before it. The
sequencer delivers at most one entry start per group, and a uop-cache beat
up to three. The checkpoint outputs give the delta and vstate before the
first uop of the first entry that starts in a group, one cycle after it is
placed, and the FTQ stores them as the entry's start values.

A uop-cache group is tracked in cycle 3 before cycle 4 trims it to the
entry's final end (R2-4). When the trim stage cuts the group in the cycle
it leaves, ``cut_valid_i`` loads the delta and vstate after the last kept
uop, or those before the group (``out_start_delta_o``,
``out_start_vstate_o``) when none is kept, drops the group taken in that
cycle and the skid, and makes the next uop start an FTQ entry. A sync uop
carries the offset of the instruction it precedes, so it is trimmed with
that instruction and the forwarded delta is the one before it.

5 Timing
========

The sync decision of a slot tests its incoming delta for zero on the
carry-save form of its terms, with the carry-free rule that A + B is zero
exactly when A XOR B equals (A OR B) shifted left by one. The overflow test
needs the two top bits of the total, whose carries come from a prefix
network. The counts of syncs ahead of each slot are thermometer codes,
merged pairwise and read at positions formed from the head, so no add lies
between the sync decisions and the emit decision. The disable bit is read
from its register, and a change stops the group at the next entry start and
loads the bit in that cycle (section 7).

The deltas of every slot are formed in ``flu_sp_tracker_sums``. The
classes and sums do not read the valid bits, which come late from the
merge's checks of a beat, because a slot past the last valid one feeds
only later slots that are not valid either. The valid bits enter at the
placement. A uop-cache slot tests its sum against the base of each of the
three beat entries, held in carry-save form, and its entry select picks the
results, because the select comes late from the pack stage through the
merge. Sums
are formed modulo 2^13. A placed slot sums a delta of 12 bits and at most
one immediate, because nothing after an overflow is placed in the same
cycle, so its sum and its overflow test are exact.

The output register does not hold the placed outputs. It holds the
rewritten uop and the sync uop of every input slot and, for every output, a
one-hot choice among those sixteen, and ``uq_o`` is selected from these
registers. The state after the last placed uop (delta, FTQ pointer, vstate,
entry base and the checkpoint) is registered for every slot with the mark of
the last placed one and selected in the next cycle, so no select follows
the placement in the cycle of the tracker. The results of ``make synth-unit
UNIT=flu_sp_tracker`` are given in the following table.

======================  ==================  ====================================================
version                 worst setup slack   path
======================  ==================  ====================================================
sums over the group     -95.6 ps            ``uq_i`` through the carry-save tree and the sync
                                            count to ``last_vstate_q``, 17,802 cells
relative uop-cache      +5.9 ps             ``uq_i`` through the classification and the rebase
deltas, one legacy                          to ``slot_uop_q``, 22,255 cells
adjustment a cycle
======================  ==================  ====================================================

The unit alone meets 2.5 ns at the flow's 500 ps input budget. In the whole
block the input comes from the uop-cache beat through the merge, and that
path is given in ``syn/README.rst``.

6 Immediates
============

The rebased immediate is the 12-bit immediate plus the 12-bit delta, a
13-bit value that is sign-extended to 32 bits. Adjusted and rebased uops
carry I- or S-type immediates, so imm[31:12] repeats imm[11] and the sum
cannot overflow. The delta values that the unit forms for a legacy group
are listed below.

=====================  ======================================================
value                  definition
=====================  ======================================================
delta before slot i    the delta after the last uop placed, unless a reset
                       point lies ahead of i in the group, plus the
                       immediate of the adjustment ahead of i, unless a
                       reset point lies between them
delta after slot i     0 for "other", the own immediate on overflow, delta
                       before plus the immediate for adjust, else delta
                       before
sync immediate         delta before slot i
=====================  ======================================================

6.1 Relative deltas of the uop cache
------------------------------------

The fill former classifies every uop of a legacy group as the tracker does,
with the sequencer's mark, and stores with it the fields of the following
table, which the uop cache keeps in the way's data row and returns in the
beat. An entry is filled from its first uop, so a relative delta is counted
from the entry start.

==============  ====  ===========================================================
field           bits  content
==============  ====  ===========================================================
sp_rel          12    delta before the uop relative to the delta at the entry
                      start, or the delta itself when sp_abs is set
sp_abs          1     a reset point lies ahead of the uop in the entry
sp_reset        1     the uop is a reset point ("other" in section 2)
sp_net          12    delta after the last kept uop of the entry, relative or
                      absolute as sp_net_abs gives, in the record
sp_net_abs      1     a reset point lies in the kept uops of the entry
==============  ====  ===========================================================

An entry whose relative delta before or after any uop lies outside 12
signed bits is never cached. Its chunks carry ``sp_wide``, and the uop cache
does not commit it. The width of the delta therefore bounds every stored
value.

For a beat, the base of the entry at the head is kept in ``base_q``, or is
the current delta when the head starts an entry. A later entry of the beat
adds the net delta of each entry before it, or starts from an absolute net
delta. A slot's incoming delta is its stored delta when ``sp_abs`` is set,
else its entry's base plus its stored delta. An overflow restarts the delta
from the immediate, so the base kept for the rest of the entry is the
negated stored delta of the overflowing uop. The reset points of a beat are
the stored ones, found when the entry was filled.

7 Disable bit
=============

``cfg.sp_tracker_off`` is taken at every FTQ-entry start and holds for the
whole entry. A change stops the group at the first entry start. The bit is
loaded once that entry start is at the head of the group, in a cycle that
places no uop, so every uop of the old entry is placed under the old value.
While the tracker is disabled, every uop is treated as "other". The first uop then gets a sync uop when the current or restored
delta is not zero, and the delta stays zero after it. No uop is adjusted or
rebased. With the tracker enabled again, the delta starts from zero.

8 Flush, restore and reset
==========================

The actions are given in the following table.

==============================  =============================================================
event                           action
==============================  =============================================================
``flush_all_i``                 output register and partly placed group dropped, the next
                                uop starts an FTQ entry
with ``restore_valid_i``        delta = ``restore_sp_delta_i``, previous vstate =
                                ``restore_vstate_i``
without ``restore_valid_i``     delta and previous vstate kept as left by the last uop
                                placed
reset                           delta 0, disable bit clear until the first entry start,
                                output empty
==============================  =============================================================

9 Corner cases
==============

The special cases are listed below.

==============================================  ============================================
case                                            outcome
==============================================  ============================================
``sd sp, 0(sp)``                                sp is also store data, so "other"
``ld sp, 8(sp)``                                writes sp, so "other", no rebase
fused add and ld with rs1 sp                    rebased, the address is rs1 + rs2 + imm
lui and addi fused into sp                      "other"
ROM sequence or vector crack whose first uop    the sync goes before the first uop of the
heads a group alone, or whose later uops read   instruction, by the sequencer's mark
sp in a later group
delta of zero at an "other" uop                 no sync uop
eight uops that need a sync                     placed over two cycles
==============================================  ============================================

10 What the test checks
=======================

The unit testbench ``dv/unit/sp_tracker`` sends groups of up to eight uops
and compares every output uop, field by field, and every checkpoint with a
transaction-level model written from this datasheet. The model applies
sections 2, 3 and 6 one uop at a time with a plain running delta. The
queue side applies random backpressure (70 % ready). Uops that leave a
partly placed group before a flush are dropped with the model's queue. The
checks are listed below.

* Rebasing of integer and floating-point loads and stores and of
  ``addi rd, sp, imm`` under an absorbed delta.
* Sync uops before an other read of sp, a write of sp, a store of sp and a
  load into sp, and before a ROM sequence whose second uop reads sp.
* A ROM sequence whose ``OP_DRAIN`` comes alone in a group with the mark and
  whose ``OP_CSRRW`` reads sp in the next group, and a vector crack of four
  uops whose last uop alone reads sp, spread over three groups, each with
  the sync ahead of the first uop, and a marked instruction that became one
  fault uop, with no sync.
* Delta overflow at -2048 - 16.
* A group that needs ten outputs is taken in one cycle and placed over two
  by its sync count, with ``uq_ready_o`` low for exactly one cycle, a group
  of three adjustments is placed over three cycles, and a full group of
  eight uops without sync leaves in one cycle with ``uq_ready_o`` kept
  high.
* The tracker disabled with a nonzero delta (one sync uop, then no
  adjustment or rebase and a zero delta), a disable change whose entry
  start follows a second adjustment of the same entry in one group, and
  restore of a nonzero delta while disabled and while enabled.
* A trim as a group leaves: the start delta of the group is checked, the
  delta after the cut is forwarded, and the next group is rebased from it.
* Random groups of sp uses, vector cracks across groups (some whose first
  uops do not read sp), ROM sequences, vsetvli with rs1 sp and fused uops,
  with the mark formed from each whole instruction and random marks under
  uop-cache beats, with flushes and restores in mid-traffic, disable
  changes while the input skid is empty, and a reset in
  mid-traffic with a group shown in the first cycle after it.
* Phases of uop-cache beats of up to three entries, with entries across
  beats and entries without uops, whose stored deltas, reset points and net
  deltas the testbench forms from whole entries as the fill former does.
  The model then takes the stored reset points, and a checkpoint of a
  later entry start in a beat may be missing.

Flushes in the test always carry ``restore_valid_i``. The testbench runs
with seeds 1, 2 and 3.
