/* ============================================================================
 * faultstop.S
 * Straight code behind an illegal word and an illegal vector crack
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 8
  li    a0, 64
  vsetvli t0, a0, e32, m8, ta, ma

  .balign 64
  .globl loop_head
loop_head:
  addi  x5, x5, 1
  .globl illegal_site
illegal_site:
  .4byte 0xffffffff
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1

  /* A widening add at LMUL 8 has no legal crack */
  .globl crack_site
crack_site:
  vwadd.vv v16, v0, v8
  addi  x7, x7, 1
  addi  x7, x7, 1
  addi  x7, x7, 1
  addi  x7, x7, 1
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler
  program_data
