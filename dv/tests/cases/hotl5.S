/* ============================================================================
 * hotl5.S
 * Hot loop of 57 uops in 4 blocks with a vsetvl, written by long_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 3113
  li    a6, 64
  li    a7, 0xD0
  vsetvli t5, a6, e32, m1, ta, ma
  j     loop_head

  .balign 64
  .option push
  .option norelax
  .option norvc
  .fill 26, 2, 0x0001
  /* block 0, 14 instructions */
  .globl loop_head
loop_head:
  or    t0, s5, a1
  addi  t3, s6, 53
  .option rvc
  c.add a2, s4
  c.mv  s7, t0
  .option norvc
  addiw t1, a4, -47
  mul   a5, t0, a1
  vsetvl t5, a6, a7
  addi  t0, a5, -33
  sub   a1, a3, a3
  mul   s5, t1, a1
  xor   s7, a4, s7
  sltu  a5, t3, s4
  add   s6, t4, t2
  j     block1
  .fill 17, 2, 0x0001
  /* block 1, 12 instructions */
  .globl block1
block1:
  sltu  t3, t3, a1
  or    s7, a4, t3
  addiw t4, a4, -35
  add   a1, s4, a4
  xori  t0, a5, -61
  .option rvc
  c.li  t3, -18
  .option norvc
  addi  a4, s5, -26
  addi  t4, t0, -24
  mul   t1, t1, a2
  addiw t1, t0, 45
  srli  a3, t3, 0
  bnez  s0, block2
  .fill 4, 2, 0x0001
  /* block 2, 18 instructions */
  .globl block2
block2:
  .option rvc
  c.or  a4, a5
  .option norvc
  xor   t3, a4, t0
  add   s7, s5, a5
  .option rvc
  c.xor a2, a1
  .option norvc
  srli  t3, t3, 16
  .option rvc
  c.sub a3, a3
  c.xor a3, a1
  c.sub a4, a2
  .option norvc
  add   a4, t0, t1
  addi  t0, s7, 62
  vadd.vv v8, v16, v24
  mul   t1, t3, a2
  addi  s5, a5, 60
  add   a5, s7, t4
  srli  a3, a2, 58
  addi  a1, t2, 54
  .option rvc
  c.xor a3, a2
  .option norvc
  bnez  s0, block3
  .fill 21, 2, 0x0001
  /* block 3, 13 instructions */
  .globl block3
block3:
  sltu  a3, t0, s4
  addiw t3, t2, 39
  add   t4, a5, a4
  add   t4, s7, t1
  sub   t3, t0, a1
  or    t1, t3, a5
  sub   t1, a5, a3
  .option rvc
  c.li  a1, -17
  c.sub a1, a3
  c.xor a2, a4
  .option norvc
  addiw a4, a5, 22
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
