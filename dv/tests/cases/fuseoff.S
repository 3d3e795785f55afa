/* ============================================================================
 * fuseoff.S
 * Loop of fusible pairs with varying trip counts
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 160
  li    s4, 0x2545f491

  /* Trip count of 3 to 6 from a xorshift, so that the exits mispredict */
  .balign 64
  .globl pass
pass:
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  andi  t1, s4, 3
  addi  t1, t1, 3

  .balign 32
  .globl loop_head
loop_head:
  lui   a0, 0x12345
  addi  a0, a0, 0x678
  slli  a1, s0, 40
  srli  a1, a1, 44
  lui   a2, 0x1
  addi  a2, a2, 0x10
  slli  a3, t1, 33
  srli  a3, a3, 35
  addi  t1, t1, -1
  bnez  t1, loop_head

  addi  s0, s0, 1
  bne   s0, s1, pass

  program_exit
  skip_handler
  program_data
