/* ============================================================================
 * syncrnd.S
 * Random sites of multi-uop instructions naming sp
 * ============================================================================ */

#include "common.h"

  /* Linear congruential draws made by the assembler, so the program is
     fixed while its sites are random */
  .set  draw, 0x1F2E3D4C
  .macro next_draw
  .set  draw, (draw * 1103515245 + 12345) & 0x7FFFFFFF
  .endm

  /* Instruction of kind k: a ROM sequence or vector crack naming sp, an
     ecall, or a single uop that reads sp */
  .macro kind_inst k
  .if \k == 0
  csrw  mscratch, sp
  .elseif \k == 1
  csrw  sscratch, sp
  .elseif \k == 2
  csrr  sp, sscratch
  .elseif \k == 3
  csrrw sp, sscratch, sp
  .elseif \k == 4
  csrrc sp, sscratch, zero
  .elseif \k == 5
  csrrsi sp, sscratch, 0
  .elseif \k == 6
  csrrwi sp, sscratch, 0
  .elseif \k == 7
  csrrs zero, sscratch, sp
  .elseif \k == 8
  csrrc zero, sscratch, sp
  .elseif \k == 9
  csrrw sp, mscratch, sp
  .elseif \k == 10
  vle32.v v4, (sp)
  .elseif \k == 11
  vse32.v v4, (sp)
  .elseif \k == 12
  vlse32.v v4, (sp), t1
  .elseif \k == 13
  vl2re32.v v6, (sp)
  .elseif \k == 14
  vadd.vx v8, v12, sp
  .elseif \k == 15
  ecall
  .elseif \k == 16
  ld    t3, 8(sp)
  .else
  add   t3, sp, t1
  .endif
  .endm

  /* One random site. The kinds that read a scratch register into sp load
     both with sp first, through a rebased addi that leaves the delta. */
  .macro random_site
  next_draw
  .set  kind, (draw >> 4) % 18
  .set  way, (draw >> 10) % 6
  .set  frame, 64 + 32 * ((draw >> 14) % 6)
  .set  parcel, (draw >> 18) % 16
  .set  clear, ((draw >> 22) % 4) == 0
  .set  keep, ((draw >> 24) % 2) == 0
  .set  lmul, (draw >> 26) % 8
  .if lmul == 0
  vsetvli t0, zero, e32, m4, ta, ma
  .elseif lmul == 1
  vsetvli t0, zero, e32, m1, ta, mu
  .elseif lmul == 2
  vsetvli t0, zero, e32, m2, tu, mu
  .endif
  addi  sp, sp, -frame
  .if clear
  or    t0, sp, zero
  .endif
  .if kind == 2 || kind == 3 || kind == 4 || kind == 5 || kind == 6 || kind == 9
  .option push
  .option norvc
  addi  t4, sp, 0
  .option pop
  csrw  sscratch, t4
  csrw  mscratch, t4
  .endif
  .if way == 1
  j     1f
  .elseif way == 2
  beqz  zero, 1f
  .elseif way == 3
  /* Direction drawn at run time from the pass's state */
  srli  t2, s4, site_bit
  andi  t2, t2, 1
  beqz  t2, 1f
  addi  a0, a0, 1
  .elseif way == 4 || way == 5
  j     1f
  .endif
  .if way == 4 || way == 5
  .balign 64
  .rept parcel
  .2byte 0x0001
  .endr
  .endif
1:
  kind_inst kind
  addi  sp, sp, frame
  .if keep == 0
  or    t0, sp, zero
  .endif
  .endm

  program_start

  csrw  mscratch, sp
  vsetvli t0, zero, e32, m2, ta, ma
  li    t1, 4
  li    s0, 0
  li    s1, 4
  li    s4, 0x2545F491

  .balign 64
  .globl pass
pass:
  /* New branch directions for the pass */
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  slli  t3, s4, 17
  xor   s4, s4, t3
  .set  site_bit, 0
  .rept 160
  random_site
  .set  site_bit, (site_bit + 1) % 32
  .endr
  addi  s0, s0, 1
  beq   s0, s1, 2f
  j     pass
2:
  program_exit

  /* The handler runs on the stack that mscratch holds */
  .balign 4
  .globl trap_vector
trap_vector:
  csrrw sp, mscratch, sp
  addi  sp, sp, -16
  sd    t5, 0(sp)
  csrr  t5, mepc
  addi  t5, t5, 4
  csrw  mepc, t5
  ld    t5, 0(sp)
  addi  sp, sp, 16
  csrrw sp, mscratch, sp
  mret

  program_data
