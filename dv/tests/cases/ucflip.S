/* ============================================================================
 * ucflip.S
 * Unpredictable branches to a cached target whose branch flips
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 32
  li    s1, 0x2545F4914F6CDD1D
  li    s2, 0
  li    s5, 16

  /* Each phase runs 32 passes. The branch in the target window is taken
     in the first 16 and not taken in the last 16, and the fence.i at the
     end of a phase clears the cached copy of its short entry. */
phase:
  li    s4, 32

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
  bnez  t1, flip_target
  addi  s2, s2, 1
  j     join

  .option push
  .option norvc
  .balign 32
  .globl flip_target
flip_target:
  addi  s2, s2, 3
  addi  s3, s2, 7
  xor   s7, s2, s3
  .globl flip_branch
flip_branch:
  bgtu  s4, s5, join
  addi  s2, s2, 5
  or    s8, s2, s3
  and   s9, s8, s2
  sub   s10, s9, s3
  .option pop

  .balign 32
join:
  addi  s4, s4, -1
  bnez  s4, loop

  fence.i
  .globl phase_done
phase_done:
  addi  s0, s0, -1
  bnez  s0, phase

  program_exit
  skip_handler
  program_data
