/* ============================================================================
 * syncrom.S
 * Stack adjustment read by a CSR write
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 40

  .balign 64
  .globl loop_head
loop_head:
  addi  sp, sp, -32
  csrr  t0, mscratch
  csrw  mscratch, sp
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler
  program_data
