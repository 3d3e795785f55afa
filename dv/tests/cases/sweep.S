/* ============================================================================
 * sweep.S
 * Small loop with a random branch, run from reset
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 300
  li    s4, 0x2545f491

  .balign 64
  .globl loop_head
loop_head:
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  andi  t2, s4, 1
  beqz  t2, 1f
  c.addi a0, 1
  addi  a1, a1, 3
1:
  .rept 64
  addi  a2, a2, 1
  .endr
  .globl trap_site
trap_site:
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler

  /* Handler of the traps that the back end injects */
  .balign 64
  .globl irq_handler
irq_handler:
  nop
  nop
  mret

  program_data
