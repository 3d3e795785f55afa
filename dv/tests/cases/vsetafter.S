/* ============================================================================
 * vsetafter.S
 * vsetvl that keeps the vtype after vsetvl of four LMULs
 * ============================================================================ */

#include "common.h"

/* vtype of e32 with ta and ma at LMUL 1, raised by the pass to 2, 4 and 8 */
#define VTYPE_M1        0xD0

  program_start

  li    s0, 0
  li    s1, 32
  li    a0, 64
  li    a1, VTYPE_M1

  .balign 64
pass:
  andi  t2, s0, 3
  add   a2, a1, t2
  j     vector_window

  .balign 32
vector_window:
  vsetvl t0, a0, a2
  addi  s2, s2, 1
  vadd.vv v8, v16, v24
  vxor.vv v16, v16, v8
  addi  s0, s0, 1
  bne   s0, s1, pass

  /* Twelve vsetvl that keep the vtype, each followed by a vector add */
  li    s0, 0
  li    s1, 12
  .globl tail_loop
tail_loop:
  vsetvl t0, a0, a1
  vadd.vv v8, v16, v24
  addi  s0, s0, 1
  bne   s0, s1, tail_loop

  program_exit
  skip_handler

  program_data
