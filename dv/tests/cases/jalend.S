/* ============================================================================
 * jalend.S
 * Jump to a 32-bit instruction in the last parcel of a window
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 512
  li    a5, 3
  li    t2, 5

  /* Each pass runs 1 to 8 lines of straight code first, so that the FTQ
     entries of the target have held windows of other sets */
  .balign 64
  .globl loop_head
loop_head:
  la    t0, sled
  andi  t1, s0, 7
  slli  t1, t1, 6
  add   t0, t0, t1
  jalr  x0, 0(t0)
  .globl jal_site
jal_site:
  jal   x0, end_target
  .globl jal_back
jal_back:
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler

  /* The target opens at parcel 15 of the first window of its line */
  .balign 64
  .globl target_line
target_line:
  .fill 15, 2, 0x0001
  .globl end_target
end_target:
  mul   x14, x15, x7
  addi  a2, a2, 1
  addi  a3, a3, 1
  addi  a4, a4, 1
  addi  a6, a6, 1
  jal   x0, jal_back

  .balign 64
sled:
  .option push
  .option norvc
  .rept 128
  addi  a1, a1, 1
  .endr
  .option pop
  jal   x0, jal_site

  program_data
