/* ============================================================================
 * ucvloop.S
 * Strip-mined vector loops of one and of two vtypes
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 300
  la    s2, vector_data

  /* 64 elements of 32 bits, sixteen strips at VLEN 128 */
outer:
  li    a0, 64
  mv    a1, s2
  addi  a2, s2, 256
  addi  a3, s2, 512
  j     strip_head

  .option push
  .option norvc
  .balign 64
  .globl strip_head
strip_head:
  vsetvli t0, a0, e32, m1, ta, ma
  vle32.v v8, (a1)
  vle32.v v16, (a2)
  vadd.vv v24, v8, v16
  vmul.vv v24, v24, v8
  vsub.vv v16, v24, v16
  vand.vv v8, v8, v16
  vor.vv  v24, v24, v8
  .globl strip_second
strip_second:
  vxor.vv v24, v24, v16
  vse32.v v24, (a3)
  slli  t1, t0, 2
  add   a1, a1, t1
  add   a2, a2, t1
  add   a3, a3, t1
  sub   a0, a0, t0
  bnez  a0, strip_head
  .option pop

  addi  s0, s0, -1
  bnez  s0, outer

  /* 64 elements of 16 bits widened to 32 bits, two vtypes per strip */
  li    s0, 300
wide_outer:
  li    a0, 64
  mv    a1, s2
  addi  a2, s2, 256
  addi  a3, s2, 512
  j     wide_head

  .option push
  .option norvc
  .balign 64
  .globl wide_head
wide_head:
  vsetvli t0, a0, e16, m1, ta, ma
  vle16.v v8, (a1)
  vle16.v v9, (a2)
  vadd.vv v10, v8, v9
  vxor.vv v11, v10, v8
  slli  t1, t0, 1
  add   a1, a1, t1
  add   a2, a2, t1
  .globl wide_second
wide_second:
  vsetvli zero, zero, e32, m2, ta, ma
  vsext.vf2 v12, v11
  vadd.vv v14, v12, v12
  vse32.v v14, (a3)
  slli  t1, t0, 2
  add   a3, a3, t1
  sub   a0, a0, t0
  bnez  a0, wide_head
  .option pop

  addi  s0, s0, -1
  bnez  s0, wide_outer
  program_exit
  skip_handler

  .section .data
  .balign 64
vector_data:
  .space 768

  program_data
