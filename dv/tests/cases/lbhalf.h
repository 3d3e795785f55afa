/* ============================================================================
 * lbhalf.h
 * Hot loop whose windows all end with a first half
 * ============================================================================ */

#include "common.h"

  /* Head at byte 2 of line 0x80000400, so that every window boundary
     splits a 32-bit instruction; count additions, the counter and the
     branch */
  .macro half_loop count, passes
  program_start

  li    s0, \passes
  li    a1, 1
  j     loop_head

  .option push
  .option norvc
  .org  0x402
  .globl loop_head
loop_head:
  .rept \count
  addi  a3, a1, 1
  .endr
  addi  s0, s0, -1
  .globl loop_branch
loop_branch:
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
  .endm
