.. ============================================================================
.. uop.rst
.. Uop format and instruction decode table
.. ============================================================================

=========================
Uop format and decode
=========================

1 Design
========

Every instruction of RV64GC and V that leaves the decoders is one uop of type
``uop_t`` (package ``flu_pkg``), wrapped in ``dec_uop_t`` for the sequencer.
A compressed instruction decodes exactly as its 32-bit expansion, with
``len32`` cleared. An encoding that is not listed here as legal becomes a
fault uop. The decoders never look at privilege, ``mstatus`` or ``vtype``, so
legality that depends on machine state (CSR existence and access, FS and VS
off, register-group alignment) is left to the back end (doc/interface.rst,
section 4.12).

The tables below name instruction fields as in the RISC-V Instruction Set
Manual: ``rd`` = inst[11:7], ``rs1`` = inst[19:15], ``rs2`` = inst[24:20],
``rs3`` = inst[31:27], ``funct3`` = inst[14:12], ``funct7`` = inst[31:25],
``funct6`` = inst[31:26], ``vm`` = inst[25]. The immediates I, S, B, U and J
are the standard ones, sign-extended to 32 bits (U is already shifted left
by 12).

2 Uop fields
============

The decoders set every field of ``uop_t`` as in the following table. A field
that a later stage fills (fusion, cracking) leaves the decoders with the
value shown.

=============  =====  ============================================================
field          bits   value from the decoders
=============  =====  ============================================================
cls            4      uop class, per instruction group below
op             10     operation code, per instruction group below
rm             3      funct3 for OP-FP and the fused multiply-add opcodes, else 0
dst            8      destination register, see section 3
src[0]         8      first source (rs1), see section 3
src[1]         8      second source (rs2), see section 3
src[2]         8      third source (rs3, old vector destination or store data)
imm            32     immediate or control field, per instruction group below
offset         5      parcel offset of the instruction in its entry's window
offset2        5      0
len32          1      1 for a 32-bit instruction, 0 for a compressed one
len32_2        1      0
fuse           3      FUSE_NONE
mf_store       1      1 for CLS_STORE, else 0
cf             3      control-transfer type, section 5
crack_idx      5      0
crack_cnt      5      1
vec.vm         1      vm for CLS_VALU and CLS_VMEM, else 0
vec.nf         3      nf (inst[31:29]) for CLS_VMEM, else 0
vec.eew        3      width field (inst[14:12]) for CLS_VMEM, else 0
last           1      1
tval_sel       2      TVAL_ZERO, except for fault uops (section 12)
=============  =====  ============================================================

``dec_uop_t`` adds the fields below to each uop.

==========  ==================================================================
field       value
==========  ==================================================================
ftq         FTQ pointer of the instruction's entry
entry_end   the instruction ends its FTQ entry (from the aligner, or set on
            the instruction that issues an early redirect)
rom         CSR access, ecall, ebreak, mret, sret, wfi, fence.i, sfence.vma
vec_crack   every CLS_VALU and CLS_VMEM uop
vset        every CLS_VSET uop
crack       crack class (``crack_class_t``, doc/sequencer.rst, section
            Design) for uops with ``rom``, ``vec_crack`` or ``vset`` set,
            else 0
==========  ==================================================================

The named operation codes of ``flu_pkg`` have the values below, and each is
read together with ``cls``.

