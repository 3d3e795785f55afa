/* ============================================================================
 * ucvtype.S
 * Entry ending at a taken branch between two vsetvli, and a shared window
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 2000
  li    a0, 8
  vsetvli t1, a0, e32, m1, ta, ma
  j     vtype_head

  /* Taken on every fourth pass: the entry then ends after the LMUL 4
     vsetvli, and the shared window is reached at LMUL 4. The history holds
     one bit per entry, so the not-taken pass runs into the next window to
     leave a not-taken entry in it. Otherwise every entry of the loop ends
     taken, every pass sees the same history and the branch cannot be
     learned. */
  .balign 64
  .globl vtype_head
vtype_head:
  andi  t0, s0, 3
  vsetvli t1, a0, e32, m4, ta, ma
  .globl vtype_branch
vtype_branch:
  beqz  t0, vtype_target
  vsetvli t1, a0, e32, m1, ta, ma
  .balign 32
  j     vtype_join

  .balign 32
  .globl vtype_target
vtype_target:
  vadd.vv v8, v16, v24
  j     vtype_join

  /* Reached at LMUL 1 and at LMUL 4 */
  .balign 32
  .globl vtype_join
vtype_join:
  vadd.vv v8, v16, v24
  addi  s0, s0, -1
  bnez  s0, vtype_head

  program_exit
  skip_handler
  program_data
