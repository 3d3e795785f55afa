/* ============================================================================
 * uccarry.S
 * Straddling instruction across two lines, its first half patched
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 32
  li    a0, 0
  li    a1, 0

  .balign 64
patch_loop:
  /* First half of addi a0 or addi a1, a0, 1, by the parity of the pass */
  la    t0, patch_site
  andi  t1, s0, 1
  slli  t1, t1, 7
  addi  t1, t1, 0x513
  sh    t1, 0(t0)
  .globl refetch_site
refetch_site:
  csrw  mscratch, t1
  li    s2, 4
  j     carry_window

  /* The last window of line A ends with the first half of the patched
     instruction, whose second half opens line B */
  .balign 64
  .fill 8, 4, 0x00000013
carry_window:
  .option push
  .option norvc
  addi  a2, a2, 1
  addi  a3, a3, 2
  xor   a4, a2, a3
  or    a5, a2, a3
  and   a6, a2, a3
  sub   a7, a3, a2
  add   t2, a2, a3
  .option pop
  c.addi a2, 1
  .option push
  .option norvc
  .globl patch_site
patch_site:
  addi  a0, a0, 1
  add   t3, t3, a0
  add   t4, t4, a1
  addi  s2, s2, -1
  bnez  s2, carry_window
  addi  s0, s0, 1
  bne   s0, s1, patch_loop
  .option pop

  program_exit
  skip_handler
  program_data
