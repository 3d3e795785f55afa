/* ============================================================================
 * hotr7.S
 * Random ALU loop of 24 instructions, head at byte 54 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 6750
  j     loop_head

  /* 24 32-bit and 0 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .space 54
  .globl loop_head
loop_head:
  srli  a6, s2, 18
  xori  s5, t2, 54
  addiw a2, s2, 22
  xor   t1, s4, t6
  xor   t3, a1, a7
  addi  a1, a2, 62
  srli  t2, t2, 5
  or    t0, a1, t5
  srli  t0, t1, 9
  xor   t2, s3, t3
  xori  s3, a7, 24
  addi  s0, s0, -1
  srli  t2, t1, 28
  and   s5, a2, t1
  sub   a6, a7, t4
  addi  a2, s2, -36
  or    a1, t4, t6
  add   t5, t5, a6
  ori   t1, t2, 27
  xor   t2, a5, a5
  or    s2, a1, t5
  addw  t1, s5, a3
  xori  a2, s3, -45
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
