/* ============================================================================
 * hotr4.S
 * Random ALU loop of 40 instructions, head at byte 38 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 4250
  j     loop_head

  /* 40 32-bit and 0 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .space 38
  .globl loop_head
loop_head:
  srli  t3, a4, 18
  ori   a6, t1, 13
  ori   s2, s5, 2
  andi  a6, a5, 57
  slli  a5, t6, 31
  addi  s4, a5, 35
  or    s3, t3, a1
  andi  a7, a5, 14
  addi  s0, s0, -1
  slli  a4, s2, 12
  xor   a3, t2, a6
  add   a2, t4, a6
  sltu  t6, t6, t2
  and   t5, a4, a3
  xor   s4, t2, a6
  sltu  a3, s5, a5
  and   a4, t3, t0
  addiw s3, t4, 41
  andi  a6, t1, -3
  ori   a1, a5, 7
  addi  t0, t4, -23
  slli  t4, t0, 21
  and   s2, t3, t5
  addw  s5, a2, a1
  sltu  s4, s3, t6
  ori   s2, s3, -57
  xori  a2, t5, 37
  addi  t0, a6, -2
  andi  s3, t0, 6
  and   t1, a4, a1
  addw  a2, s2, s5
  sub   s4, s2, t5
  srli  a6, a3, 12
  ori   t2, t4, -32
  and   a3, a3, a7
  and   s5, s2, a7
  slli  a2, t5, 28
  add   a7, a5, t1
  xori  a3, a3, -45
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
