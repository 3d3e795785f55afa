/* ============================================================================
 * ucbank.S
 * Loop of four windows in one uop-cache tag bank
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 4500
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* Each window holds seven instructions and a jump four windows ahead, so
     every window of the loop has the same set bits [1:0] */
  .option push
  .option norvc
  .balign 512
  .globl loop_head
loop_head:
  addi  a3, a1, 1
  addi  a4, a2, 2
  xor   a5, a3, a4
  or    a6, a3, a2
  and   a7, a4, a1
  sub   t0, a5, a6
  add   t1, a7, a3
  j     bank_window_1

  .balign 128
  .globl bank_window_1
bank_window_1:
  sltu  t2, a1, a2
  xor   t3, t0, t1
  add   t4, t2, t3
  addi  t5, a1, 3
  addi  t6, a2, 4
  xor   s2, t5, t6
  or    s3, t5, a2
  j     bank_window_2

  .balign 128
  .globl bank_window_2
bank_window_2:
  add   s4, s3, s2
  xor   s5, s4, a1
  or    s6, s5, a2
  addi  s7, s6, 5
  and   s8, s7, a3
  sub   s9, s8, a4
  xor   s10, s9, a5
  j     bank_window_3

  .balign 128
  .globl bank_window_3
bank_window_3:
  or    s11, s10, a6
  addi  a3, a1, 6
  xor   a5, a3, a2
  and   a6, a5, a1
  sub   a7, a6, a2
  add   t0, a7, a5
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
