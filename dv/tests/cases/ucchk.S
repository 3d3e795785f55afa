/* ============================================================================
 * ucchk.S
 * Cached window patched and refetched as the target of a CSR refetch
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 32
  li    a0, 0
  li    t2, 0x00050513

  .balign 64
patch_loop:
  /* addi a0, a0, s0 written over the instruction at patch_site */
  la    t0, patch_site
  slli  t1, s0, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  li    s2, 3
  j     refetch_site

  /* The refetch after the CSR write targets the first window of the next
     line, which the three passes keep in the uop cache */
  .balign 64
  .option push
  .option norvc
  .fill 15, 4, 0x00000013
  .globl refetch_site
refetch_site:
  csrw  mscratch, t1
  .globl patch_site
patch_site:
  addi  a0, a0, 0
  add   a1, a1, a0
  addi  s2, s2, -1
  bnez  s2, patch_site
  addi  s0, s0, 1
  bne   s0, s1, patch_loop
  .option pop

  program_exit
  skip_handler
  program_data
