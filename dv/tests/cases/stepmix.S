/* ============================================================================
 * stepmix.S
 * Hot loop, random branches and ecalls for single-step runs
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 96
  li    s4, 0x2545f491
  li    a1, 1
  li    a2, 2

  .balign 64
  .globl outer_head
outer_head:
  li    s2, 24

  /* Twelve 32-bit instructions with two fusion pairs, 24 passes */
  .balign 32
  .option push
  .option norvc
  .globl inner_head
inner_head:
  lui   a3, 0x12345
  addi  a3, a3, 0x678
  slli  a4, a1, 32
  srli  a4, a4, 32
  xor   t0, a1, a2
  or    t1, a1, a2
  add   a5, a5, t0
  sub   a6, a6, t1
  and   a7, a3, a4
  xor   t3, a5, a6
  addi  s2, s2, -1
  bnez  s2, inner_head
  .option pop

  /* Xorshift step and four branches on its low bits */
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  slli  t3, s4, 17
  xor   s4, s4, t3
  andi  t2, s4, 1
  beqz  t2, 1f
  c.addi a0, 1
  addi  a1, a1, 3
1:
  andi  t2, s4, 2
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
1:
  andi  t2, s4, 4
  beqz  t2, 1f
  c.addi a0, 3
  addi  a1, a1, 5
1:
  andi  t2, s4, 8
  bnez  t2, 1f
  xor   a2, a2, a0
  c.addi a4, 1
1:

  /* An ecall on every second pass, taken and returned by the handler */
  andi  t2, s0, 1
  bnez  t2, 2f
  .globl ecall_site
ecall_site:
  ecall
2:
  addi  s0, s0, 1
  bne   s0, s1, outer_head

  program_exit
  skip_handler
  program_data
