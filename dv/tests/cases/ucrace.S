/* ============================================================================
 * ucrace.S
 * Window fetched, invalidated in flight, then patched
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 36
  li    s2, 0
  li    a0, 0
  li    t2, 0x00050513
  j     probe_block

  /* Each pass over the window returns here; s2 counts the passes */
  .balign 64
dispatch:
  li    t0, 1
  beq   s2, t0, second_block
  li    t0, 2
  beq   s2, t0, patch_block
  li    s2, 0
  addi  s0, s0, 1
  bne   s0, s1, probe_block
  j     race_done

  /* First pass after an invalidation, from a miss buffer */
  .balign 64
probe_block:
  .globl probe_site
probe_site:
  csrw  mscratch, s0
  j     patch_site

  /* Second pass from the I-cache, invalidated while in flight */
  .balign 64
second_block:
  .globl second_site
second_site:
  csrw  mscratch, s2
  j     patch_site

  /* addi a0, a0, s0 written over the instruction at patch_site */
  .balign 64
patch_block:
  la    t0, patch_site
  slli  t1, s0, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  .globl refetch_site
refetch_site:
  csrw  mscratch, t1
  j     patch_site

  .balign 64
  .globl patch_site
patch_site:
  .option push
  .option norvc
  addi  a0, a0, 0
  .option pop
  add   a1, a1, a0
  addi  s2, s2, 1
  j     dispatch

race_done:
  program_exit
  skip_handler
  program_data
