/* ============================================================================
 * uctail.S
 * Loop ending at parcel 14, restarted at its head
 * ============================================================================ */

#include "common.h"

  /* The loop branch sits in parcels 13 and 14 of window 0x80000060 and the
     mul in parcel 15 ends in the next line. The branch is taken three times
     and then falls through, over 400 passes. Each pass enters the loop
     through a branch on a xorshift bit, so that its mispredicts restart
     the front end at the loop head. */
  .section .text.init, "ax", @progbits
  .option push
  .option norvc
  .globl pass_head
pass_head:
  addi  s1, s1, 1
  slli  t3, s2, 13
  xor   s2, s2, t3
  srli  t3, s2, 7
  xor   s2, s2, t3
  slli  t3, s2, 17
  xor   s2, s2, t3
  andi  t3, s2, 256
  .globl entry_branch
entry_branch:
  beqz  t3, loop_head
  jal   x0, loop_head

  .org  0x60
  .option rvc
  c.nop
  .option norvc
  .globl loop_head
loop_head:
  .rept 6
  addi  t0, t0, 1
  .endr
  .globl loop_branch
loop_branch:
  bne   t0, t1, loop_head
  .globl straddle_mul
straddle_mul:
  mul   a4, a5, t2
  beq   s1, s3, pass_done
  addi  t1, t1, 24
  jal   x0, pass_head
  .option pop

  .section .text, "ax", @progbits
  .globl _start
_start:
  li    t0, MSTATUS_FS_VS
  csrs  mstatus, t0
  la    t0, trap_vector
  csrw  mtvec, t0
  li    s1, 0
  li    s2, 0x2545f491
  li    s3, 400
  li    t0, 0
  li    t1, 24
  j     pass_head

pass_done:
  program_exit
  skip_handler
  program_data