===================  =====================  =====
cls                  op                     value
===================  =====================  =====
CLS_ALU              OP_ADD                 0x000
CLS_ALU              OP_SUB                 0x001
CLS_ALU              OP_SLL                 0x002
CLS_ALU              OP_SLT                 0x003
CLS_ALU              OP_SLTU                0x004
CLS_ALU              OP_XOR                 0x005
CLS_ALU              OP_SRL                 0x006
CLS_ALU              OP_SRA                 0x007
CLS_ALU              OP_OR                  0x008
CLS_ALU              OP_AND                 0x009
CLS_ALU              OP_ADDW                0x00A
CLS_ALU              OP_SUBW                0x00B
CLS_ALU              OP_SLLW                0x00C
CLS_ALU              OP_SRLW                0x00D
CLS_ALU              OP_SRAW                0x00E
CLS_ALU              OP_LUI                 0x00F
CLS_ALU              OP_AUIPC               0x010
CLS_ALU              OP_LI                  0x011
CLS_ALU              OP_SHIFT_EXT           0x012
CLS_ALU              OP_SHIFT_ADD           0x013
CLS_ALU              OP_SP_SYNC             0x014
CLS_ALU              OP_SP_ADJUST           0x015
CLS_MUL, CLS_DIV     OP_MULDIV_WORD         0x008
CLS_JUMP             OP_JAL                 0x000
CLS_JUMP             OP_JALR                0x001
CLS_JUMP             OP_AUIPC_JALR          0x002
CLS_LOAD, CLS_STORE  OP_MEM_FP              0x008
CLS_LOAD, CLS_STORE  OP_MEM_PCREL           0x010
CLS_LOAD, CLS_STORE  OP_MEM_INDEXED         0x020
CLS_FPU              OP_FMA                 0x080
CLS_FPU              OP_FMV_X               0x100
CLS_VSET             OP_VSETVLI             0x000
CLS_VSET             OP_VSETIVLI            0x001
CLS_VSET             OP_VSETVL              0x002
CLS_SYSTEM           OP_CSRRW               0x001
CLS_SYSTEM           OP_CSRRS               0x002
CLS_SYSTEM           OP_CSRRC               0x003
CLS_SYSTEM           OP_CSRRWI              0x005
CLS_SYSTEM           OP_CSRRSI              0x006
CLS_SYSTEM           OP_CSRRCI              0x007
CLS_SYSTEM           OP_ECALL               0x008
CLS_SYSTEM           OP_EBREAK              0x009
CLS_SYSTEM           OP_MRET                0x00A
CLS_SYSTEM           OP_SRET                0x00B
CLS_SYSTEM           OP_WFI                 0x00C
CLS_SYSTEM           OP_FENCE_I             0x00D
CLS_SYSTEM           OP_SFENCE_VMA          0x00E
CLS_SYSTEM           OP_FENCE               0x00F
CLS_SYSTEM           OP_DRAIN               0x010
CLS_FAULT            OP_FAULT_FETCH_ACCESS  0x001
CLS_FAULT            OP_FAULT_ILLEGAL       0x002
CLS_FAULT            OP_FAULT_FETCH_PAGE    0x00C
===================  =====================  =====

3 Operand rules
===============

A register operand is a class and a 6-bit index. An integer register
x1 to x31 is ``RC_INT`` with its number, and x0, as a source or a
destination, is ``RC_NONE``. Floating-point and vector registers are always
``RC_FP`` and ``RC_VEC`` with their number, f0 and v0 included. An operand
that the instruction does not have is ``RC_NONE``. Every ``RC_NONE``
operand has index 0, and the decoders never set index bit 5.

A source of ``RC_NONE`` reads zero. In ``CLS_ALU`` alone, ``src[1]`` of
``RC_NONE`` reads the immediate instead. Register-register ALU uops carry
``imm`` = 0, so an x0 in ``rs2`` still reads zero. In every other class the
immediate is an address offset, a branch offset or a control field and is
never read as an operand.

4 Integer computation
=====================

Register-immediate instructions (OP-IMM and OP-IMM-32) are ``CLS_ALU`` with
``dst`` = rd, ``src[0]`` = rs1, ``src[1]`` = none and the immediate below.

==========  =========  =================================================
inst        op         imm
==========  =========  =================================================
addi        OP_ADD     I
slti        OP_SLT     I
sltiu       OP_SLTU    I
xori        OP_XOR     I
ori         OP_OR      I
andi        OP_AND     I
slli        OP_SLL     inst[25:20] zero-extended
srli        OP_SRL     inst[25:20] zero-extended
srai        OP_SRA     inst[25:20] zero-extended
addiw       OP_ADDW    I
slliw       OP_SLLW    inst[24:20] zero-extended
srliw       OP_SRLW    inst[24:20] zero-extended
sraiw       OP_SRAW    inst[24:20] zero-extended
==========  =========  =================================================

slli and srli need inst[31:26] = 000000 and srai needs 010000. slliw and
srliw need inst[31:25] = 0000000 and sraiw needs 0100000. OP-IMM-32 with
funct3 other than 000, 001 and 101 is illegal.

lui and auipc are ``CLS_ALU`` with ``op`` = ``OP_LUI`` and ``OP_AUIPC``,
``dst`` = rd, no sources and ``imm`` = U.

