/* ============================================================================
 * hotr1.S
 * Random ALU loop of 14 instructions, head at byte 14 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 11214
  j     loop_head

  /* 14 32-bit and 0 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .space 14
  .globl loop_head
loop_head:
  xor   a2, a5, a4
  slli  a5, a5, 22
  addi  s0, s0, -1
  or    s5, s2, s4
  ori   a3, a4, 39
  or    t3, t5, t4
  or    a7, a7, t6
  xori  a2, a2, 27
  xor   t5, a1, a3
  addiw s2, a7, 46
  or    t3, t0, s3
  sltu  t2, t3, t5
  andi  t3, a7, 14
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
