/* ============================================================================
 * lbcarry.S
 * Replayed loop whose windows all end with a carried first half
 * ============================================================================ */

#include "common.h"

  .macro wide_pair
  .option norvc
  add   a3, a1, a2
  xor   a4, a3, a1
  .endm

  .macro short_pair
  .option rvc
  c.addi a5, 1
  c.mv  a6, a5
  .endm

  program_start

  li    s0, 2000
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* Head at parcel 3 of window 0x80000400. The windows 0x80000400 to
     0x80000460 each end with a 32-bit instruction in parcel 15, and the
     closing branch sits at parcel 8 of window 0x80000480. */
  .option push
  .org  0x406
  .globl loop_head
loop_head:
  wide_pair
  short_pair
  wide_pair
  short_pair
  .option norvc
  sub   t0, a4, a3

  .rept 3
  wide_pair
  short_pair
  wide_pair
  short_pair
  .option norvc
  or    t1, a3, a4
  sub   t0, a4, a3
  .endr

  .option rvc
  c.addi a7, 3
  .option norvc
  sltu  t2, a1, a2
  addi  s0, s0, -1
  and   t3, t0, t1
  .globl loop_branch
loop_branch:
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
