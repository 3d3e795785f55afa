.. ============================================================================
.. sequencer.rst
.. Sequencer, vtype tracking, ROM and vector cracking
.. ============================================================================

========================================
Sequencer, vector cracker and uop queue
========================================

1 Design
========

The sequencer sits between the decoders and the uop queue. It takes one
decode group of up to six uops (``dec_uop_t``) and delivers uops
(``uq_uop_t``) to the queue on eight slots. Scalar uops pass through
unchanged, up to six per cycle. Serializing system instructions are
replaced by a short constant sequence from the sequencer ROM, and vector
instructions are cracked into one or more uops per register of their
register groups. The ROM and the cracker emit up to four uops per cycle
and hold the rest of the decode group while they run. The sequencer also
keeps the speculative vector type (vtype) and attaches it to every uop.

The sequencer has two register stages. The first holds the result of the
selection in cycle 6, the second stands in for the stack-pointer tracker of
cycle 7, so a uop taken from ``dec_i`` in cycle 6 is valid at ``uq_o`` in
cycle 8. Both stages stall together while ``uq_ready_i`` is low and the
second stage is full. The parameter ``OutputStage`` (default 1) selects the
second stage. With the tracker placed behind the sequencer it is set to 0,
and ``uq_o`` then comes from the first stage in cycle 7.

The sequencer is built from the modules in the following table.

==================  ==========================================================
module              function
==================  ==========================================================
flu_sequencer       selection, decode position, checkpoints, register stages
flu_seq_class       crack class of one uop, instantiated in each decoder
flu_seq_desc        descriptor and length of one decode slot, six instances
flu_seq_crack       sequence engine: descriptor register, position, ROM
flu_seq_step        one uop of a sequence, four instances in a chain and one
                    for the first uop at the head
flu_seq_rom         ROM sequences, for the engine and for the head
flu_seq_vtype       vtype state, vsetvl tags and kept returns
==================  ==========================================================

Each decoder attaches to its uop the crack class (``dec_uop_t.crack``, type
``crack_class_t`` of ``flu_seq_pkg``). The class holds everything about the
crack that does not depend on the vtype: the group and shape, the EMUL
rule of each operand as an offset to the LMUL exponent, the split flags,
the field count and, for vsetvli and vsetivli, the vtype they set. In the
sequencer every slot turns its class into a descriptor with its length
under the current vtype, in parallel with the scalar run that picks the
slot, and the engine loads the descriptor of the picked slot. No crack
arithmetic lies between the selection and the descriptor register. The
descriptor is selected by the first slot from the head that is not valid or
is a ROM or vector slot, because only such a slot is loaded after a scalar
run, so the run's stops at entry starts and vsetvl do not reach the
descriptor register. The slot is picked one-hot from the stops and from
the engine's slot register. The segment and alignment checks and the uop
grid are formed for every register-group size and picked by the sizes at
the end. The length of a faulting crack (one uop) is taken by the engine
from the fault bit, so the checks do not reach the length field.

2 Operation
===========

2.1 Selection
-------------

A decode group is consumed from its first slot in order. Each cycle the
sequencer does exactly one of the following.

* It passes a run of scalar uops (every uop with ``rom`` = 0 and class
  other than ``CLS_VALU`` and ``CLS_VMEM``), up to six. A run ends before
  the first ROM or vector uop, before a second FTQ-entry start (section
  2.3) and before a second vsetvl. A vsetvl that finds no free tag
  (section 3.3) ends the run before it.
* It emits up to four uops of the ROM or crack sequence of the oldest
  unconsumed ROM or vector instruction.

A ROM or vector instruction is loaded into the sequence engine in the cycle
before its first uops leave. That is the cycle of the scalar run ahead of
it, or the last cycle of the sequence ahead of it in the same group. A
vector instruction is loaded only while the vtype is known and current. A
vector instruction behind a vsetvli or vsetivli that the scalar run takes
in the same cycle is therefore loaded in the next cycle.

A ROM or vector instruction at the head position while the engine is idle
(the first slot of a group, or a vector instruction that waited for its
vtype) sends its first uop in the cycle it is loaded. That uop is formed by
a step of its own, from the descriptor of the head slot and the ROM row of
its ``op``, and the engine starts at the second uop. A restart to such an
instruction therefore reaches the first register stage in the same cycle
as a restart to a scalar instruction. The head cycle carries that one uop
and nothing else, and the engine ends the instruction as before. When the
instruction has one uop only (a 1-uop crack, a fault uop or a ROM
instruction outside the table of section 4), the engine holds it for one
more cycle without output and then moves on, so the group advances in the
same cycle as without the head step.

``dec_ready_o`` is high in the cycle that consumes the last uop of the
group. Because the group may be consumed over several cycles,
``dec_ready_o`` depends on ``dec_valid_i`` of the same cycle (it tells
where the group ends) and the decode group must stay unchanged until it is
taken. The length of the head instruction never reaches ``dec_ready_o``.

