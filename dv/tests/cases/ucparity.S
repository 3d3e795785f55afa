/* ============================================================================
 * ucparity.S
 * Cached window patched behind a parity error of its line
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 24
  li    a0, 0
  li    t2, 0x00050513

  .balign 64
patch_loop:
  call  patch_site
  call  patch_site

  /* The back end refetches after the CSR write, so the calls after it are
     looked up once the window's fill has committed */
  .globl warm_site
warm_site:
  csrw  mscratch, s0
  call  patch_site
  call  patch_site

  /* addi a0, a0, s0 + 1 written over the instruction at patch_site */
  la    t0, patch_site
  addi  t1, s0, 1
  slli  t1, t1, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  .globl refetch_site
refetch_site:
  csrw  mscratch, t1

  /* The probe shares the patched window but is never cached, so it is
     read from the I-cache */
  call  parity_probe
  call  patch_site
  addi  s0, s0, 1
  bne   s0, s1, patch_loop

  program_exit
  skip_handler

  .balign 64
  .option push
  .option norvc
  .globl patch_site
patch_site:
  addi  a0, a0, 0
  add   a1, a1, a0
  ret
  .balign 16
  .globl parity_probe
parity_probe:
  .globl probe_site
probe_site:
  csrr  t3, mscratch
  ret
  .option pop

  program_data
