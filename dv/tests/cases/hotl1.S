/* ============================================================================
 * hotl1.S
 * Hot loop of 73 uops in 5 blocks, written by long_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 2444
  j     loop_head

  .balign 64
  .option push
  .option norelax
  .option norvc
  .fill 20, 2, 0x0001
  /* block 0, 15 instructions */
  .globl loop_head
loop_head:
  sub   t2, a4, t0
  .option rvc
  c.mv  s7, s7
  c.sub a3, a4
  .option norvc
  xor   a5, t2, a1
  srli  a2, t4, 63
  .option rvc
  c.add t3, t3
  c.mv  s7, s4
  .option norvc
  xori  t3, s4, 62
  sltu  t1, s6, s5
  add   a4, a5, a2
  sltu  a1, t3, t2
  addiw a4, s6, -56
  mul   a3, s7, s4
  .option rvc
  c.add a2, s4
  c.bnez s0, block1
  .fill 24, 2, 0x0001
  /* block 1, 14 instructions */
  .globl block1
block1:
  c.sub a3, a3
  c.addi a1, 16
  .option norvc
  sltu  t0, t2, a5
  sltu  s7, t0, a1
  sltu  s5, t4, s4
  .option rvc
  c.xor a5, a3
  c.or  a3, a2
  .option norvc
  xor   a1, t1, t0
  mul   s6, a2, s4
  .option rvc
  c.or  a4, a5
  .option norvc
  sltu  t4, s6, t1
  .option rvc
  c.li  t0, 23
  c.li  a1, 20
  c.j   block2
  .fill 16, 2, 0x0001
  /* block 2, 12 instructions */
  .globl block2
block2:
  .option norvc
  mul   t4, a4, s7
  .option rvc
  c.add t4, a2
  .option norvc
  or    t0, t3, t3
  sub   a1, s5, a4
  .option rvc
  c.or  a5, a4
  .option norvc
  xori  a4, a5, 28
  xor   t0, t0, a2
  .option rvc
  c.sub a4, a4
  .option norvc
  add   t0, s5, a3
  add   s5, a5, s4
  xor   a1, a4, a1
  .option rvc
  c.bnez s0, block3
  .fill 34, 2, 0x0001
  /* block 3, 16 instructions */
  .globl block3
block3:
  .option norvc
  mul   t3, s7, s7
  or    a4, t0, s4
  srli  a2, s6, 4
  .option rvc
  c.add t1, s4
  .option norvc
  sub   a4, s5, a1
  add   a5, s5, s5
  addiw t3, t1, 51
  add   t4, a1, a5
  addi  a3, t1, -42
  sub   t1, a1, t0
  srli  s5, t2, 48
  sub   t2, t3, s7
  srli  t1, t4, 22
  sltu  s5, a1, a4
  mul   t1, s4, t1
  j     block4
  .fill 25, 2, 0x0001
  /* block 4, 16 instructions */
  .globl block4
block4:
  or    s7, t2, t1
  or    a3, t3, a2
  addi  s7, t1, 35
  xor   a3, t3, a1
  sltu  t4, a3, t1
  addi  a1, a1, 46
  or    s5, t2, s5
  addiw t1, a5, -60
  sub   s6, a5, a3
  addi  t0, a3, -62
  addi  t0, t0, -21
  addiw s5, a3, 0
  .option rvc
  c.add a3, a2
  c.sub a1, a1
  .option norvc
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
