/* ============================================================================
 * hotr8.S
 * Random ALU loop of 36 instructions, head at byte 38 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 4666
  j     loop_head

  /* 30 32-bit and 6 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .space 38
  .globl loop_head
loop_head:
  addi  t1, a5, 25
  andi  t2, a2, -52
  xori  t4, s4, -18
  addw  a6, s2, t0
  srli  t0, a2, 14
  slli  t0, a6, 20
  addi  a5, s3, 14
  slli  t1, a1, 9
  add   t5, s5, a1
  addiw s3, t5, 61
  ori   a6, a3, -31
  addiw s5, a6, 35
  slli  a5, a7, 19
  .option rvc
  c.add a6, t5
  c.addi t4, 12
  .option norvc
  addi  s0, s0, -1
  sub   s5, a3, t4
  addi  a6, s3, -14
  addw  a5, s4, s2
  addiw t1, t6, -54
  .option rvc
  c.and a1, a1
  .option norvc
  and   a2, t6, a3
  and   a1, a6, t1
  addw  a1, a2, t3
  sltu  a5, t3, t3
  .option rvc
  c.addi t6, 9
  .option norvc
  add   t2, t6, s2
  slli  t5, a4, 8
  slli  a4, t0, 7
  sltu  a3, s2, s2
  .option rvc
  c.sub a5, a2
  .option norvc
  addiw t1, t4, 44
  .option rvc
  c.mv  a1, t1
  .option norvc
  addi  s5, a1, -60
  addi  s2, s4, 14
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
