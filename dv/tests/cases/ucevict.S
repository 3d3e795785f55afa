/* ============================================================================
 * ucevict.S
 * Cached window evicted by eight lines of its set, then patched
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
  csrw  mscratch, t1
  li    s2, 3
cached_pass:
  call  patch_site
  addi  s2, s2, -1
  bnez  s2, cached_pass

  /* A refetch that changes nothing, so that the next calls are looked up
     after the window's fill */
  .globl probe_site
probe_site:
  csrw  mscratch, s0
  call  patch_site
  call  patch_site
  call  conflict_first
  call  conflict_first
  .globl evicted_pass
evicted_pass:
  call  patch_site
  addi  s0, s0, 1
  bne   s0, s1, patch_loop

  program_exit
  skip_handler

  /* The patched window and eight more lines of its I-cache set */
  .section .text.sets, "ax", @progbits
  .option push
  .option norvc
  .globl patch_site
patch_site:
  addi  a0, a0, 0
  add   a1, a1, a0
  ret

  .balign 4096
  .globl conflict_first
conflict_first:
  addi  a2, a2, 1
  j     conflict_2
  .balign 4096
conflict_2:
  addi  a2, a2, 2
  j     conflict_3
  .balign 4096
conflict_3:
  addi  a2, a2, 3
  j     conflict_4
  .balign 4096
conflict_4:
  addi  a2, a2, 4
  j     conflict_5
  .balign 4096
conflict_5:
  addi  a2, a2, 5
  j     conflict_6
  .balign 4096
conflict_6:
  addi  a2, a2, 6
  j     conflict_7
  .balign 4096
conflict_7:
  addi  a2, a2, 7
  j     conflict_8
  .balign 4096
conflict_8:
  addi  a2, a2, 8
  ret
  .option pop

  program_data
