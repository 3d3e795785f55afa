/* ============================================================================
 * hotloop.h
 * Twelve-instruction hot loop at a chosen window offset
 * ============================================================================ */

#include "common.h"

  /* Eleven 32-bit instructions and the backward branch, none of them a
     fusion pair, 11,000 iterations */
  .macro hot_loop_at offset
  program_start

  li    s0, 11000
  li    a1, 1
  li    a2, 2

  .option push
  .option norvc
  .balign 32
  .space \offset
  .globl loop_head
loop_head:
  addi  a3, a1, 1
  addi  a4, a2, 2
  xor   a5, a3, a4
  or    a6, a3, a2
  and   a7, a4, a1
  sub   t0, a5, a6
  add   t1, a7, a3
  sltu  t2, a1, a2
  xor   t3, t0, t1
  add   t4, t2, t3
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
  .endm