2.2 Uop fields
--------------

Every delivered uop carries ``ftq`` from its instruction, ``vstate`` (the
vtype state in force after the uop, section 3), ``sp_delta`` (the stack
delta, which is the last restored value until the stack-pointer tracker is
added) and ``from_rom`` (set on ROM uops). Scalar uops keep every field of
``uop_t`` as decoded.

Beside each slot, ``uq_sp_o`` marks the first uop of a ROM or vector
instruction whose decoded uop names sp (x2 as ``dst`` or in ``src[0..2]``).
The mark is taken from the head slot at the head step and from the engine's
descriptor register otherwise, so it leaves with the first uop whatever
the cycle and group of the later uops. A ROM or crack uop names only the
registers of the decoded uop besides the vector temporaries, so for an
instruction of more than one uop the mark is set exactly when one of its
uops names sp. An instruction that becomes one fault uop keeps the mark,
which the stack tracker and the fill former read only on a uop without
``last`` (doc/sp_tracker.rst, section 2). The mark bypasses the uop's
fields, so it reaches neither the uop-cache data nor the uop queue.

2.3 FTQ-entry checkpoints
-------------------------

The first instruction after reset, after ``flush_all_i`` and after an
instruction with ``entry_end`` set starts an FTQ entry. A carried
instruction (``offset`` = -1) also starts one, because the instruction
ahead of it ends short of its entry's last parcel and does not have
``entry_end`` set. In the cycle such an instruction delivers its first uop,
``seq_ckpt_valid_o`` is asserted with ``seq_ckpt_ftq_o`` = its FTQ pointer,
``seq_ckpt_vstate_o`` = the vtype state in force before it and
``seq_ckpt_sp_delta_o`` = the stack delta. The checkpoint leaves with the
first register stage, one per cycle at most.

2.4 Flush and restore
---------------------

``flush_all_i`` drops both register stages, the sequence engine and the
held decode group position, and the next instruction starts an FTQ entry.
When ``restore_valid_i`` is asserted with it, the current vtype state
becomes ``restore_vstate_i`` (resolved as in section 3.4) and the stack
delta becomes ``restore_sp_delta_i``. Without ``restore_valid_i`` both are
kept.

A restore comes from the back end (a mispredict or a trap-and-redirect) or
from a path switch that resumes the legacy path, which asserts
``restore_switch_i`` with ``restore_valid_i``. At a path switch
``restore_ftq_i`` names the entry at which the legacy path resumes, and the
back end still holds every uop of the older entries.

3 Vtype tracking
================

3.1 Configuration instructions
------------------------------

vsetvli and vsetivli set a known vtype from their immediate (``zimm`` in
``imm[10:0]`` for vsetvli and ``imm[9:0]`` for vsetivli). The fields are
``vlmul`` = zimm[2:0], ``vsew`` = zimm[5:3], ``vta`` = zimm[6] and ``vma`` =
zimm[7]. The vtype is illegal, and becomes ``vill`` = 1 with every other
field 0, when any of the following holds: a reserved bit of the
immediate is set (zimm[10:8] for vsetvli, zimm[9:8] for vsetivli), ``vsew``
is above 3, ``vlmul`` is 100, or SEW exceeds 64 times LMUL. vsetvl makes the vtype unknown and names itself with a new tag in
``vstate.tag``. Every CLS_VSET uop carries the state that it sets. The
``tag`` field of a known state and the ``vtype`` field of an unknown state
carry no meaning. After reset the state is known with ``vill`` = 1.

3.2 Returns
-----------

A ``vtype_return_valid_i`` pulse with tag t stores ``vtype_return_i`` as the
kept value of tag t. If the current state is unknown with tag t, it also
becomes known with that vtype (tag t is kept in ``vstate.tag``). A return
for a tag that is not the current one changes only the kept value, so a
return for an older vsetvl never overwrites the vtype of a younger setter.
A vector instruction waits at the head of the sequencer while the state is
unknown. A return in the cycle of a restore is applied after the restore.

3.3 Tags
--------

There are eight tags. A tag is busy from the vsetvl that takes it until
all of the following hold:

* the current state of the sequencer is not unknown with that tag,
* the vtype state tracked by the merge (``uc_vstate_i``) is not unknown with
  that tag,
* a retire (``retire_valid_i`` with ``retire_ftq_i``) has reached the
  youngest FTQ entry that was given a uop or a checkpoint carrying the tag
  unknown, by the legacy path or by the uop cache, or the return of the tag
  has arrived and a retire has reached the youngest FTQ entry that was given
  a control-transfer uop (``cf`` other than ``CF_NONE``) or a uop-cache
  delivery carrying the tag unknown.

The second form of the last rule holds because a restore reads only the
vstate of a mispredicted control transfer, the merge's tracked state and
the loop buffer's exit, never a checkpoint or another uop, so once the
return is kept no other user needs the tag. Without it an entry of eight
vsetvls, which retires only after a uop of the next entry, would hold the
tag that a vsetvl at the start of the next entry waits for.

