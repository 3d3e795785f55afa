/* ============================================================================
 * uctailx.S
 * Jump to a loop ending at parcel 14, three turns a pass
 * ============================================================================ */

#include "common.h"

  /* The loop branch sits in parcels 13 and 14 of window 0x80000060 and the
     mul in parcel 15 ends in the next line. Each of the 400 passes enters
     the loop by a jump to its head, takes the loop branch twice and then
     falls through. */
  .section .text.init, "ax", @progbits
  .option push
  .option norvc
  .globl pass_head
pass_head:
  addi  s1, s1, 1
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
  addi  t2, t2, 1
  addi  s0, s0, 1
  addi  t1, t1, 18
  beq   s1, s3, pass_done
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
  li    s3, 400
  li    t0, 0
  li    t1, 18
  j     pass_head

pass_done:
  program_exit
  skip_handler
  program_data
