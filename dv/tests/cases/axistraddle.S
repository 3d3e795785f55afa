/* ============================================================================
 * axistraddle.S
 * Straddling instructions at the edges of error lines
 * ============================================================================ */

#include "common.h"

#define ERROR_LINE_END  0x3FFFFFFE
#define CLEAN_RUN       0x40000FC0

  program_start

  li    s0, 0
  li    s1, 3

pass:
  /* A 32-bit instruction whose first half ends an error line */
  li    t0, ERROR_LINE_END
  jalr  ra, t0

  /* Straight code into a 32-bit instruction whose second half starts an
     error line */
  li    t0, CLEAN_RUN
  jalr  ra, t0

  addi  s0, s0, 1
  bne   s0, s1, pass

  program_exit

  /* Each access fault returns after the jump that caused it */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 1
  bne   t0, t1, failed
  csrw  mepc, ra
  mret
failed:
  j     failed

  /* The reference simulator has memory in this page only. The page below
     it and the page above it are outside memory there, and the testbench
     answers their lines next to this page with SLVERR. */
  .section .text.edge, "ax", @progbits
  .hword 0x0005
  .space 0xFC0 - 2
  .option push
  .option norvc
  .globl clean_run
clean_run:
  .rept 15
  addi  a0, a0, 1
  .endr
  .option pop
  c.nop
  .globl straddle_site
straddle_site:
  .hword 0x0513

  program_data