Register-register instructions (OP and OP-32) have ``dst`` = rd,
``src[0]`` = rs1, ``src[1]`` = rs2 and ``imm`` = 0. The legal funct7 and
funct3 pairs and their codes are listed below. Every other pair is illegal.

=========  =======  ========  =========  =================================
opcode     funct7   funct3    cls        op
=========  =======  ========  =========  =================================
OP         0000000  000..111  CLS_ALU    OP_ADD, OP_SLL, OP_SLT, OP_SLTU,
                                         OP_XOR, OP_SRL, OP_OR, OP_AND
OP         0100000  000       CLS_ALU    OP_SUB
OP         0100000  101       CLS_ALU    OP_SRA
OP         0000001  000..011  CLS_MUL    funct3 (mul, mulh, mulhsu, mulhu)
OP         0000001  100..111  CLS_DIV    funct3 (div, divu, rem, remu)
OP-32      0000000  000       CLS_ALU    OP_ADDW
OP-32      0000000  001       CLS_ALU    OP_SLLW
OP-32      0000000  101       CLS_ALU    OP_SRLW
OP-32      0100000  000       CLS_ALU    OP_SUBW
OP-32      0100000  101       CLS_ALU    OP_SRAW
OP-32      0000001  000       CLS_MUL    OP_MULDIV_WORD + 0 (mulw)
OP-32      0000001  100..111  CLS_DIV    OP_MULDIV_WORD + funct3
=========  =======  ========  =========  =================================

5 Control transfers
===================

Branches and jumps are listed in the next table. ``imm`` is the B, J or I
immediate. Branches with funct3 010 or 011 and jalr with funct3 other than
000 are illegal.

=======  ==========  ===============  =====  ======  ======  ============
inst     cls         op               dst    src[0]  src[1]  cf
=======  ==========  ===============  =====  ======  ======  ============
beq ..   CLS_BRANCH  funct3           none   rs1     rs2     CF_BRANCH
jal      CLS_JUMP    OP_JAL           rd     none    none    see below
jalr     CLS_JUMP    OP_JALR          rd     rs1     none    see below
=======  ==========  ===============  =====  ======  ======  ============

The control-transfer type follows the return-address hints of the
unprivileged manual, with x1 and x5 as link registers.

=====================================================  ============
condition                                              cf
=====================================================  ============
jal, rd is x1 or x5                                    CF_CALL
jal, any other rd                                      CF_JUMP
jalr, rd is x1 or x5                                   CF_IND_CALL
jalr, rd is x0 and rs1 is x1 or x5                     CF_RET
jalr, any other case                                   CF_IND
=====================================================  ============

Note that a jalr whose rd and rs1 are different link registers is reported
as CF_IND_CALL (push only), because the type has no pop-and-push form.

6 Memory access
===============

Loads are ``CLS_LOAD`` with ``dst`` = rd, ``src[0]`` = rs1 and ``imm`` = I.
Stores are ``CLS_STORE`` with ``src[0]`` = rs1, ``src[1]`` = rs2 (the data),
no destination, ``imm`` = S and ``mf_store`` = 1. A store is one uop, which
the back end splits into address and data at dispatch.

=========  ========  ===============================  ==============
opcode     funct3    op                               registers
=========  ========  ===============================  ==============
LOAD       000..110  funct3 (lb .. lwu)               rd integer
STORE      000..011  funct3 (sb .. sd)                rs2 integer
LOAD-FP    010, 011  OP_MEM_FP + funct3 (flw, fld)    rd ``RC_FP``
STORE-FP   010, 011  OP_MEM_FP + funct3 (fsw, fsd)    rs2 ``RC_FP``
=========  ========  ===============================  ==============

LOAD with funct3 111 and STORE with funct3 100 to 111 are illegal. LOAD-FP
and STORE-FP with width 001 or 100 are illegal, and widths 000, 101, 110
and 111 are vector accesses (section 9.3).

Atomics (AMO opcode, funct3 010 or 011) are ``CLS_AMO`` with ``op`` =
{aq, rl, funct5, funct3} (``op[9]`` = aq = inst[26], ``op[8]`` = rl =
inst[25], ``op[7:3]`` = funct5 = inst[31:27], ``op[2:0]`` = funct3),
``dst`` = rd, ``src[0]`` = rs1, ``src[1]`` = rs2, ``imm`` = 0 and
``mf_store`` = 0. The legal funct5 values are 00010 (lr, which also needs
rs2 = 0), 00011 (sc), 00001, 00000, 00100, 01100, 01000, 10000, 10100,
11000 and 11100. Any other funct5 or funct3 is illegal.

