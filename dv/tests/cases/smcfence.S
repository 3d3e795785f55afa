/* ============================================================================
 * smcfence.S
 * Code patched by stores and fetched again after fence.i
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
  .globl refetch_site
refetch_site:
  fence.i
  j     patch_site

  .balign 64
  .globl patch_site
patch_site:
  .option push
  .option norvc
  addi  a0, a0, 0
  .option pop
  add   a1, a1, a0
  addi  s0, s0, 1
  bne   s0, s1, patch_loop

  program_exit
  skip_handler
  program_data
