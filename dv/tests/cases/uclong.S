/* ============================================================================
 * uclong.S
 * Loop whose second window is cached first with its longer end
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 12500
  li    s6, 12436
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* The branch at parcel 7 of the second window is not taken in the first
     63 passes, which run that window to parcel 15 and a third window, and
     taken in the later ones but the last. The taken entry holds a fused lui
     pair, an add and the branch: three uops. */
  .option push
  .option norvc
  .balign 64
  .globl loop_head
loop_head:
  addi  a3, a1, 1
  addi  a4, a2, 2
  xor   a5, a3, a4
  or    a6, a3, a2
  and   a7, a4, a1
  sub   t0, a5, a6
  addi  s0, s0, -1
  addi  t6, s0, -1

  .globl long_window
long_window:
  lui   t5, 0x12
  addi  t5, t5, 0x345
  add   t1, a7, a3
  .globl long_branch
long_branch:
  bltu  t6, s6, loop_head
  .globl long_rest
long_rest:
  sltu  t2, a1, a2
  xor   t3, t0, t1
  add   t4, t2, t3
  or    s2, t3, t4

  addi  s3, s2, 1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
