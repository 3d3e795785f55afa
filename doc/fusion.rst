.. ============================================================================
.. fusion.rst
.. Macro-op fusion unit datasheet
.. ============================================================================

======================
Macro-op fusion unit
======================

1 Design
========

``flu_fusion`` combines two adjacent decoded instructions into one uop. It
sits between ``flu_decode`` and ``flu_sequencer`` in cycle 6 of the legacy
path and has no register on the data path, so the fused group reaches the
sequencer in the cycle it leaves the decode stage register. The logic is a
pattern match on the six slots, a 20-bit decrement of the upper immediate
and a compaction mux. Up to three pairs (``FuseMax``) are fused per group.
The unit holds the disable bits in force, a copy of the configured disable
bits, the entry boundary flag, the held flag and the suppress flag.

A fused pair becomes one slot and the group is compacted towards slot 0, so
``dec_valid_o`` stays contiguous. ``dec_ready_o`` is ``dec_ready_i``, and the
whole group transfers at once.

2 Rules
=======

Two slots i and i + 1 are fused when all of the following hold.

* Both are valid, carry the same FTQ pointer, and slot i does not have
  ``entry_end`` set.
* Neither is a fault uop (``CLS_FAULT``) nor has ``rom``, ``vec_crack`` or
  ``vset`` set.
* The first writes an integer register rd other than x0, the second writes
  the same rd and reads it as the source named in the pair table.
* The pair is listed in section 4, its disable bit is clear, fusion is not
  disabled, single-step is off, and the first is not the first instruction
  after a fusion-suppress pulse.
* A lui or auipc pair has a combined immediate that fits in 32 signed bits
  (section 5).

Pairs are taken from slot 0 upward. A slot that could pair with the slot
before it and the slot after it goes with the one before. Pairs never span
two decode groups or two FTQ entries.

3 Stage
=======

The ports are listed in the following table.

===============  ===  =====================  ===========================================
port             dir  type                   meaning
===============  ===  =====================  ===========================================
dec_valid_i      in   logic [6]              decode slots, contiguous from slot 0
dec_i            in   dec_uop_t [6]          decoded uops
dec_ready_o      out  logic                  equal to ``dec_ready_i``
dec_valid_o      out  logic [6]              fused slots, contiguous from slot 0
dec_o            out  dec_uop_t [6]          fused and compacted uops
dec_ready_i      in   logic                  the sequencer takes the whole group
cfg_i            in   cfg_t                  ``fusion_off`` and ``fuse_pair_off``
context_i        in   context_t              ``single_step``
fuse_suppress_i  in   logic                  pulse, sent with the fusion-suppress refetch
flush_all_i      in   logic                  back-end redirect
===============  ===  =====================  ===========================================

The decode stage holds its group unchanged until it transfers, and the
unit keeps the output unchanged with it, because the disable bits in force
do not change while a group is held (section 6).

4 Pair table
============

The pairs and the fused uops are given below. U is the upper immediate of
lui or auipc as decoded (already shifted left by 12) and I is the 12-bit
immediate of the second instruction, sign-extended.

===============  ==================================  =========  ============================  ==============================
kind             pair                                class      op                            operands
===============  ==================================  =========  ============================  ==============================
FUSE_LUI_ADDI    lui rd, U / addi rd, rd, I          CLS_ALU    OP_LI                         dst rd
FUSE_AUIPC_ADDI  auipc rd, U / addi rd, rd, I        CLS_ALU    OP_AUIPC                      dst rd
FUSE_AUIPC_JALR  auipc rd, U / jalr rd, I(rd)        CLS_JUMP   OP_AUIPC_JALR                 dst rd
FUSE_AUIPC_LD    auipc rd, U / ld rd, I(rd)          CLS_LOAD   OP_MEM_PCREL + 3              dst rd
FUSE_SLLI_SRLI   slli rd, rs1, a / srli rd, rd, b    CLS_ALU    OP_SHIFT_EXT                  dst rd, src[0] rs1
FUSE_SLLI_ADD    slli rd, rs1, a / add rd, rd, rs2   CLS_ALU    OP_SHIFT_ADD                  dst rd, src[0] rs1, src[1] rs2
FUSE_ADD_LD      add rd, rs1, rs2 / ld rd, I(rd)     CLS_LOAD   OP_MEM_INDEXED + 3            dst rd, src[0] rs1, src[1] rs2
===============  ==================================  =========  ============================  ==============================

An instruction is recognized by its decoded form. addi is ``OP_ADD`` with
``src[1]`` of ``RC_NONE``, and add is ``OP_ADD`` with a register in
``src[1]``, so ``add rd, rs1, x0`` counts as addi. slli and srli are
``OP_SLL`` and ``OP_SRL`` with ``src[1]`` of ``RC_NONE``. ld is
``CLS_LOAD`` with ``op`` = 3. Compressed forms fuse as their expansions.

The add of a shift-add pair may name rd in either source. The other source
becomes ``src[1]`` of the fused uop and must be a register other than rd.
``add rd, rd, rd`` and ``add rd, x0, rd`` are therefore not fused, because
the fused uop would read rd before the shift writes it, and ``RC_NONE`` in
``src[1]`` of an ALU uop reads the immediate.

