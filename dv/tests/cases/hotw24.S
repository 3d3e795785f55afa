/* ============================================================================
 * hotw24.S
 * Loop at byte 24 with one fusion pair and a two-way middle window
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 11000
  li    a1, 1
  li    a2, 2

  .balign 32
  .fill  6, 4, 0x00000013
  .globl loop_head
loop_head:
  .option push
  .option norvc
  addi  s0, s0, -1
  xor   t0, a1, a2
  .option pop

  /* Eleven instructions of mixed length give ten uops, two ways */
  lui   a3, 0x12345
  addi  a3, a3, 0x678
  c.mv  a4, a1
  c.add a4, a2
  c.mv  a5, a2
  c.slli a5, 2
  c.mv  t1, a1
  c.add t1, a5
  .option push
  .option norvc
  or    t2, a1, a2
  and   t3, a1, a2
  sub   t4, a2, a1
  .option pop

  .option push
  .option norvc
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
