/* ============================================================================
 * lbwrap.S
 * Replayed loop with a carried entry at the wrap
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 9000
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* 15 instructions in three windows. Window 0x80000420 holds the head
     and ends at parcel 15, window 0x80000440 ends with the first half of
     the addi at 0x8000045e, and the branch closes window 0x80000460. */
  .option push
  .option norvc
  .org  0x438
  .globl loop_head
loop_head:
  addi  a3, a1, 1
  addi  a4, a2, 2
  addi  a5, a1, 3
  addi  a6, a2, 4
  addi  a7, a1, 5
  addi  t0, a2, 6
  addi  t1, a1, 7
  addi  t2, a2, 8
  addi  t3, a1, 9
  .option rvc
  c.addi a3, 1
  .option norvc
  .globl straddle_addi
straddle_addi:
  addi  t4, a2, 10
  addi  t5, a1, 11
  addi  t6, a2, 12
  addi  s0, s0, -1
  .globl loop_branch
loop_branch:
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