A vsetvl takes the lowest-numbered free tag and waits while none is free.
Taking a tag clears its kept value.

The uop cache delivers no vector window while the tracked vtype is unknown,
but its scalar windows pass and their uops carry the unknown state of the
last vsetvl. The merge reports each such delivery in the cycle after the
beat transfers, on ``uc_use_valid_i`` with the tag and the FTQ pointer of
the youngest entry of the beat that holds a uop carrying it, and the
sequencer counts that entry in the tag's life as it counts its own uops.
The tag is also busy in that cycle. A report that names an entry older
than the youngest one already counted leaves it unchanged. The merge
applies returns to its tracked state as section 3.2 gives, so a delivery
after the return carries the known vtype.

A flush changes the busy tags as follows. The last two rules apply with
``restore_valid_i``, and ``restore_ftq_i`` names the FTQ entry of the
redirecting instruction, or the resumed entry at a path switch.

* A tag whose vsetvl had not left the sequencer becomes free, because
  every uop that carries it is dropped.
* A tag whose vsetvl lies in an entry younger than ``restore_ftq_i``
  becomes free for the same reason.
* Any other busy tag whose youngest entry is younger than ``restore_ftq_i``
  now waits for the retire of ``restore_ftq_i`` instead.

A mispredict refetches from the entry after ``restore_ftq_i``, and a
trap-and-redirect from the retire pointer, which is never younger than
``restore_ftq_i``. When the first decode group after a back-end restore has
an FTQ pointer in slot 0 that is not younger than ``restore_ftq_i``, the
restored entry and every younger one have been dropped, and no uop or
checkpoint that carried a tag is left. In that cycle every busy tag becomes
free, except the tag of a current state or of the merge's tracked state
that is still unknown and the tag of a delivery reported in that cycle.
Without this rule the tags of vsetvls that sat in the uop queue at repeated traps into
one entry would wait for the retire of that entry, which is refetched
behind the vsetvl that waits for a tag, and decode would stop.

A path switch never starts this check, because its first decode group
always names the resumed entry while older vsetvls can still be executing.
A vsetvl followed by a vsetvli in one entry, with a call into a window that
the uop cache delivers, would otherwise lose its tag at the switch back to
the legacy path before its return arrives. A path switch or a legacy-path
flush leaves the check of an earlier back-end restore in place, and the
first decode group outside a flush ends it. The uop cache and the loop
buffer deliver no vsetvl, so no tag is taken in between, and the loop
buffer locks no uop that carries an unknown state.

A vsetvl that finds no free tag ends the scalar run before it (section
2.1), so ``dec_ready_o`` stays low and decode holds its group. It is taken
once a retire, a return or the rule above frees a tag. After a
trap-and-redirect the back end must not send a return for a vsetvl older
than the trap after the redirect, because such a vsetvl has completed.

3.4 Restore of an unknown state
-------------------------------

A restored state that is unknown with tag t whose return has already
arrived becomes known with the kept value of tag t. Any other restored
state is taken as it is. Because a tag stays busy until every control
transfer that carries it has retired, a mispredict after a vsetvl always
finds the return it needs, either as a kept value or as a later return.

The merge keeps the returns in the same way, so that a restored or cut
state of the uop-cache path resolves at once as well. It drops the return
of a tag when a new vsetvl with that tag leaves the sequencer, which is
before any uop carrying the new owner's tag can reach the back end.

4 ROM sequences
===============

A uop with ``rom`` = 1 is replaced by the sequence below, chosen by its
``op``. Every ROM uop has class ``CLS_SYSTEM``, ``from_rom`` = 1,
``crack_idx`` = its position, ``crack_cnt`` = the sequence length and
``last`` on the final uop. The instruction's own uop keeps the decoded
``dst``, ``src``, ``imm``, ``offset`` and ``len32``. A ``OP_DRAIN`` or
``OP_FENCE`` uop has no register operands and keeps ``offset`` and
``len32``. ``OP_DRAIN`` waits until every older uop has completed, and
``OP_FENCE`` with ``imm`` = 0x0FF orders every older memory access before
every younger one.

The sequences are listed in the following table.

================  ===================  ===============================  ========
instruction       decoded op           sequence                         uops
================  ===================  ===============================  ========
csrrw             OP_CSRRW             OP_DRAIN, OP_CSRRW               2
csrrs             OP_CSRRS             OP_DRAIN, OP_CSRRS               2
csrrc             OP_CSRRC             OP_DRAIN, OP_CSRRC               2
csrrwi            OP_CSRRWI            OP_DRAIN, OP_CSRRWI              2
csrrsi            OP_CSRRSI            OP_DRAIN, OP_CSRRSI              2
csrrci            OP_CSRRCI            OP_DRAIN, OP_CSRRCI              2
ecall             OP_ECALL             OP_DRAIN, OP_ECALL               2
ebreak            OP_EBREAK            OP_DRAIN, OP_EBREAK              2
mret              OP_MRET              OP_DRAIN, OP_MRET                2
sret              OP_SRET              OP_DRAIN, OP_SRET                2
wfi               OP_WFI               OP_DRAIN, OP_WFI                 2
fence.i           OP_FENCE_I           OP_FENCE, OP_FENCE_I             2
sfence.vma        OP_SFENCE_VMA        OP_FENCE, OP_SFENCE_VMA          2
any other         any other            the uop itself                   1
================  ===================  ===============================  ========

