/* ============================================================================
 * ucvtag.S
 * vsetvl followed by a cached vector window and eight younger vsetvl
 * ============================================================================ */

#include "common.h"

/* vtype of e32 with ta and ma at LMUL 1, 2 and 4 */
#define VTYPE_M1        0xD0
#define VTYPE_M2        0xD1
#define VTYPE_M4        0xD2

  program_start

  li    s0, 96
  li    a0, 64
  li    s1, VTYPE_M2
  li    s2, VTYPE_M1
  li    s6, VTYPE_M2 ^ VTYPE_M4
  li    s5, 0x2545F4914F6CDD1D

  .balign 64
pass:
  /* xorshift bit for the branch of the window, LMUL 2 and 4 in turn */
  slli  t3, s5, 13
  xor   s5, s5, t3
  srli  t3, s5, 7
  xor   s5, s5, t3
  slli  t3, s5, 17
  xor   s5, s5, t3
  andi  t2, s5, 1
  xor   s1, s1, s6
  vsetvli t0, a0, e32, m1, ta, ma

  .globl slow_vsetvl
slow_vsetvl:
  vsetvl t0, a0, s1
  call  vector_window
  vadd.vv v8, v16, v24

  /* Eight younger vsetvl, each followed by a vector add */
  .rept 8
  vsetvl t0, a0, s2
  vadd.vv v8, v16, v24
  .endr

  addi  s0, s0, -1
  bnez  s0, pass
  program_exit
  skip_handler

  .balign 32
  .globl vector_window
vector_window:
  addi  a1, a1, 1
  xor   a2, a2, a1
  .globl window_branch
window_branch:
  beqz  t2, 1f
  addi  a3, a3, 3
1:
  .globl window_vector
window_vector:
  vadd.vv v4, v12, v20
  addi  a4, a4, 1
  ret

  program_data
