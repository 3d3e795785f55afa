/* ============================================================================
 * ucoverlap.S
 * Window entered both at parcel 0 and by a straddling instruction
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 400
  li    a0, 3
  li    a5, 0
  j     overlap_loop

  /* Odd passes jump to the window at parcel 0, where the upper half of the
     straddling addi decodes as c.addi a5, 1. Even passes run into it from
     the window before, whose CSR read keeps that window on the decoders. */
  .balign 64
overlap_loop:
  andi  t0, s0, 1
  bnez  t0, 1f
  j     overlap_prev
1:
  j     overlap_straddle + 2

  .balign 64
  .globl overlap_prev
overlap_prev:
  .option push
  .option norvc
  csrr  t3, mscratch
  addi  a2, a2, 1
  addi  a3, a3, 2
  xor   a4, a2, a3
  or    a6, a2, a3
  and   a7, a2, a3
  sub   t1, a3, a2
  .option pop
  c.addi a4, 1
  .option push
  .option norvc
  .globl overlap_straddle
overlap_straddle:
  addi  a1, a0, 120
  .globl overlap_body
overlap_body:
  add   t4, a5, a1
  addi  s0, s0, -1
  bnez  s0, overlap_loop
  .option pop

  program_exit
  skip_handler
  program_data
