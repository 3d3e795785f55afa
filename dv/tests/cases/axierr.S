/* ============================================================================
 * axierr.S
 * Jumps to lines that the L2 answers with an error
 * ============================================================================ */

#include "common.h"

#define ERROR_LINE 0x40000000

  program_start

  li    s0, 0
  li    s1, 3
1:
  li    t0, ERROR_LINE + 8
  jalr  ra, t0
  li    t0, ERROR_LINE + 0x4A
  jalr  ra, t0
  addi  s0, s0, 1
  bne   s0, s1, 1b
  program_exit

  /* A fetch access fault returns to the caller, anything else is skipped */
  .balign 4
trap_vector:
  csrr  t5, mcause
  li    t6, 1
  bne   t5, t6, 2f
  csrw  mepc, ra
  mret
2:
  csrr  t5, mepc
  addi  t5, t5, 4
  csrw  mepc, t5
  mret

  program_data
