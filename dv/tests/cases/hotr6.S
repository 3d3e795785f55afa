/* ============================================================================
 * hotr6.S
 * Random ALU loop of 12 instructions, head at byte 0 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 13000
  j     loop_head

  /* 11 32-bit and 1 16-bit instructions */
  .balign 64
  .option push
  .option norvc
  .globl loop_head
loop_head:
  addw  a2, a1, a3
  slli  t2, a7, 14
  addi  t6, t3, -37
  addiw a2, t0, -15
  addi  s0, s0, -1
  addw  s4, s3, t1
  andi  a4, s5, 45
  addw  a2, s4, t1
  .option rvc
  c.mv  a1, t3
  .option norvc
  sub   t3, t5, s5
  slli  a5, t4, 24
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
