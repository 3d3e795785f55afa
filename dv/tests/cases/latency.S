/* ============================================================================
 * latency.S
 * Unpredictable branches to warm targets, one of them straddling
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 160
  li    s1, 0x2545F4914F6CDD1D
  li    s2, 0

  .balign 64
loop:
  /* xorshift step */
  slli  t0, s1, 13
  xor   s1, s1, t0
  srli  t0, s1, 7
  xor   s1, s1, t0
  slli  t0, s1, 17
  xor   s1, s1, t0

  andi  t1, s1, 1
  bnez  t1, hit_target
  addi  s2, s2, 1
  addi  s3, s2, 5
  j     join

  .balign 32
  .globl hit_target
hit_target:
  addi  s2, s2, 3
  addi  s4, s2, 7

join:
  andi  t2, s1, 2
  bnez  t2, straddle_target
  addi  s2, s2, 11
  j     next

  /* A 32-bit instruction in the last parcel of a window */
  .balign 32
  .space 30
  .globl straddle_target
straddle_target:
  .option push
  .option norvc
  addi  s5, s2, 13
  .option pop
  addi  s2, s2, 2

next:
  addi  s0, s0, -1
  .globl warm_done
warm_done:
  bnez  s0, loop

  program_exit
  skip_handler
  program_data
