/* ============================================================================
 * ftqtail.h
 * Short loop ending at parcel 14 before a straddling mul
 * ============================================================================ */

#include "common.h"

  /* The loop head L is at 0x80000060 + 2 * gap, the loop branch at
     parcels 13 and 14 of window 0x80000060 and the mul at parcel 15. The
     loop branch is taken 1 to 4 times per pass, over 1,000 passes. */
  .macro ftq_tail gap
  .section .text.init, "ax", @progbits
  .option push
  .option norvc
  .globl pass_head
pass_head:
  addi  s1, s1, 1
  jal   x0, loop_head

  .org  0x60
  .option rvc
  .rept \gap
  c.nop
  .endr
  .globl loop_head
loop_head:
  .if (\gap % 2) == 0
  c.addi t0, 1
  .endif
  .option norvc
  .rept (26 - 2 * \gap) / 4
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

  /* Next pass taken 1 to 4 times, drawn from a xorshift of s2 */
  slli  t3, s2, 13
  xor   s2, s2, t3
  srli  t3, s2, 7
  xor   s2, s2, t3
  slli  t3, s2, 17
  xor   s2, s2, t3
  li    t0, 0
  srli  t1, s2, 20
  andi  t1, t1, 3
  addi  t1, t1, 2
  li    t3, (26 - 2 * \gap + 2) / 4
  mul   t1, t1, t3
  addi  t3, s1, -1000
  beqz  t3, pass_done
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
  li    t0, 0
  li    t1, 2 * ((26 - 2 * \gap + 2) / 4)
  j     pass_head

pass_done:
  program_exit
  skip_handler
  program_data
  .endm
