/* ============================================================================
 * ftqroom.S
 * Random-count loop back to the last parcel of a window
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 1000
  li    s4, 0x2545f491

  .option push
  .option norvc
  .balign 32
  .globl loop_head
loop_head:
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  slli  t3, s4, 17
  xor   s4, s4, t3
  andi  t2, s4, 3
  .option pop
  c.li  a0, 0

  /* The c.addi sits in the last parcel of its window, and the branch
     that returns to it a random number of times opens the next window */
  .globl loop_target
loop_target:
  c.addi a0, 1
  .option push
  .option norvc
  .globl loop_branch
loop_branch:
  bltu  a0, t2, loop_target
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
