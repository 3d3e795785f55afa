/* ============================================================================
 * stepclr.S
 * 24-instruction loop at 0x80000400 with fusion pairs
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 7000
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* Three windows of 32-bit instructions with four fusion pairs. The loop
     branch is taken on every pass but the last. */
  .option push
  .option norvc
  .balign 1024
  .globl loop_head
loop_head:
  addi  a0, a0, 1
  lui   a3, 0x12345
  addi  a3, a3, 0x678
  addi  a5, a1, 3
  slli  a4, a1, 32
  srli  a4, a4, 32
  addi  a6, a2, 5
  addi  a7, a1, 7

  addi  t0, a1, 9
  slli  t1, a2, 3
  add   t1, t1, a1
  addi  t2, a2, 11
  addi  t3, a1, 13
  lui   t4, 0x1
  addi  t4, t4, -1
  addi  t5, a2, 15

  addi  t6, a1, 17
  addi  s2, a2, 19
  addi  s3, a1, 21
  addi  s4, a2, 23
  addi  s5, a1, 25
  addi  s6, a2, 27
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
