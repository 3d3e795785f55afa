/* ============================================================================
 * hotf20.S
 * Twelve-instruction loop with four fusion pairs, head at byte 20
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 17000
  li    a1, 1
  li    a2, 2

  .option push
  .option norvc
  .balign 32
  .fill  5, 4, 0x00000013
  .globl loop_head
loop_head:
  addi  s0, s0, -1
  xor   t0, a1, a2
  or    t1, a1, a2
  /* Four fusion pairs fill the second window */
  lui   a3, 0x12345
  addi  a3, a3, 0x678
  slli  a4, a1, 32
  srli  a4, a4, 32
  slli  a5, a2, 3
  add   a5, a5, a1
  lui   a6, 0x1
  addi  a6, a6, -1

  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
