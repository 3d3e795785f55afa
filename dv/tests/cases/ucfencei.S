/* ============================================================================
 * ucfencei.S
 * Instruction patched behind a fence.i in the same line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 24
  li    a0, 0
  li    t2, 0x00050513
  la    t0, patch_site
  j     fence_loop

  .option push
  .option norvc
  .balign 64
fence_loop:
  /* addi a0, a0, s0 written over the instruction at patch_site */
  slli  t1, s0, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  .globl fence_site
fence_site:
  fence.i
  add   a2, a2, a1
  add   a3, a3, a2

  .balign 32
  .globl patch_site
patch_site:
  addi  a0, a0, 0
  add   a1, a1, a0
  addi  s0, s0, 1
  bne   s0, s1, fence_loop
  .option pop

  program_exit
  skip_handler
  program_data
