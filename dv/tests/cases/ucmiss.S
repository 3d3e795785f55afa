/* ============================================================================
 * ucmiss.S
 * Hot loop of four windows for uop-cache miss counts at restarts
 * ============================================================================ */

#include "common.h"

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  li    t0, 0
  li    t1, 2400
  j     loop_head

  /* Window 0x80000400 ends in a lui and addi pair, 0x80000420 in two
     c.addi that end at its last parcel, 0x80000460 in the loop branch */
  .org 0x400
  .option push
  .option norvc
  .globl loop_head
loop_head:
  addi  a0, a0, 1
  addi  a1, a1, 2
  addi  a2, a2, 3
  addi  a3, a3, 4
  addi  a4, a4, 5
  addi  a5, a5, 6
  .globl fuse_site
fuse_site:
  lui   t3, 0x12345
  addi  t3, t3, 0x67
  .globl second_window
second_window:
  addi  t0, t0, 1
  addi  a6, a6, 1
  addi  a7, a7, 2
  addi  s2, s2, 3
  addi  s3, s3, 4
  addi  s4, s4, 5
  addi  s5, s5, 6
  .option rvc
  c.addi s6, 1
  .globl last_parcel
last_parcel:
  c.addi s7, 1
  .option norvc
  .globl third_window
third_window:
  addi  a0, a0, 7
  addi  a1, a1, 8
  .globl mid_window
mid_window:
  addi  a2, a2, 9
  addi  a3, a3, 10
  addi  a4, a4, 11
  addi  a5, a5, 12
  addi  a6, a6, 13
  addi  a7, a7, 14
  .globl fourth_window
fourth_window:
  addi  s2, s2, 15
  addi  s3, s3, 16
  addi  s4, s4, 17
  addi  s5, s5, 18
  addi  s6, s6, 19
  addi  s7, s7, 20
  addi  s8, s8, 21
  bne   t0, t1, loop_head
  .option pop

  la    t1, tohost
  li    t0, 1
  sd    t0, 0(t1)
1:
  j     1b

  program_data
