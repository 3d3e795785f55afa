/* ============================================================================
 * hotr3.S
 * Random ALU loop of 32 instructions, head at byte 34 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 5187
  j     loop_head

  /* 25 32-bit and 7 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .space 34
  .globl loop_head
loop_head:
  addw  a2, a3, s3
  .option rvc
  c.or  a5, s1
  .option norvc
  and   t5, t1, t2
  or    t2, t5, t0
  .option rvc
  c.mv  s5, t3
  .option norvc
  andi  a7, a1, 62
  andi  s3, s4, 15
  addw  a7, s5, t0
  add   t0, t0, a2
  addw  t3, t1, a4
  addi  s0, s0, -1
  add   t3, t0, s3
  addw  a5, a2, t2
  add   t6, t0, s5
  xori  a5, a3, 62
  addi  t1, s3, -64
  addiw t3, t0, -42
  sltu  a2, t5, t3
  or    t6, t0, a2
  addiw s2, a2, 51
  xor   s4, t3, t6
  .option rvc
  c.slli a3, 15
  c.addw a1, a5
  .option norvc
  or    a5, t5, s2
  .option rvc
  c.sub a1, a2
  .option norvc
  addiw t1, s2, 23
  .option rvc
  c.add t1, a6
  c.li  t2, 2
  .option norvc
  addi  t6, a7, -40
  xori  s3, s3, -28
  addi  a5, a2, 18
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
