/* ============================================================================
 * syncjmp.S
 * CSR write of sp at a jump target behind an adjustment
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 24

  .option push
  .option norvc
  .balign 64
  .globl loop_head
loop_head:
  addi  sp, sp, -32
  j     csr_site

  /* The csrw heads the decode group of the jump target's entry */
  .balign 64
  .globl csr_site
csr_site:
  csrw  mscratch, sp
  addi  sp, sp, 32
  /* The next pass starts with a delta of zero */
  or    t0, sp, zero
  addi  s0, s0, 1
  bne   s0, s1, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
