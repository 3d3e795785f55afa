/* ============================================================================
 * falsehit.S
 * Straddling instruction written over a taken c.j
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 30
  li    s2, 60
  li    t2, 0x8393

  .balign 64
pass_head:
  addi  s0, s0, 1
  beq   s0, s1, patch
  beq   s0, s2, finish
  j     body

  /* First half of addi x7, x7, 1 written over the c.j */
patch:
  la    t0, patch_site
  sh    t2, 0(t0)
  .globl refetch_site
refetch_site:
  csrw  mscratch, t2
  j     body

finish:
  program_exit

  /* The c.j sits at parcel 15 of the window, and the second half of the
     addi that replaces it opens the next window */
  .balign 64
  .globl body
body:
  .option push
  .option norvc
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  .option pop
  c.nop
  .globl patch_site
patch_site:
  c.j   far_side
  .hword 0x0013
  .option push
  .option norvc
  j     pass_head
  .option pop

  .balign 64
far_side:
  .option push
  .option norvc
  addi  x6, x6, 1
  j     pass_head
  .option pop

  skip_handler
  program_data