5 Vector cracking
=================

5.1 Terms
---------

The vtype gives the LMUL exponent ``l`` (``vlmul`` 000, 001, 010, 011 give
0 to 3 and 111, 110, 101 give -1 to -3) and the SEW exponent ``s``
(``vsew``, SEW = 8 x 2^s). An operand with EMUL exponent ``e`` occupies
``r(e)`` = 2^max(0, e) registers. The memory width field ``vec.eew`` (000,
101, 110, 111) gives the exponent ``w`` (0, 1, 2, 3).

A crack is a list of uops in order. ``crack_idx`` is the position modulo
32, ``crack_cnt`` is the length when it is 31 or less and 0 when it is 32
or more, and ``last`` is set on the final uop. Each uop copies every field
of the decoded uop except those this section names. ``vstate`` is the
current (known) state and ``from_rom`` is 0. Register numbers are the
decoded numbers plus an offset. Temporaries are vector registers 32 to 39
(``RC_VEC``, index 32 + p).

5.2 Groups
----------

The group of a ``CLS_VALU`` uop is found from its category (``op[8:6]``,
funct3) and ``op[5:0]`` (funct6), and of a ``CLS_VMEM`` uop from ``op``. The
tables give the EMUL exponent of the destination (d), of ``src[0]`` when it
is a vector (a) and of ``src[1]`` (b). Where a column is empty the operand
is a single register or not a vector. The accumulate flag (acc) makes
``src[2]`` a data operand. A mask destination (m) is one register written
as mask bits, whose tail is always agnostic. ``v0d`` marks instructions
that read v0 as data when ``vm`` = 0.

The arithmetic groups are listed in the following table (OPI = categories
000, 011, 100, OPM = 010, 110, OPF = 001, 101).

=============  ==========================================  ======  ======  ======  ========
group          instructions (category, funct6)             d       a       b       flags
=============  ==========================================  ======  ======  ======  ========
plain          every one not listed below                  l       l       l       v0d for
                                                                                   OPI 010000,
                                                                                   010010,
                                                                                   OPI and
                                                                                   OPF 010111
macc           OPM 101001, 101011, 101101, 101111;         l       l       l       acc
               OPF 101000 to 101111
widen          OPM 110000 to 110011, 111000 to 111011;     l+1     l       l
               OPF 110000, 110010, 111000; OPF 010010
               with imm[4:3] = 01
widen_w        OPM 110100 to 110111; OPF 110100, 110110    l+1     l       l+1
wmacc          OPM 111100 to 111111; OPF 111100 to 111111  l+1     l       l       acc
narrow         OPI 101100 to 101111; OPF 010010 with       l       l       l+1
               imm[4:3] = 10
ext            OPM 010010 (vf8: imm[2:1] = 01, vf4: 10,    l               l-k
               vf2: 11, k = 3, 2, 1)
cmp            OPI 011000 to 011111, 010001, 010011; OPF           l       l       m; v0d for
               011000, 011001, 011011, 011100, 011101,                             OPI 010001,
               011111                                                              010011
red            OPM 000000 to 000111; OPF 000001, 000011,                   l       chain
               000101, 000111; OPI 110000, 110001; OPF
               110001, 110011
mask_logic     OPM 011000 to 011111                                                m
scalar_out     OPM 010000 (category 010); OPF 010000
               (category 001)
scalar_in      OPM 010000 (category 110); OPF 010000
               (category 101)
mset           OPM 010100 with imm[4:0] 00001 to 00011                             m
iota           OPM 010100 with imm[4:0] 10000, 10001       l
gather         OPI 001100                                  l               l       perm
gather16       OPI 001110 (category 000)                   l       1-s+l   l       perm
slideup        OPI 001110 (categories 011, 100)            l               l       perm
slidedown      OPI 001111                                  l               l       perm
slide1up       OPM 001110, OPF 001110                      l               l       perm
slide1down     OPM 001111, OPF 001111                      l               l       perm
compress       OPM 010111                                  l               l       perm
whole_move     OPI 100111 (category 011)                   5.6
=============  ==========================================  ======  ======  ======  ========

In the widening reductions (OPI 110000, 110001 and OPF 110001, 110011) the
destination and ``src[0]`` are 2 x SEW wide. Only the destination width
(section 5.4) differs from the single-width reductions.

The memory groups are listed in the following table. NF is ``vec.nf`` + 1.

