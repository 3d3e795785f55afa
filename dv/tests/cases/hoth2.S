/* ============================================================================
 * hoth2.S
 * Hot loop of 32-bit instructions whose head is at byte 2 of a line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 3000
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* Thirty-two addi and the backward branch; every window ends with the
     first half of an addi */
  .balign 64
  .option push
  .option norvc
  .space 2
  .globl loop_head
loop_head:
  .rept 10
  addi  a3, a1, 1
  addi  a4, a2, 2
  addi  a5, a3, 3
  .endr
  addi  a6, a4, 4
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