Every fused uop takes the fields of the first instruction and changes
these:

==========  =========================================================
field       value
==========  =========================================================
offset2     ``offset`` of the second instruction
len32_2     ``len32`` of the second instruction
fuse        the pair kind
cf          ``cf`` of the second instruction (CF_IND_CALL, CF_IND or
            CF_RET for auipc and jalr, CF_NONE otherwise)
last        1
entry_end   ``entry_end`` of the second instruction
imm         section 5
==========  =========================================================

5 Immediates
============

The immediate of each fused uop is given below. The sum U + I is formed as
the low 12 bits of I below U[31:12] + I[31:12]. Because I is a
sign-extended 12-bit immediate, I[31:12] is 0 or -1, so the upper part is
U[31:12] or U[31:12] - 1, a decrement that is the only adder in the unit.

===============  =============================================================
kind             imm
===============  =============================================================
FUSE_LUI_ADDI    U + I as a 32-bit value
FUSE_AUIPC_ADDI  U + I, added to the PC of the auipc by the back end
FUSE_AUIPC_JALR  U + I, the target offset from the PC of the auipc
FUSE_AUIPC_LD    U + I, the address offset from the PC of the auipc
FUSE_SLLI_SRLI   imm[5:0] = left shift a, imm[11:6] = right shift b, rest 0
FUSE_SLLI_ADD    imm[5:0] = shift a, rest 0
FUSE_ADD_LD      I
===============  =============================================================

The sum U + I of a lui or auipc pair can need 33 signed bits. This happens
only for U = 0x80000000 with a negative I, as in ``lui a0, 0x80000``
followed by ``addi a0, a0, -1``. Such a pair is never fused. The unit
detects it from U[31:12] = 0x80000 and a negative I, without the decrement,
so the pair select does not wait for a carry.

6 Disable bits
==============

The unit reads the bits below.

===================  ==============================================================
bit                  effect
===================  ==============================================================
cfg.fusion_off       no pair is fused
cfg.fuse_pair_off    bit n disables the pair of ``fuse_kind_e`` value n + 1
context.single_step  no pair is fused, taken at each trap-and-redirect
===================  ==============================================================

The configuration bits are sampled into the unit at an FTQ-entry boundary,
so one entry is fused under one value. A sample is taken at every clock
edge at which the next group starts an FTQ entry and no group is held. The
next group starts an entry after reset, after ``flush_all_i`` and after a
transfer whose last valid slot has ``entry_end`` set. A group is held when
slot 0 is valid, ``dec_ready_i`` is low and no flush is signalled. After
reset the sampled bits are zero (all pairs enabled) until the first sample.

The sample is made without the sequencer's ready, which arrives late in
the cycle. The configured bits are registered in every cycle, and in the
next cycle a registered boundary flag and a registered held flag pick
either that copy or the bits in force. The result is the same as a sample
at the edge.

7 Corner cases
==============

The special cases are listed below.

=====================================================  ============================================
case                                                   outcome
=====================================================  ============================================
``fuse_suppress_i``                                    the first instruction of the next group to
                                                       transfer does not start a pair. Later pairs
                                                       of that group fuse. The flag clears when a
                                                       group transfers without a flush.
pulse while a group is held without a flush            the held group loses its slot-0 pair. The
                                                       FTQ sends the pulse with ``flush_all``, so
                                                       this does not occur.
pair across a decode group or FTQ entry                not fused
rd = x0                                                not fused
lui and addi with different destinations               not fused
auipc followed by a load other than ld                 not fused
33-bit combined immediate                              not fused
three possible pairs in one group                      all three fused
=====================================================  ============================================

8 What the test checks
======================

The unit testbench ``dv/unit/fusion`` drives decoded groups into the unit
and compares every output group, field by field, with a transaction-level
model written from this datasheet. The model applies sections 2, 4 and 5
to the group and tracks the disable bits in force and the suppress flag by
the rules of sections 6 and 7. The sequencer side applies random
backpressure (70 % ready). The checks are listed below.

* Each pair kind, in both operand orders for slli and add.
* Pairs that must stay apart: the 33-bit case with addi and with ld, rd =
  x0, different destinations, ``add rd, rd, rd`` and an auipc followed by
  lw. The lui 0x80000 pair with a positive I is fused.
* A pair split across two FTQ entries and across two decode groups.
* Three pairs in one group, and a slot that could pair both ways.
* Each of the seven pair disable bits and the global bit, and a change of
  a bit inside an entry that takes effect at the next entry.
* Single-step, and a fusion-suppress pulse that stops only the first pair.
* Random groups of fusible and non-fusible pairs with flushes, suppress
  pulses, single-step changes and configuration changes in mid-traffic, and
  a reset in mid-traffic with a group shown in the first cycle after it.
  Every pair kind must be fused at least once.

The directed groups are also checked against a hand-written list of the
fused kinds they must produce. The testbench runs with seeds 1, 2 and 3.
