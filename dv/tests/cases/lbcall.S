/* ============================================================================
 * lbcall.S
 * Loop with a call, left by a mispredict of its closing branch
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 150
  li    s2, 0x2545F4914F6CDD1D
  j     call_outer

  .balign 64
call_outer:
  /* xorshift step, trip count 8 to 15 */
  slli  t0, s2, 13
  xor   s2, s2, t0
  srli  t0, s2, 7
  xor   s2, s2, t0
  slli  t0, s2, 17
  xor   s2, s2, t0
  andi  s1, s2, 7
  addi  s1, s1, 8
  j     call_head

  .balign 32
  .globl call_head
call_head:
  addi  a1, a1, 1
  call  call_leaf
  add   a3, a1, a2
  addi  s1, s1, -1
  .globl call_close
call_close:
  bnez  s1, call_head
  addi  s0, s0, -1
  bnez  s0, call_outer
  j     call_end

  .balign 32
call_leaf:
  addi  a2, a2, 2
  ret

call_end:
  program_exit
  skip_handler
  program_data
