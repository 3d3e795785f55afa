/* ============================================================================
 * romtgt.S
 * Random branches to targets that start with CSR accesses
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 300
  li    s4, 0x2545f491
  csrw  mscratch, zero

  .balign 64
  .globl loop_head
loop_head:
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  slli  t3, s4, 17
  xor   s4, s4, t3

  /* Ordinary targets, in windows without a ROM instruction */
  srli  t2, s4, 0
  andi  t2, t2, 1
  beqz  t2, 1f
  c.addi a0, 1
  addi  a1, a1, 3
1:
  srli  t2, s4, 1
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
1:
  c.nop
  srli  t2, s4, 2
  andi  t2, t2, 1
  beqz  t2, 1f
  c.addi a0, 3
  addi  a1, a1, 5
1:
  srli  t2, s4, 3
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.addi a4, 1
1:
  srli  t2, s4, 4
  andi  t2, t2, 1
  beqz  t2, 1f
  c.addi a0, 5
  addi  a1, a1, 7
1:
  c.nop
  srli  t2, s4, 5
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
1:
  srli  t2, s4, 6
  andi  t2, t2, 1
  beqz  t2, 1f
  c.addi a0, 7
  addi  a1, a1, 9
1:
  srli  t2, s4, 7
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.addi a4, 1
1:

  /* Both targets start with a CSR access */
  .balign 32
  .globl rom_blocks
rom_blocks:
  srli  t2, s4, 8
  andi  t2, t2, 1
  beqz  t2, 1f
  csrr  a5, mscratch
  c.addi a0, 1
1:
  csrw  mscratch, a0
  srli  t2, s4, 9
  andi  t2, t2, 1
  bnez  t2, 1f
  csrr  a6, mcycle
  addi  a1, a1, 3
1:
  csrrs a7, mscratch, zero
  c.nop
  srli  t2, s4, 10
  andi  t2, t2, 1
  beqz  t2, 1f
  csrrwi zero, mscratch, 5
  xor   a2, a2, a0
1:
  csrr  a6, minstret
  srli  t2, s4, 11
  andi  t2, t2, 1
  bnez  t2, 1f
  csrrci a5, mscratch, 0
  c.add a3, a0
1:
  csrr  a7, mcycle

  /* Only the fall-through starts with a CSR access */
  srli  t2, s4, 12
  andi  t2, t2, 1
  beqz  t2, 1f
  csrr  a5, mscratch
  c.addi a0, 3
1:
  addi  a1, a1, 5
  srli  t2, s4, 13
  andi  t2, t2, 1
  bnez  t2, 1f
  csrw  mscratch, a1
  c.addi a4, 1
1:
  c.nop
  srli  t2, s4, 14
  andi  t2, t2, 1
  beqz  t2, 1f
  csrr  a6, mcycle
  xor   a2, a2, a0
1:

  /* Only the taken target starts with a CSR access */
  srli  t2, s4, 15
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 5
  addi  a1, a1, 7
1:
  csrr  a5, mscratch
  srli  t2, s4, 16
  andi  t2, t2, 1
  beqz  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
1:
  csrw  mscratch, a2
  c.nop
  srli  t2, s4, 17
  andi  t2, t2, 1
  bnez  t2, 1f
  addi  a1, a1, 9
1:
  csrr  a7, minstret

  /* Both targets start with a CSR access, in one window */
  srli  t2, s4, 18
  andi  t2, t2, 1
  beqz  t2, 1f
  csrr  a6, mscratch
1:
  csrrs a5, mscratch, zero
  srli  t2, s4, 19
  andi  t2, t2, 1
  bnez  t2, 1f
  csrrwi zero, mscratch, 9
1:
  csrr  a7, mscratch

  /* A taken target whose CSR access straddles two windows */
  srli  t2, s4, 20
  andi  t2, t2, 1
  bnez  t2, 2f
  c.addi a0, 2
  j     3f
  .balign 32
  .rept 15
  c.nop
  .endr
2:
  csrr  a5, mscratch
3:

  /* The trap of the ecall enters the handler at a CSR access, and its mret
     returns to an ordinary instruction. A trap injected at trap_site
     enters irq_handler at an ordinary instruction and returns to a CSR
     access. */
  ecall
  addi  a2, a2, 1
  .globl trap_site
trap_site:
  csrr  a6, mscratch
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler

  .balign 64
  .globl irq_handler
irq_handler:
  nop
  c.nop
  nop
  mret

  program_data