=============  ==================================  ==========  ==========  ======
group          op                                  data e      index e     fields
=============  ==================================  ==========  ==========  ======
unit           mop 00, umop 00000 or 10000         w-s+l                   NF
strided        mop 10                              w-s+l                   NF
indexed        mop 01, 11                          l           w-s+l       NF
whole          mop 00, umop 01000                  5.7                     1
mask           mop 00, umop 01011                  0                       1
=============  ==================================  ==========  ==========  ======

5.3 Illegal cases
-----------------

The crack of an instruction is one fault uop (``cls`` = ``CLS_FAULT``,
``op`` = ``OP_FAULT_ILLEGAL``, every register ``RC_NONE`` with index 0,
``imm`` = 0, ``tval_sel`` = ``TVAL_ZERO``, ``crack_idx`` = 0, ``crack_cnt``
= 1, ``last`` = 1) in each of the cases below. The sequencer delivers
nothing after that uop until ``flush_all_i`` and holds the rest of the
decode group, so no uop follows the fault uop before the back end
redirects.

* ``vill`` is set, except for the whole groups.
* An EMUL exponent of the group lies outside -3 to 3 (widening and
  narrowing at LMUL 8, ext with l-k below -3 or k above s, memory EMUL).
* ext with ``s`` below k.
* NF x r(data e) exceeds 8, or the destination or store-data register plus
  NF x r(data e) exceeds 32.
* A vector operand of r(e) registers whose number is not a multiple of
  r(e) (destination, ``src[0]``, ``src[1]``, and the store data).
* whole and whole_move with a register count that is not 1, 2, 4 or 8, or
  a register number that is not a multiple of it.

Register overlap between destination and sources is not checked.

5.4 Element groups
------------------

The part count is P = max(r(d), r(a), r(b)) for the arithmetic groups and
P = max(r(data e), r(index e)) for the memory groups, with the operands a
group does not have left out. Parts are numbered p = 0 to P-1 and field f
= 0 to NF-1. Operand X with exponent e uses register

   X + f x r(e) + (p >> (log2 P - max(0, e)))

where f applies only to the data registers of memory groups. The logical
uops are ordered by f, then p. A part is partial when r(d) is less than P
and p mod (P / r(d)) is not 0, so that an earlier part has written the other
elements of its register.

For each logical uop, ``dst`` is the destination register of that part
(stores have none). ``src[0]`` and ``src[1]`` are the decoded operands with
the register offset added to vector operands; scalar operands and
``RC_NONE`` stay as decoded. ``src[2]`` is set as follows:

* stores: the store data register (``src[2]`` as decoded plus the offset),
  and ``mf_store`` = 1;
* acc groups: the destination register;
* partial parts: the destination register;
* otherwise the destination register when the old value is needed, else
  ``RC_NONE``.

The old value is needed when ``vta`` = 0, or ``vm`` = 0 with ``vma`` = 0
and the instruction is not v0d. For a mask destination the ``vta`` term is
left out.

The single-register groups (mask_logic, scalar_out, scalar_in, mset) have
P = 1. mask_logic, scalar_in and mset take ``src[2]`` by the rule above,
and scalar_out has ``src[2]`` = ``RC_NONE``. The mask group has P = 1, no
old value, and for stores the data register in ``src[2]``.

5.5 Four-source rule
--------------------

A uop may read at most three registers, and v0 counts as one when ``vm`` =
0. A logical uop whose ``src[0..2]`` are all registers and whose ``vm`` is 0
is replaced by two uops, a compute and a merge, in that order:

* compute: ``dst`` = temporary 32 + p. For acc groups ``src[2]`` is kept
  and ``vm`` is set to 1. Otherwise ``src[2]`` becomes ``RC_NONE`` and
  ``vm`` stays 0 (the compute is masked and its temporary is agnostic).
* merge: ``cls`` = ``CLS_VALU``, ``op`` = ``OP_VSEQ_MERGE`` (0x200), ``dst`` =
  the logical uop's ``dst``, ``src[0]`` = the temporary, ``src[1]`` = the
  logical uop's ``src[2]``, ``src[2]`` = ``RC_NONE``, ``vm`` = 1 for v0d
  instructions and reductions, else 0, ``imm`` as in the next table.

The merge writes the elements of its part from ``src[0]`` where ``vm`` is 1
or the element's bit of v0 is set, and from ``src[1]`` elsewhere. Elements
outside its part, and tail elements, come from ``src[1]``. Its ``imm`` gives
the part as follows.

==========  ===============================================================
imm bits    content
==========  ===============================================================
2:0         register within the destination group, g = p >> k
5:3         sub-part within that register, q = p mod 2^k
7:6         k = log2 P - max(0, d), parts per destination register 2^k
9:8         destination element width exponent (s, s+1 for widen, widen_w,
            wmacc and the widening reductions, w for unit and strided)
11:10       layout: 0 elements, 1 mask bits, 2 element 0 only (reductions)
31:12       0
==========  ===============================================================

