/* ============================================================================
 * ucstraddle.S
 * Straddling instructions at a uop-cache to legacy switch and a loop head
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 300
  li    s1, 300
  li    a1, 1
  li    a2, 2
  j     switch_head

  /* The first window is cacheable and ends with the first half of an
     addi; the second holds a CSR read, which is never cached */
  .balign 64
  .globl switch_head
switch_head:
  .option push
  .option norvc
  addi  a3, a1, 1
  addi  a4, a2, 2
  xor   a5, a3, a4
  or    a6, a3, a2
  and   a7, a4, a1
  sub   t0, a5, a6
  add   t1, a7, a3
  .option pop
  c.addi a1, 1
  .option push
  .option norvc
  .globl switch_straddle
switch_straddle:
  addi  t2, a1, 5
  csrr  t3, mscratch
  add   t4, t2, t3
  addi  s0, s0, -1
  bnez  s0, switch_head
  .option pop

  /* Loop whose head is a 32-bit instruction in the last parcel */
  j     straddle_head
  .balign 32
  .option push
  .option norvc
  .fill 7, 4, 0x00000013
  .option pop
  c.nop
  .globl straddle_head
straddle_head:
  .option push
  .option norvc
  addi  a5, a2, 7
  add   a6, a5, a1
  xor   a7, a6, a2
  addi  s1, s1, -1
  bnez  s1, straddle_head
  .option pop

  program_exit
  skip_handler
  program_data
