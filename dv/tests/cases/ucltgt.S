/* ============================================================================
 * ucltgt.S
 * Unpredictable branches to a cached window of 22 uops
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 400
  li    s1, 0x2545F4914F6CDD1D
  li    s2, 0
  li    a0, 32
  vsetvli t3, a0, e32, m8, ta, ma
  vmv.v.i v8, 1
  vmv.v.i v16, 2
  vmv.v.i v24, 3

  .option push
  .option norvc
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
  bnez  t1, long_target
  addi  s2, s2, 1
  j     next

  /* Two scalar uops lead, so that the legacy group reaches the merge
     early, and two vector adds at LMUL 8 fill the cached entry to 22 uops,
     three beats of the uop cache */
  .balign 32
  .globl long_target
long_target:
  addi  s2, s2, 3
  addi  s4, s2, 7
  vadd.vv v8, v8, v16
  vadd.vv v16, v16, v24
  addi  s5, s4, 1
  addi  s6, s5, 2
  addi  s7, s6, 3
  addi  s8, s7, 4

next:
  addi  s0, s0, -1
  .globl warm_done
warm_done:
  bnez  s0, loop
  .option pop

  program_exit
  skip_handler
  program_data