Stores never split, because the back end issues the address part
(``src[0]``, ``src[1]``, v0) and the data part (``src[2]``) of a store
separately. The masked floating-point multiply-adds are not split by this
rule but cracked as in section 5.6. The masked integer multiply-adds (OPM
group macc and wmacc) are split by it, and their compute runs unmasked.

5.6 Masked floating-point multiply-add
--------------------------------------

The floating-point multiply-adds are OPF funct6 101000 to 101111 (vfmadd,
vfnmadd, vfmsub, vfnmsub, vfmacc, vfnmacc, vfmsac, vfnmsac, group macc) and
OPF funct6 111100 to 111111 (vfwmacc, vfwnmacc, vfwmsac, vfwnmsac, group
wmacc), in their .vv (category 001) and .vf (category 101) forms. With
``vm`` = 1 they follow section 5.4. With ``vm`` = 0 the compute must not see
the values of inactive elements, because RVV raises no floating-point flag
for them. Each part p (p = 0 to P-1, with P = r(d) from section 5.4) is
therefore cracked into five uops, in the order of the following table. The
parts follow each other in increasing p.

====  =================  =======  ==========  ==========  ==========  ==  =============
uop   op                 ``dst``  ``src[0]``  ``src[1]``  ``src[2]``  vm  ``imm``
====  =================  =======  ==========  ==========  ==========  ==  =============
5p    ``OP_VSEQ_ZERO``   32       A           none        none        0   g = ga, w = s
5p+1  ``OP_VSEQ_ZERO``   33       B           none        none        0   g = gb, w = s
5p+2  ``OP_VSEQ_ZERO``   34       D           none        none        0   g = p, w = wd
5p+3  decoded op         34       32          33          34          1   as decoded
5p+4  ``OP_VSEQ_MERGE``  D        34          D           none        0   g = p, w = wd
====  =================  =======  ==========  ==========  ==========  ==  =============

Here 32, 33 and 34 are the temporaries (``RC_VEC``, index 32, 33 and 34),
used by every part, and "none" is ``RC_NONE`` with index 0. The operands of
part p are the following.

* A is the decoded ``src[0]``: vs1 + ga for .vv, and the scalar register
  rs1 (``RC_FP``) as decoded for .vf.
* B is the decoded ``src[1]`` plus its offset, vs2 + gb.
* D is the destination register of the part, vd + p.
* ga = gb = p >> (log2 P - max(0, l)), the register of the part within a
  source group of SEW elements. For the single-width forms this is p, and for
  the widening forms at l of 0 or above it is p >> 1.
* wd is the destination element width exponent, s for vfmadd to vfnmsac and
  s+1 for the widening forms.

The zero uops and the compute have ``cls`` = ``CLS_VALU``. The merge is the
one of section 5.5 (``cls`` = ``CLS_VALU``, ``op`` = ``OP_VSEQ_MERGE``) with
the ``imm`` layout of its table, here with k = 0, q = 0 and layout 0. The
compute keeps the decoded ``cls``, ``op``, ``rm`` and every field not named
in the table. Every uop of the crack copies the decoded fields not named
here, takes ``crack_idx`` and ``crack_cnt`` by section 5.1, and the last
merge has ``last`` set.

``OP_VSEQ_ZERO`` (0x201) is a sequencer-internal operation. It writes every
element of its destination register. Element i of the register is element
g x VLEN / 2^(3+w) + i of its operand group, with the element width 8 x 2^w
given by ``imm``. The element is active when its index is below vl and its
bit of v0 is set. An active element takes element i of ``src[0]`` (or, for
a scalar ``src[0]``, the scalar value at the element width as the
instruction would read it), and every other element, tail elements
included, is written with +0. The ``imm`` of a zero uop is given in the
following table.

==========  ==============================================================
imm bits    content
==========  ==============================================================
2:0         register within the operand group, g
7:3         0
9:8         element width exponent, w
31:10       0
==========  ==============================================================

The compute therefore reads +0 for every operand of an inactive element,
and 0 x 0 + 0 is exact and raises no flag, whatever the sign of the
operation. No uop reads more than three registers: a zero uop reads its
source and v0, the compute reads three temporaries with ``vm`` = 1, and the
merge reads temporary 34, D and v0. The crack has 5 x P uops, with P = r(l)
(1 for fractional LMUL) for the single-width forms and P = r(l+1) for the
widening forms, as given in the following table (l = -3 to 3). The
illegal cases of section 5.3 apply unchanged and give one fault uop, so a
widening form at LMUL 8 gives one uop.

======================  =====  =====  =====  =====  =====  =====  =====
form                    1/8    1/4    1/2    1      2      4      8
======================  =====  =====  =====  =====  =====  =====  =====
single width, vm = 0    5      5      5      5      10     20     40
widening, vm = 0        5      5      5      10     20     40     1
======================  =====  =====  =====  =====  =====  =====  =====

A crack of 40 uops has ``crack_cnt`` = 0 by section 5.1, and ``crack_idx``
runs 0 to 31 and then 0 to 7.

