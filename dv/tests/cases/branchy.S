/* ============================================================================
 * branchy.S
 * Loop of mixed-length code with branches taken at random
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 400
  li    s4, 0x2545f491

  .balign 64
  .globl loop_head
loop_head:
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  slli  t3, s4, 17
  xor   s4, s4, t3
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
  c.addi a4, 1
1:
  c.nop
  srli  t2, s4, 2
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 3
  addi  a1, a1, 5
1:
  srli  t2, s4, 3
  andi  t2, t2, 1
  beqz  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  srli  t2, s4, 4
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 5
  addi  a1, a1, 7
1:
  srli  t2, s4, 5
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  c.nop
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
  c.add a3, a0
  c.addi a4, 1
1:
  srli  t2, s4, 8
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 2
  addi  a1, a1, 11
1:
  srli  t2, s4, 9
  andi  t2, t2, 1
  beqz  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  c.nop
  srli  t2, s4, 10
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 4
  addi  a1, a1, 13
1:
  srli  t2, s4, 11
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  srli  t2, s4, 12
  andi  t2, t2, 1
  beqz  t2, 1f
  c.addi a0, 6
  addi  a1, a1, 15
1:
  srli  t2, s4, 13
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  c.nop
  srli  t2, s4, 14
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 1
  addi  a1, a1, 17
1:
  srli  t2, s4, 15
  andi  t2, t2, 1
  beqz  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  srli  t2, s4, 16
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 3
  addi  a1, a1, 19
1:
  srli  t2, s4, 17
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  c.nop
  srli  t2, s4, 18
  andi  t2, t2, 1
  beqz  t2, 1f
  c.addi a0, 5
  addi  a1, a1, 21
1:
  srli  t2, s4, 19
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  srli  t2, s4, 20
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 7
  addi  a1, a1, 23
1:
  srli  t2, s4, 21
  andi  t2, t2, 1
  beqz  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  c.nop
  srli  t2, s4, 22
  andi  t2, t2, 1
  bnez  t2, 1f
  c.addi a0, 2
  addi  a1, a1, 25
1:
  srli  t2, s4, 23
  andi  t2, t2, 1
  bnez  t2, 1f
  xor   a2, a2, a0
  c.add a3, a0
  c.addi a4, 1
1:
  .globl trap_site
trap_site:
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler

  /* Handler of the traps that the back end injects */
  .balign 64
  .globl irq_handler
irq_handler:
  nop
  c.nop
  nop
  mret

  program_data
