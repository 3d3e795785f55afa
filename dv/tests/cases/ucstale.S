/* ============================================================================
 * ucstale.S
 * Patched window behind a long run, reached through three short entries
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 24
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

  /* More uops than the queue holds, so delivery stalls ahead of the hops */
  .option push
  .option norvc
  .globl run_begin
run_begin:
  .fill 256, 4, 0x00000013
  .option pop

hop_loop:
  j     hop_first

  .balign 64
  .globl hop_first
hop_first:
  addi  a2, a2, 1
  j     hop_second

  .balign 32
hop_second:
  addi  a3, a3, 1
  j     patch_site

  .balign 64
  .globl patch_site
patch_site:
  .option push
  .option norvc
  addi  a0, a0, 0
  .option pop
  add   a1, a1, a0
  addi  s2, s2, -1
  bnez  s2, hop_loop
  addi  s0, s0, 1
  bne   s0, s1, patch_loop

  program_exit
  skip_handler
  program_data
