/* ============================================================================
 * ucvkeep.S
 * Cached scalar loop behind a vsetvl, with random trip counts
 * ============================================================================ */

#include "common.h"

  program_start

  li    a0, 64
  li    a1, 0x48
  li    s0, 0
  li    s1, 240
  li    s4, 0x2545f491

  .balign 64
  .globl pass
pass:
  /* Trip count of 2 to 9 from a xorshift */
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  andi  t1, s4, 7
  addi  t1, t1, 2
  .globl vset_site
vset_site:
  vsetvl t0, a0, a1

  .balign 32
  .globl loop_head
loop_head:
  addi  a2, a2, 1
  xor   a3, a3, a2
  addi  t1, t1, -1
  bnez  t1, loop_head

  .globl loop_exit
loop_exit:
  addi  a4, a4, 1
  addi  a5, a5, 2
  addi  s0, s0, 1
  bne   s0, s1, pass

  program_exit
  skip_handler
  program_data