7 System and fences
===================

The system instructions are ``CLS_SYSTEM``. The table gives the match, the
code and whether the sequencer ROM expands the uop.

================  ===================================  ==============  ===
inst              match                                op              rom
================  ===================================  ==============  ===
ecall             inst = 0x00000073                    OP_ECALL        1
ebreak            inst = 0x00100073                    OP_EBREAK       1
sret              inst = 0x10200073                    OP_SRET         1
mret              inst = 0x30200073                    OP_MRET         1
wfi               inst = 0x10500073                    OP_WFI          1
sfence.vma        SYSTEM, funct7 0001001, funct3 000,  OP_SFENCE_VMA   1
                  rd = 0
csrrw .. csrrci   SYSTEM, funct3 001, 010, 011, 101,   funct3          1
                  110, 111
fence             MISC-MEM, funct3 000                 OP_FENCE        0
fence.i           MISC-MEM, funct3 001                 OP_FENCE_I      1
================  ===================================  ==============  ===

The operands of these uops are as follows.

* CSR access: ``dst`` = rd, ``imm`` = {15'b0, inst[19:15], inst[31:20]}
  (CSR number in imm[11:0], rs1 field or zimm in imm[16:12]), ``src[0]`` =
  rs1 for csrrw, csrrs and csrrc and none for the immediate forms.
* sfence.vma: ``src[0]`` = rs1, ``src[1]`` = rs2, ``imm`` = 0.
* fence: ``imm`` = {20'b0, inst[31:20]} (fm, pred, succ), no registers. The
  rd and rs1 fields are ignored, and every fm value is accepted.
* fence.i: no registers, ``imm`` = 0. The imm, rs1 and rd fields are
  ignored.
* ecall, ebreak, mret, sret, wfi: no registers, ``imm`` = 0.

Every other SYSTEM or MISC-MEM encoding is illegal (funct3 100 included).

8 Floating point
================

8.1 OP-FP
---------

OP-FP uops are ``CLS_FPU``, or ``CLS_FDIV`` for fdiv and fsqrt, with ``op``
= funct7 (funct5 and fmt), ``rm`` = funct3 and ``imm`` = {27'b0, rs2 field}.
The fmt field must be 00 (S) or 01 (D). Instructions with a rounding mode
are illegal when funct3 is 101 or 110. The table lists the funct5 values,
their extra conditions and the operand classes.

======  ================  ==================================  ====  ======  ======
funct5  inst              condition                           dst   src[0]  src[1]
======  ================  ==================================  ====  ======  ======
00000   fadd              rounding mode                       FP    FP      FP
00001   fsub              rounding mode                       FP    FP      FP
00010   fmul              rounding mode                       FP    FP      FP
00011   fdiv              rounding mode, ``CLS_FDIV``         FP    FP      FP
01011   fsqrt             rs2 = 0, rounding mode, CLS_FDIV    FP    FP      none
00100   fsgnj, n, x       funct3 000, 001, 010                FP    FP      FP
00101   fmin, fmax        funct3 000, 001                     FP    FP      FP
01000   fcvt.s.d          fmt 00 with rs2 = 1, fmt 01 with    FP    FP      none
        fcvt.d.s          rs2 = 0, rounding mode
10100   fle, flt, feq     funct3 000, 001, 010                INT   FP      FP
11000   fcvt.w .. .lu     rs2 000xx, rounding mode            INT   FP      none
11010   fcvt.s.w ..       rs2 000xx, rounding mode            FP    INT     none
11100   fmv.x.w, fmv.x.d  rs2 = 0, funct3 000                 INT   FP      none
11100   fclass            rs2 = 0, funct3 001                 INT   FP      none
11110   fmv.w.x, fmv.d.x  rs2 = 0, funct3 000                 FP    INT     none
======  ================  ==================================  ====  ======  ======

fmv.x.w and fmv.x.d use ``op`` = ``OP_FMV_X`` + funct7 (0x170 and 0x171).
An integer destination or source of x0 is ``RC_NONE`` as usual. Every other
funct5 is illegal.

8.2 Fused multiply-add
----------------------

fmadd, fmsub, fnmsub and fnmadd are ``CLS_FPU`` with ``op`` = ``OP_FMA`` +
{opcode[3:2], fmt} (0x080 to 0x08D), ``rm`` = funct3, ``dst`` = rd,
``src[0..2]`` = rs1, rs2, rs3 (all ``RC_FP``) and ``imm`` = {27'b0, rs2
field}. fmt must be 00 or 01 and the rounding mode must not be 101 or 110.

8.3 Floating-point memory
-------------------------

flw, fld, fsw and fsd follow section 6, with ``rm`` = 0.

9 Vector
========

9.1 Configuration
-----------------

OP-V with funct3 111 sets the vector configuration. These uops are
``CLS_VSET`` with ``vset`` = 1.

============  ================  ============  ======  ======  ============================
inst          match             op            dst     src[0]  imm
============  ================  ============  ======  ======  ============================
vsetvli       inst[31] = 0      OP_VSETVLI    rd      rs1     {21'b0, inst[30:20]}
vsetivli      inst[31:30] = 11  OP_VSETIVLI   rd      none    {17'b0, inst[19:15],
                                                              inst[29:20]}
vsetvl        inst[31:25] =     OP_VSETVL     rd      rs1     0
              1000000
============  ================  ============  ======  ======  ============================

vsetvl also has ``src[1]`` = rs2. An inst[31:30] = 10 encoding with any
other inst[29:25] is illegal. The rd = x0 and rs1 = x0 cases of vsetvli
stay visible as ``RC_NONE`` operands.

9.2 Arithmetic
--------------

OP-V with funct3 000 to 110 is ``CLS_VALU`` with ``op`` = {funct3,
funct6} (``op[8:6]`` = funct3, ``op[5:0]`` = funct6, ``op[9]`` = 0),
``rm`` = 0, ``vec.vm`` = vm and ``vec_crack`` = 1. The operands depend on
funct3 as below.

======  ========  =================  ==========  ======================================
funct3  category  src[0]             src[1]      imm
======  ========  =================  ==========  ======================================
000     OPIVV     vs1 ``RC_VEC``     vs2         {27'b0, inst[19:15]}
001     OPFVV     vs1 ``RC_VEC``     vs2         {27'b0, inst[19:15]}
010     OPMVV     vs1 ``RC_VEC``     vs2         {27'b0, inst[19:15]}
011     OPIVI     none               vs2         inst[19:15] sign- or zero-extended
100     OPIVX     rs1 ``RC_INT``     vs2         {27'b0, inst[19:15]}
101     OPFVF     rs1 ``RC_FP``      vs2         {27'b0, inst[19:15]}
110     OPMVX     rs1 ``RC_INT``     vs2         {27'b0, inst[19:15]}
======  ========  =================  ==========  ======================================

The destination is vd (``RC_VEC``) and ``src[2]`` is the old vd
(``RC_VEC``, same index). The exceptions are these:

* vmv.x.s, vcpop.m and vfirst.m (OPMVV funct6 010000) write rd
  (``RC_INT``, x0 as ``RC_NONE``) and vfmv.f.s (OPFVV funct6 010000) writes
  rd (``RC_FP``). Their ``src[2]`` is none.
* Where the vs1 field selects the operation (OPMVV funct6 010000, 010010,
  010100 and OPFVV funct6 010000, 010010, 010011), ``src[0]`` is none. The
  field stays in imm[4:0].
* vmv.v.v, vmv.v.x, vmv.v.i and vfmv.v.f (funct6 010111 with vm = 1),
  vmv.s.x (OPMVX 010000), vfmv.s.f (OPFVF 010000) and vid.v have ``src[1]``
  none.

OPIVI zero-extends the 5-bit field for funct6 001100, 001110, 001111,
100101, 100111 and 101000 to 101111 (vrgather, vslideup, vslidedown, the
shifts, the clips and vmv<nr>r) and sign-extends it for every other funct6.

The legal funct6 values of each category are given in the next table, as
the set of categories in which each value is legal (V = vector-vector,
X = vector-scalar, I = vector-immediate, F = vector-float). Every other
combination is illegal.

======  ======  ======  ======  ======  ======  ======  ======  ======
funct6  OPI     OPM     OPF     \       funct6  OPI     OPM     OPF
======  ======  ======  ======  ======  ======  ======  ======  ======
000000  V X I   V       V F             100000  V X I   V X     V F
000001          V       V               100001  V X I   V X     F
000010  V X     V       V F             100010  V X     V X
000011  X I     V       V               100011  V X     V X
000100  V X     V       V F             100100          V X     V F
000101  V X     V       V               100101  V X I   V X
000110  V X     V       V F             100110          V X
000111  V X     V       V               100111  V X I   V X     F
001000          V X     V F             101000  V X I           V F
001001  V X I   V X     V F             101001  V X I   V X     V F
001010  V X I   V X     V F             101010  V X I           V F
001011  V X I   V X                     101011  V X I   V X     V F
001100  V X I                           101100  V X I           V F
001101                                  101101  V X I   V X     V F
001110  V X I   X       F               101110  V X I           V F
001111  X I     X       F               101111  V X I   V X     V F
010000  V X I   V X     V F             110000  V       V X     V F
010001  V X I                           110001  V       V X     V
010010  V X     V       V               110010          V X     V F
010011  V X             V               110011          V X     V
010100          V                       110100          V X     V F
010101                                  110101          V X
010110                                  110110          V X     V F
010111  V X I   V       F               110111          V X
011000  V X I   V       V F             111000          V X     V F
011001  V X I   V       V F             111001
011010  V X     V                       111010          V X
011011  V X     V       V F             111011          V X
011100  V X I   V       V F             111100          V X     V F
011101  V X I   V       F               111101          V X     V F
011110  X I     V                       111110          X       V F
011111  X I     V       F               111111          V X     V F
======  ======  ======  ======  ======  ======  ======  ======  ======

In the OPI column, 001110 V is vrgatherei16 and X, I are vslideup. The
following encodings within those sets are also illegal:

* vadc and vsbc (OPI 010000 and 010010) with vm = 1.
* funct6 010111 (OPI and OPFVF) with vm = 1 and vs2 not 0.
* OPIVI 100111 (vmv<nr>r) with vm = 0 or inst[19:15] not 0, 1, 3 or 7.
* OPMVV 011000 to 011111 (mask logical) and 010111 (vcompress) with vm = 0.
* OPMVV 010000 with vs1 other than 00000, 10000, 10001, and vs1 = 00000
  (vmv.x.s) with vm = 0.
* OPMVX 010000 (vmv.s.x) and OPFVF 010000 (vfmv.s.f) with vm = 0 or vs2
  not 0.
* OPMVV 010010 with vs1 outside 00010 to 00111.
* OPMVV 010100 with vs1 other than 00001, 00010, 00011, 10000, 10001, and
  vs1 = 10001 (vid.v) with vs2 not 0.
* OPFVV 010000 with vs1 not 00000 or vm = 0.
* OPFVV 010010 with vs1 in 00100, 00101, 01101 or 11000 to 11111.
* OPFVV 010011 with vs1 other than 00000, 00100, 00101, 10000.

9.3 Memory
----------

LOAD-FP and STORE-FP with width 000, 101, 110 or 111 are ``CLS_VMEM`` with
``vec_crack`` = 1, ``op`` = {store, mop, umop} (``op[7]`` = 1 for a store,
``op[6:5]`` = mop = inst[27:26], ``op[4:0]`` = inst[24:20] when mop = 00,
else 0), ``vec.vm`` = vm, ``vec.nf`` = inst[31:29], ``vec.eew`` =
inst[14:12], ``imm`` = 0, ``rm`` = 0 and ``mf_store`` = 0. The operands are
listed below.

=======  =============  ==============  ===========================================  ================
access   dst            src[0]          src[1]                                       src[2]
=======  =============  ==============  ===========================================  ================
load     vd ``RC_VEC``  rs1 ``RC_INT``  rs2 ``RC_INT`` (mop 10), vs2 ``RC_VEC``      vd
                                        (mop 01, 11), none (mop 00)
store    none           rs1 ``RC_INT``  as for a load                                vs3 = inst[11:7]
=======  =============  ==============  ===========================================  ================

inst[28] (mew) must be 0. With mop = 00 the legal umop values are 00000
(unit stride), 01000 (whole register, which needs vm = 1, nf in 0, 1, 3, 7,
and width 000 for a store), 01011 (mask, which needs vm = 1, nf = 0 and
width 000) and, for loads only, 10000 (fault-only-first). Every other umop
is illegal.

10 Compressed instructions
==========================

A 16-bit instruction is expanded to the 32-bit instruction named in the
RISC-V C extension for RV64 and then decoded as above, with ``len32`` = 0.
The rd', rs1' and rs2' fields name x8 to x15. HINT code points are legal
and decode as their expansion. The table lists each form and the code
points that are illegal.

=========  ======  ============  =================================  =============================
quadrant   funct3  inst          expansion                          illegal when
=========  ======  ============  =================================  =============================
00         000     c.addi4spn    addi rd', x2, nzuimm               nzuimm = 0 (also 0x0000)
00         001     c.fld         fld rd', off(rs1')
00         010     c.lw          lw rd', off(rs1')
00         011     c.ld          ld rd', off(rs1')
00         100     reserved                                         always
00         101     c.fsd         fsd rs2', off(rs1')
00         110     c.sw          sw rs2', off(rs1')
00         111     c.sd          sd rs2', off(rs1')
01         000     c.addi, nop   addi rd, rd, imm
01         001     c.addiw       addiw rd, rd, imm                  rd = 0
01         010     c.li          addi rd, x0, imm
01         011     c.addi16sp    addi x2, x2, nzimm (rd = 2)        nzimm = 0
01         011     c.lui         lui rd, nzimm (rd not 2)           nzimm = 0
01         100     c.srli        srli rd', rd', shamt
01         100     c.srai        srai rd', rd', shamt
01         100     c.andi        andi rd', rd', imm
01         100     c.sub .. and  sub, xor, or, and rd', rd', rs2'
01         100     c.subw, addw  subw, addw rd', rd', rs2'          inst[12] = 1 and inst[6] = 1
01         101     c.j           jal x0, off
01         110     c.beqz        beq rs1', x0, off
01         111     c.bnez        bne rs1', x0, off
10         000     c.slli        slli rd, rd, shamt
10         001     c.fldsp       fld rd, off(x2)
10         010     c.lwsp        lw rd, off(x2)                     rd = 0
10         011     c.ldsp        ld rd, off(x2)                     rd = 0
10         100     c.jr          jalr x0, 0(rs1)                    rs1 = 0
10         100     c.mv          add rd, x0, rs2
10         100     c.ebreak      ebreak
10         100     c.jalr        jalr x1, 0(rs1)
10         100     c.add         add rd, rd, rs2
10         101     c.fsdsp       fsd rs2, off(x2)
10         110     c.swsp        sw rs2, off(x2)
10         111     c.sdsp        sd rs2, off(x2)
=========  ======  ============  =================================  =============================

The shift amount of c.slli, c.srli and c.srai is {inst[12], inst[6:2]}, and a
shift amount of 0 is a HINT and legal. c.lui with rd = 0 and a nonzero
immediate is a HINT and legal.

11 Illegal encodings
====================

An encoding that section 4 to 10 do not list as legal becomes a fault uop.
This includes every major opcode not named above (the custom opcodes among
them) and every encoding with inst[1:0] = 11 and inst[4:2] = 111, which the
RISC-V length rule reserves for 48-bit and longer instructions. Such an
encoding is taken as 32 bits long, because no longer instruction is
supported and the fault ends delivery anyway.

The fault uop has the fields below. Fields not listed are as in section 2
(``offset``, ``len32`` from the instruction, ``last`` = 1, ``crack_cnt`` =
1, the rest 0).

=====================  =====================================================
field                  value
=====================  =====================================================
cls                    CLS_FAULT
op                     OP_FAULT_ILLEGAL
imm                    the encoding, a 16-bit one zero-extended to 32 bits
tval_sel               TVAL_ENCODING
dst, src               ``RC_NONE``, index 0
cf                     CF_NONE
rom, vec_crack, vset   0
crack                  0
=====================  =====================================================

12 Fetch faults
===============

A slot whose ``fault`` field is not ``FF_NONE`` becomes a fault uop whatever
its encoding, with the fields of section 11 except those in the table.

==========  ================================================================
field       value
==========  ================================================================
op          OP_FAULT_FETCH_PAGE for FF_PAGE_FAULT, OP_FAULT_FETCH_ACCESS for
            FF_ACCESS_FAULT
imm         0
tval_sel    TVAL_NEXT_PAGE when ``fault_next_page`` is set, else TVAL_PC
len32       1 when the slot's ``rvc`` is clear, else 0
==========  ================================================================

TVAL_PC gives the instruction's own address. TVAL_NEXT_PAGE gives the first
address of the next page and is used for a 32-bit instruction whose second
half lies on a page whose translation failed. The exception PC is still the
instruction's start.
