/* ============================================================================
 * ucvret.S
 * Cached vector window after vsetvl under four vtypes
 * ============================================================================ */

#include "common.h"

/* vtype of e32 with ta and ma at LMUL 1, 4 and 8 */
#define VTYPE_M1        0xD0
#define VTYPE_M4        0xD2
#define VTYPE_M8        0xD3

  program_start

  li    s0, 0
  li    s1, 40
  li    a0, 64
  li    a1, VTYPE_M1
  li    a2, VTYPE_M4
  li    a3, VTYPE_M8

  .balign 64
pass:
  vsetvli t0, a0, e32, m1, ta, ma
  call  vector_body

  /* The same window after a vsetvl, under a returned vtype */
  vsetvl t0, a0, a1
  call  vector_body
  vsetvl t0, a0, a2
  call  vector_body

  /* The return of the vsetvl arrives after the younger vsetvli */
  vsetvl t0, a0, a3
  vsetvli t0, a0, e32, m2, ta, ma
  call  vector_body

  addi  s0, s0, 1
  bne   s0, s1, pass

  program_exit
  skip_handler

  /* Sixteen iterations per call, so that the later ones follow the return */
  .balign 32
  .globl vector_body
vector_body:
  li    t1, 16
  .globl vector_loop
vector_loop:
  vadd.vv v8, v16, v24
  vxor.vv v16, v16, v8
  addi  t1, t1, -1
  bnez  t1, vector_loop
  ret

  program_data
