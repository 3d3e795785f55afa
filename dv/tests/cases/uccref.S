/* ============================================================================
 * uccref.S
 * Cold loop of three whole windows A, B and C
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 6000
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* 24 instructions of 32 bits, the backward branch last in window C */
  .option push
  .option norvc
  .balign 64
  .globl loop_head
loop_head:
  addi  a3, a1, 1
  addi  a4, a2, 2
  xor   a5, a3, a4
  or    a6, a3, a2
  and   a7, a4, a1
  sub   t0, a5, a6
  add   t1, a7, a3
  sltu  t2, a1, a2
  .globl window_b
window_b:
  xor   t3, t0, t1
  add   t4, t2, t3
  addi  t5, a1, 3
  addi  t6, a2, 4
  xor   s2, t5, t6
  or    s3, t5, a2
  and   s4, t6, a1
  sub   s5, s2, s3
  .globl window_c
window_c:
  add   s6, s4, s5
  xor   s7, s6, a1
  or    s8, s7, a2
  addi  s9, s8, 5
  and   s10, s9, a3
  sub   s11, s10, a4
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
