/* ============================================================================
 * vsetloop.S
 * Short loops of vsetvl and a vector add
 * ============================================================================ */

#include "common.h"

/* vtype of e32 with ta and ma at LMUL 1 */
#define VTYPE_M1        0xD0

  program_start

  li    a0, 64
  li    a1, VTYPE_M1
  vsetvli t0, a0, e32, m1, ta, ma

  /* The vsetvl keeps the vtype */
  li    s0, 0
  li    s1, 12
  .balign 32
  .globl same_loop
same_loop:
  vsetvl t0, a0, a1
  vadd.vv v8, v16, v24
  addi  s0, s0, 1
  bne   s0, s1, same_loop

  /* The vsetvl changes LMUL between 1 and 2 */
  li    s0, 0
  .balign 32
  .globl change_loop
change_loop:
  andi  t2, s0, 1
  add   a2, a1, t2
  vsetvl t0, a0, a2
  vadd.vv v8, v16, v24
  addi  s0, s0, 1
  bne   s0, s1, change_loop

  program_exit
  skip_handler
  program_data
