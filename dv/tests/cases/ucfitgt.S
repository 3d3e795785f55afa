/* ============================================================================
 * ucfitgt.S
 * fence.i whose next instruction starts a cached, patched window
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 40
  li    a0, 0
  li    t2, 0x00050513
  la    t0, patch_site
  j     fence_loop

  .option push
  .option norvc
  .balign 64
fence_loop:
  /* Six calls that keep the window in the uop cache */
  li    s2, 6
warm_call:
  call  patch_site
  addi  s2, s2, -1
  bnez  s2, warm_call

  /* addi a0, a0, s0 written over the instruction at patch_site, then
     fence.i at the end of the window before it */
  slli  t1, s0, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  la    ra, fence_return
  j     fence_site

  .balign 32
  .fill 7, 4, 0x00000013
  .globl fence_site
fence_site:
  fence.i
  .globl patch_site
patch_site:
  addi  a0, a0, 0
  add   a1, a1, a0
  xor   a2, a2, a1
  addi  a3, a3, 1
  ret

fence_return:
  addi  s0, s0, 1
  bne   s0, s1, fence_loop
  .option pop

  program_exit
  skip_handler
  program_data
