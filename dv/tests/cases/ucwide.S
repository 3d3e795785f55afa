/* ============================================================================
 * ucwide.S
 * Loop of three windows of twelve uops each
 * ============================================================================ */

#include "common.h"

  .macro wide_window
  c.mv  a3, a1
  c.add a3, a2
  c.mv  a4, a2
  c.add a4, a1
  c.mv  a5, a1
  c.slli a5, 1
  c.mv  s1, a2
  c.srli s1, 1
  .option push
  .option norvc
  xor   t2, a1, a2
  or    t3, a1, a2
  and   t4, a1, a2
  sub   t5, a2, a1
  .option pop
  .endm

  program_start

  li    s0, 4200
  li    a1, 1
  li    a2, 2
  j     loop_head

  .balign 32
  .globl loop_head
loop_head:
  wide_window
  wide_window
  c.mv  a3, a1
  c.add a3, a2
  c.mv  a4, a2
  c.add a4, a1
  c.mv  a5, a1
  c.slli a5, 1
  c.mv  s1, a2
  c.srli s1, 1
  .option push
  .option norvc
  xor   t2, a1, a2
  or    t3, a1, a2
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
