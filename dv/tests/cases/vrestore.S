/* ============================================================================
 * vrestore.S
 * Mispredicted branch between a vsetvl and its vector uses
 * ============================================================================ */

#include "common.h"

/* vtype of e32 with ta and ma at LMUL 1, raised by the pass to 2, 4 and 8 */
#define VTYPE_M1        0xD0

  program_start

  li    s0, 0
  li    s1, 64
  li    a0, 64
  li    a1, VTYPE_M1
  li    s3, 0x2545F491

  .balign 64
pass:
  slli  t3, s3, 13
  xor   s3, s3, t3
  srli  t3, s3, 7
  xor   s3, s3, t3
  slli  t3, s3, 17
  xor   s3, s3, t3
  andi  t4, s3, 1
  andi  t2, s0, 3
  add   a2, a1, t2

  /* The branch carries the unknown vtype of the vsetvl, and its mispredict
     restores it after the return has arrived */
  vsetvl t0, a0, a2
  .globl restore_branch
restore_branch:
  beqz  t4, 1f
  addi  s2, s2, 1
1:
  vadd.vv v8, v16, v24
  vxor.vv v16, v16, v8
  addi  s0, s0, 1
  bne   s0, s1, pass

  program_exit
  skip_handler
  program_data
