/* ============================================================================
 * straight.S
 * Mixed-length straight-line code run three times
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 3
  li    a1, 1
  li    a3, 3
  li    a4, 4

  /* Ten instructions, five of 16 and five of 32 bits, none of them a
     fusion pair or an sp access */
  .macro mixed_group
  addi  a1, a1, 1
  addi  a2, a3, 100
  xor   a3, a3, a4
  or    t0, t1, t2
  slli  a5, a5, 3
  sltu  t3, a1, a2
  mv    a6, a1
  add   t4, t1, t2
  andi  a4, a4, 7
  sub   t1, t2, t3
  .endm

  .balign 64
pass:
  .globl measure_begin
measure_begin:
  .rept 64
  mixed_group
  .endr
  .globl measure_end
measure_end:
  addi  s0, s0, -1
  bnez  s0, pass

  program_exit
  skip_handler
  program_data
