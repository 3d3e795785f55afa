/* ============================================================================
 * uctrim.S
 * Branch that follows a random branch, with a stack adjustment behind it
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 3000
  li    s1, 0x2545F4914F6CDD1D
  li    s2, 0
  j     trim_loop

  .balign 64
trim_loop:
  /* xorshift step */
  slli  t0, s1, 13
  xor   s1, s1, t0
  srli  t0, s1, 7
  xor   s1, s1, t0
  slli  t0, s1, 17
  xor   s1, s1, t0
  andi  t1, s1, 1
  beqz  t1, trim_window
  addi  s2, s2, 1
  j     trim_window

  /* The branch repeats the random outcome, which the global history
     holds; the stack adjustment behind it is cut when it is taken */
  .balign 32
  .globl trim_window
trim_window:
  addi  s3, s2, 1
  .globl trim_branch
trim_branch:
  beqz  t1, trim_taken
  addi  sp, sp, -16
  sd    s3, 8(sp)
  ld    s4, 8(sp)
  addi  sp, sp, 16
  j     trim_next

  .balign 32
trim_taken:
  sd    s2, 0(sp)
  ld    s5, 0(sp)

trim_next:
  addi  s0, s0, -1
  bnez  s0, trim_loop

  program_exit
  skip_handler
  program_data