5.7 Whole registers
-------------------

whole_move (vmv<nr>r.v, nr = ``imm[2:0]`` + 1) and whole loads and stores
(nr = NF) do not depend on the vtype. Uop p (p = 0 to nr-1) has ``dst`` =
vd + p (loads, moves), ``src[0]`` = rs1 (loads, stores) or ``RC_NONE``
(moves), ``src[1]`` = vs2 + p (moves) or ``RC_NONE``, ``src[2]`` = vs3 + p
(stores, with ``mf_store`` = 1) or ``RC_NONE``, and ``vm`` = 1.

5.8 Reductions
--------------

A red instruction with L = r(l) is a chain of L logical uops. Uop j has
``src[0]`` = vs1 for j = 0 and temporary 32 otherwise, ``src[1]`` = vs2 + j,
``vm`` as decoded, and ``dst`` = temporary 32 except for the last, whose
``dst`` is vd and whose ``src[2]`` is vd when ``vta`` = 0. Every other uop
has ``src[2]`` = ``RC_NONE``. The last uop is split by section 5.5 when it
reads four registers (merge layout 2, g = q = k = 0).

5.9 Permutations
----------------

The perm groups produce, for each destination part p, a chain into
temporary 32 + p followed by a merge into the destination. P = r(l) except
for gather16, where P = max(r(l), r(1-s+l)). The chain reads source
registers vs2 + j for the values of j below, in increasing order.

==========  ===============================  ======================  ======================
group       j                                ``src[0]``              ``src[2]`` of first
==========  ===============================  ======================  ======================
gather      0 to L-1                         vs1 + p, rs1 or none    ``RC_NONE``
gather16    0 to L-1                         vs1 + index register    ``RC_NONE``
slideup     0 to p                           rs1 or none             vd + p
slidedown   p to L-1                         rs1 or none             ``RC_NONE``
slide1up    max(0, p-1) to p                 rs1                     ``RC_NONE``
slide1down  p to min(L-1, p+1)               rs1                     ``RC_NONE``
compress    p to L-1                         vs1                     ``RC_NONE``
==========  ===============================  ======================  ======================

Here L = r(l). Every chain uop has ``dst`` = temporary 32 + p, ``src[1]`` =
vs2 + j, ``vm`` = 1, and ``src[2]`` = the temporary for every uop but the
first. The merge is as in section 5.5 with ``src[1]`` = the destination
register when the part is partial or the old value is needed, else
``RC_NONE``, and ``vm`` as decoded (1 for compress). For gather16 the
destination register of part p is vd + (p >> (log2 P - max(0, l))) and the
index register is vs1 + (p >> (log2 P - max(0, 1-s+l))).

5.10 Counts
-----------

The uop counts of the common cases follow from the rules above and are
given in the following table, with L = r(l) and 1 for fractional LMUL.

====================================  ========  =========  =========  =========
case                                  L = 1     L = 2      L = 4      L = 8
====================================  ========  =========  =========  =========
plain, unmasked or old not needed     1         2          4          8
plain .vv or .vx, masked, old needed  2         4          8          16
integer macc, masked                  2         4          8          16
floating-point macc, masked           5         10         20         40
floating-point wmacc, masked          10        20         40         illegal
widen                                 2         4          8          illegal
narrow                                2         4          8          illegal
cmp, unmasked                         1         2          4          8
red, unmasked                         1         2          4          8
gather                                2         6          20         72
slideup, slidedown, compress          2         5          14         44
slide1up, slide1down                  2         5          11         23
====================================  ========  =========  =========  =========

For widen and narrow the fractional case with l = -1 or below gives 1. A
unit-stride segment load with NF fields and data exponent e gives NF x
r(e) uops, doubled where section 5.5 splits them.

6 Timing
========

``make synth-unit UNIT=flu_sequencer`` (ASAP7 slow corner, 2.5 ns, every
input at 0.5 ns) gives 15,790 cells and a worst setup slack of +50.4 ps.
The worst paths are given in the following table.

============================================================  ============
path                                                          slack (ps)
============================================================  ============
``u_vtype.current_q`` through the head step to ``stage1_q``   +50.4
``u_crack.desc_q`` to ``stage1_q``                            +54.1
``u_crack.desc_q`` to ``u_crack.state_q``                     +60.6
``u_vtype.current_q`` to ``u_crack.desc_q``                   +62.1
``dec_i`` to ``dec_ready_o``                                  +383.9
============================================================  ============

The head step adds a path from ``dec_i`` through the descriptor of the
head slot to ``stage1_q`` beside the one to ``u_crack.desc_q``, and the
engine's output stays the last choice in front of ``stage1_q``. With
``dec_i`` and ``dec_valid_i`` at 1.5 ns, the path through the head step
gave -156.5 ps, at the ``last`` flag of the first uop, and the one to
``u_crack.desc_q`` -91.3 ps. The RTL without the head step gave -146.0 ps
to ``u_crack.desc_q`` in the same setting.

