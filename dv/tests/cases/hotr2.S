/* ============================================================================
 * hotr2.S
 * Random ALU loop of 27 instructions, head at byte 36 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 6055
  j     loop_head

  /* 18 32-bit and 9 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .space 36
  .globl loop_head
loop_head:
  .option rvc
  c.add a1, t4
  .option norvc
  sub   t5, t2, t2
  or    a4, s2, a7
  addi  t5, a2, -34
  .option rvc
  c.li  a7, -7
  .option norvc
  slli  a5, s3, 16
  xori  t1, t4, -55
  addi  a5, s3, 1
  srli  s3, t4, 1
  .option rvc
  c.addw a1, a2
  c.addi a5, -25
  .option norvc
  ori   a2, a7, 12
  xori  s2, s5, 38
  .option rvc
  c.add s2, t2
  .option norvc
  addi  s0, s0, -1
  addi  t3, a5, -33
  sltu  a7, t2, t5
  xor   a2, a4, t6
  .option rvc
  c.add t5, t2
  c.slli s5, 19
  c.slli a2, 2
  .option norvc
  addiw t1, t1, -13
  slli  t4, a7, 2
  addw  a7, t0, a7
  and   t4, a4, a7
  .option rvc
  c.add s3, s3
  .option norvc
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
