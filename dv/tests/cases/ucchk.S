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
  j     patch_loop

  /* Three passes after a refetch that changes nothing, then three after
     the patch */
  .balign 64
patch_loop:
  li    s2, 3
  li    s3, 0
  j     probe_site
after_passes:
  bnez  s3, next_patch
  li    s2, 3
  li    s3, 1
  /* addi a0, a0, s0 written over the instruction at patch_site */
  la    t0, patch_site
  slli  t1, s0, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  j     refetch_site
next_patch:
  addi  s0, s0, 1
  bne   s0, s1, patch_loop
  j     check_done

  .balign 64
  .globl probe_site
probe_site:
  csrw  mscratch, s0
  j     patch_site

  /* The patch refetch targets the first window of the next line */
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
  j     after_passes
  .option pop

check_done:
  program_exit
  skip_handler
  program_data
