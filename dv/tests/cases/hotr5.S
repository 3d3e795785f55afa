/* ============================================================================
 * hotr5.S
 * Random ALU loop of 20 instructions, head at byte 36 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 8000
  j     loop_head

  /* 18 32-bit and 2 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .space 36
  .globl loop_head
loop_head:
  addiw t4, a2, 46
  xori  s3, t0, -6
  andi  a1, a2, -1
  xor   a2, s2, a5
  ori   a4, s5, 31
  .option rvc
  c.slli s3, 11
  .option norvc
  and   s5, t5, s4
  addw  s5, a2, a5
  xor   t0, a4, s3
  .option rvc
  c.add t4, a7
  .option norvc
  addi  s0, s0, -1
  sltu  a1, t1, t1
  and   s4, t4, a7
  or    a3, t6, t3
  andi  t1, s5, -3
  slli  a3, a2, 10
  slli  s4, t3, 9
  xori  t6, a1, 48
  sltu  a3, s4, t2
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
