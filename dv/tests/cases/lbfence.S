/* ============================================================================
 * lbfence.S
 * Loop patched and flushed by fence.i in its own line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s2, 30
  li    a0, 0
  li    t2, 0x00050513
  la    t0, loop_patch
  j     fence_outer

  .option push
  .option norvc
  .balign 64
fence_outer:
  /* addi a0, a0, s0 written over the instruction at loop_patch */
  slli  t1, s0, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  fence.i
  li    s1, 20
  .globl fence_head
fence_head:
  addi  a3, a3, 1
  .globl loop_patch
loop_patch:
  addi  a0, a0, 0
  addi  s1, s1, -1
  bnez  s1, fence_head
  addi  s0, s0, 1
  bne   s0, s2, fence_outer
  .option pop

  program_exit
  skip_handler
  program_data
