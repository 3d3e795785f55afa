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
classifies every slot, forms the delta before and after every slot with a
prefix sum over the group, places each uop and its sync uop in the output
register and keeps the delta after the last uop it placed.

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
is treated as "other" when any uop of that instruction within the same
input group names sp. Its sync uop then precedes the whole instruction.
For example, ``csrrw x0, mscratch, sp`` is ``OP_DRAIN`` followed by
``OP_CSRRW``, and the sync goes ahead of ``OP_DRAIN``.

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
from_rom        0
from_uop_cache  ``from_uop_cache`` of the uop it precedes, so that the trim stage
                keeps or drops both together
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
uq_valid_o          out  logic [8]               registered slots, contiguous from slot 0
uq_o                out  uq_uop_t [8]            uops with ``sp_delta``, selected from registers
uq_ready_i          in   logic                   the queue takes all valid slots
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

The output register advances when it is empty or ``uq_ready_i`` is high.
A uop and its sync are placed in consecutive output slots and never split.
``uq_ready_o`` is high while the input skid register is empty, so it does
not depend on ``uq_i`` or ``uq_ready_i``. A group taken in that state is
placed at once when the output register advances and the group fits. When
the uops of a group and their syncs need more than eight slots, the unit
places what fits, keeps the group in the skid register, and places the rest
from the first unplaced slot in the next cycle, with ``uq_ready_o`` low. A
group taken while the output register is held also waits in the skid. The
unit also stops after an overflowing adjustment, because the prefix sum of
the later slots assumed no overflow. The skid adds no cycle when the unit
is empty.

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

The select of the output slots waits for the sync decision of every slot,
which depends on the incoming delta of each slot. The decision therefore
tests the incoming delta for zero on the carry-save form of its sum, with
the carry-free rule that A + B is zero exactly when A XOR B equals
(A OR B) shifted left by one, so no carry-propagate add lies in front of
the select. The base position of a slot counts only these syncs, and the
sync of an overflowing adjustment, which needs the full sum, only moves
its own uop by one output, because nothing after an overflow leaves in the
same cycle. The disable bit is read from its register, and a change stops
the group at the next entry start and loads the bit in that cycle (section
7).

The output register does not hold the placed outputs. It holds the
rewritten uop and the sync uop of every input slot and, for every output, a
one-hot choice among those sixteen, and ``uq_o`` is selected from these
registers. The wide select of the placement therefore lies in the cycle
after the tracker, where its selects come from flops, and the cycle of the
tracker ends at the choice bits. An output without a uop shows the uop of
its own slot, as the placed register did. The results of ``make synth-unit
UNIT=flu_sp_tracker`` are given in the following table.

======================  ==================  ====================================================
version                 worst setup slack   path
======================  ==================  ====================================================
before                  -183 ps             ``uq_i`` through the entry compare, the delta sum
                                            and the sync count to ``out_q``
zero test               -137 ps             ``uq_i`` through the carry-save tree, the overflow
                                            test and the select to ``out_q``
with the trim ports     -169 ps             the same path, 17,499 cells
select behind the       -95.6 ps            ``uq_i`` through the carry-save tree and the sync
register                                    count to ``last_vstate_q``, 17,802 cells
======================  ==================  ====================================================

The shipped tracker misses 2.5 ns by 95.6 ps at the flow's 500 ps input
budget, and the layout estimate of the same run meets the clock with 63 ps
to spare. The remaining depth is the carry-save tree of nine terms, the
sync count and the select of the delta and vstate after the last placed
uop. Two earlier variants were not kept: a test of overflow without a
carry-propagate add (a prefix carry of the low twelve bits and a carry-free
compare of the high bits) gave -182 ps, and finding the stack forms of the
skid and of the input before the slot's select gave -152 ps for 5,000 more
cells. In the whole block the input comes from the uop-cache beat through
the merge, and that path is given in ``syn/README.rst``.

6 Immediates
============

The rebased immediate is the 12-bit immediate plus the 12-bit delta, a
13-bit value that is sign-extended to 32 bits. Adjusted and rebased uops
carry I- or S-type immediates, so imm[31:12] repeats imm[11] and the sum
cannot overflow. The delta values that the unit forms are listed below.

=====================  ======================================================
value                  definition
=====================  ======================================================
delta before slot i    the delta after the last uop placed, plus the adjust
                       immediates of slots ahead of i, counted from the last
                       "other" slot ahead of i if there is one (from zero)
delta after slot i     0 for "other", the own immediate on overflow, delta
                       before plus the immediate for adjust, else delta
                       before
sync immediate         delta before slot i
=====================  ======================================================

Each delta is a sum of up to nine 12-bit terms, formed as one multi-operand
add per slot in 16 bits. Nothing in the group depends on the order in which
earlier slots were processed, so the stage has no serial chain through the
eight slots.

7 Disable bit
=============

``cfg.sp_tracker_off`` is taken at every FTQ-entry start and holds for the
whole entry. A change stops the group at the first entry start, and the bit
is loaded in that cycle without taking a uop. While the tracker is disabled, every uop is treated as
"other". The first uop then gets a sync uop when the current or restored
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
vector crack whose later uops read sp in a      the sync goes before the first uop of that
later group                                     crack that reads sp, inside the instruction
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
* Delta overflow at -2048 - 16.
* A group that needs nine or more slots is taken in one cycle and placed
  over two, with ``uq_ready_o`` low for exactly one cycle, and a full group
  of eight uops without sync in one cycle with ``uq_ready_o`` kept high.
* The tracker disabled with a nonzero delta (one sync uop, then no
  adjustment or rebase and a zero delta), restore of a nonzero delta while
  disabled and while enabled.
* A trim as a group leaves: the start delta of the group is checked, the
  delta after the cut is forwarded, and the next group is rebased from it.
* Random groups of sp uses, vector cracks across groups, ROM sequences,
  vsetvli with rs1 sp and fused uops, with flushes and restores in
  mid-traffic, disable changes between groups, and a reset in mid-traffic
  with a group shown in the first cycle after it.

Flushes in the test always carry ``restore_valid_i``. The testbench runs
with seeds 1, 2 and 3.