In ``make synth`` of the whole block, ``dec_i`` comes through fusion late
in the cycle. The path from the decode stage register to
``u_crack.desc_q`` gave -511.8 ps, against -833.6 ps before the descriptor
select by the first stopping slot and the checks for every group size, and
the clock is still missed there. In the same run the clock is missed by
1,349.6 ps on a path of the stack tracker, and synthesis relaxes every path
once one misses by far, so the figure is not all real. The whole-block
figures also move with changes elsewhere in the design: the path from the
aligner to the early redirect record of decode gave -132.4 ps and
-297.4 ps in two runs with the same aligner and decode RTL.

7 Interface
===========

The ports of ``flu_sequencer`` are listed in the following table.

=========================  ====  ===========================================
port                       dir   function
=========================  ====  ===========================================
clk_i                      in    clock
rst_ni                     in    asynchronous reset, active low
dec_valid_i                in    decode slots, contiguous from slot 0
dec_i                      in    decoded uops
dec_ready_o                out   whole group consumed
uq_valid_o                 out   delivered slots, contiguous from slot 0
uq_o                       out   delivered uops
uq_sp_o                    out   the slot holds the first uop of a ROM or
                                 vector instruction that names sp
uq_ready_i                 in    the queue can take eight uops
flush_all_i                in    back-end redirect or legacy-path flush
restore_valid_i            in    restore with the flush
restore_vstate_i           in    restored vtype state
restore_sp_delta_i         in    restored stack delta
restore_ftq_i              in    FTQ entry of the redirecting instruction,
                                 or the resumed entry at a path switch
restore_switch_i           in    the restore comes from a path switch
vtype_return_valid_i       in    vtype of a vsetvl, pulse
vtype_return_tag_i         in    tag of that vsetvl
vtype_return_i             in    returned vtype
retire_valid_i             in    retire transfer, pulse
retire_ftq_i               in    youngest retired FTQ entry
uc_vstate_i                in    vtype state tracked by the merge
uc_use_valid_i             in    a uop-cache delivery carried a tag unknown,
                                 pulse in the cycle after the beat
uc_use_tag_i               in    that tag
uc_use_ftq_i               in    youngest FTQ entry of the beat that
                                 carried it
seq_ckpt_valid_o           out   FTQ-entry start, pulse
seq_ckpt_ftq_o             out   its FTQ pointer
seq_ckpt_vstate_o          out   vtype state before it
seq_ckpt_sp_delta_o        out   stack delta before it
uops_rom_o                 out   ROM uops taken by the queue this cycle
=========================  ====  ===========================================

8 Uop queue
===========

8.1 Operation
-------------

``flu_uop_queue`` holds 128 uops in flops, in eight banks of 16 by the low
three bits of the position, so the eight uops written in one cycle and the
six read in one cycle always fall in different banks. ``uq_ready_o`` is high
when at least eight entries are free and the block is out of reset, and a
write takes every valid slot. The output register holds one rename group
of up to six uops, contiguous from slot 0, and is loaded whenever it is
empty or ``rename_ready_i`` is high. It takes the oldest stored uops and
then, in the same cycle, the uops being written, so a uop written into an
empty queue in cycle 8 is valid at rename in cycle 9. ``flush_all_i`` drops
every stored uop, the output group and the write of that cycle.

8.2 PC and prediction rebuild
-----------------------------

The FTQ entry of each uop loaded into the output register is read through
``out_info_ptr_o`` and ``out_info_i`` in the same cycle. Because an offset is
never below -16 parcels, the pc needs no add. The window and the offset's low
bits are registered with the sign of the offset, and the window before the
entry is selected for a negative offset after the output register, so
``rename_uop_o.pc`` passes through a decrement and a select. The fields of
the rename form are given in the following table.

============  ==============================================================
field         value
============  ==============================================================
pc            {window, 5'b0} + 2 x ``offset`` (offset -1 reaches the previous
              window), zero-extended to 64 bits under Bare and sign-extended
              from bit 47 otherwise
pred_taken    set when ``last`` and the entry's ``taken`` are set and the
              last parcel of the instruction equals ``end_parcel``. The last
              parcel is ``offset2`` + ``len32_2`` for a fused uop and
              ``offset`` + ``len32`` otherwise, modulo 16.
pred_target   entry ``target``, extended as the pc
vstate        from the queue entry
sp_delta      from the queue entry
============  ==============================================================

8.3 Events
----------

The event outputs are registered and refer to the previous cycle. They are
listed in the following table.

========================  ==================================================
output                    count
========================  ==================================================
uops_decoder_o            uops without ``from_rom`` taken by rename
uops_rom_o                uops with ``from_rom`` taken by rename
uops_uop_cache_o          0 (the uop-cache path is not connected)
uops_loop_o               0 (the loop buffer is not built)
rename_empty_slots_o      6 minus the valid slots, in cycles with
                          ``rename_ready_i`` high, else 0
========================  ==================================================
