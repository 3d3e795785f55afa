/* ============================================================================
 * hotl2.S
 * Hot loop of 200 uops in 12 blocks, written by long_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 930
  j     loop_head

  .balign 64
  .option push
  .option norelax
  .option norvc
  .fill 4, 2, 0x0001
  /* block 0, 14 instructions */
  .globl loop_head
loop_head:
  .option rvc
  c.xor a2, a4
  .option norvc
  add   t0, a1, t4
  srli  s5, a3, 22
  addiw a4, s7, 19
  srli  a1, s5, 8
  .option rvc
  c.or  a1, a2
  .option norvc
  sltu  t0, t3, t4
  sub   t0, a1, a4
  add   t3, s4, s6
  addi  a4, s7, -5
  .option rvc
  c.add a3, t4
  c.sub a2, a4
  c.mv  a5, s4
  c.bnez s0, block1
  .fill 15, 2, 0x0001
  /* block 1, 18 instructions */
  .globl block1
block1:
  .option norvc
  sub   s5, s5, t1
  .option rvc
  c.add s6, s5
  .option norvc
  xor   a2, a3, t1
  .option rvc
  c.addi a3, -26
  c.or  a5, a1
  c.mv  s5, s7
  .option norvc
  xor   t2, a4, a3
  or    t4, t1, s6
  sub   s6, a2, t1
  srli  s5, t1, 5
  xor   t0, s6, s6
  addiw t0, t0, -61
  mul   s6, t0, a1
  sltu  a4, t1, s5
  .option rvc
  c.addi s4, 11
  .option norvc
  or    a3, s7, a1
  mul   s7, a5, a2
  .option rvc
  c.j   block2
  .fill 51, 2, 0x0001
  /* block 2, 17 instructions */
  .globl block2
block2:
  .option norvc
  addi  a3, t3, 13
  xori  s7, s6, 19
  .option rvc
  c.xor a3, a4
  .option norvc
  add   s4, t0, t0
  addiw a5, s4, 1
  addi  t4, s6, -38
  .option rvc
  c.addi a5, -12
  .option norvc
  sltu  a4, a3, t2
  .option rvc
  c.add s6, t4
  .option norvc
  xor   s5, a5, a2
  sltu  a1, a5, a1
  sub   a4, a5, t4
  or    a4, a4, t2
  xori  s6, t3, 50
  xori  a3, t4, -6
  mul   t1, a1, t1
  j     block3
  .fill 18, 2, 0x0001
  /* block 3, 15 instructions */
  .globl block3
block3:
  addiw a2, a3, 12
  mul   t2, a2, t1
  addiw t4, a1, -3
  add   s7, t2, t1
  addiw t3, t1, -35
  xor   t3, a5, a5
  .option rvc
  c.or  a5, a5
  .option norvc
  addi  s7, t0, 19
  sltu  s5, a2, s7
  xor   t3, s5, a2
  addiw t0, a1, 11
  .option rvc
  c.or  a1, a2
  .option norvc
  or    s4, t1, a1
  add   a3, t3, a4
  .option rvc
  c.bnez s0, block4
  .fill 52, 2, 0x0001
  /* block 4, 15 instructions */
  .globl block4
block4:
  .option norvc
  add   t1, a1, a5
  .option rvc
  c.li  a2, 9
  .option norvc
  xor   s5, t3, s7
  srli  t1, a2, 36
  sltu  a1, s4, a1
  sub   a1, t1, s5
  .option rvc
  c.or  a4, a2
  c.add t3, a1
  .option norvc
  addiw a4, s4, -20
  srli  a3, s7, 22
  mul   s6, s4, a3
  sltu  a1, t4, t4
  .option rvc
  c.or  a3, a3
  .option norvc
  sub   t0, s5, s6
  bnez  s0, block5
  .fill 36, 2, 0x0001
  /* block 5, 19 instructions */
  .globl block5
block5:
  or    a4, a4, s5
  .option rvc
  c.mv  t0, s5
  .option norvc
  addiw a1, a2, 52
  addiw a5, t0, 25
  .option rvc
  c.addi a3, -3
  .option norvc
  add   t1, t1, t1
  add   t3, t4, t1
  xori  t2, a5, -62
  srli  t1, s4, 46
  addi  s5, t3, 35
  sltu  a5, t4, t2
  or    t1, a4, t0
  .option rvc
  c.xor a5, a4
  .option norvc
  xori  a5, a4, -10
  addi  a4, a5, 46
  xori  a3, s7, 22
  addiw a3, a5, -47
  .option rvc
  c.or  a4, a3
  .option norvc
  j     block6
  .fill 20, 2, 0x0001
  /* block 6, 17 instructions */
  .globl block6
block6:
  addi  s4, t3, 57
  .option rvc
  c.li  a5, 10
  c.addi t0, 20
  .option norvc
  mul   t3, t2, t3
  sub   t2, a1, s7
  addiw a3, t2, -42
  .option rvc
  c.xor a4, a4
  .option norvc
  srli  a4, s7, 47
  sub   s4, a4, a1
  addi  t3, t0, -62
  .option rvc
  c.add a3, a2
  .option norvc
  add   s5, s4, a2
  sub   s4, a4, s6
  .option rvc
  c.mv  a5, s7
  c.sub a1, a5
  .option norvc
  addiw s4, t2, -29
  bnez  s0, block7
  .fill 39, 2, 0x0001
  /* block 7, 12 instructions */
  .globl block7
block7:
  add   s7, t4, t0
  .option rvc
  c.xor a2, a5
  .option norvc
  xori  s4, s5, 11
  .option rvc
  c.mv  a1, t0
  .option norvc
  srli  t4, t3, 48
  or    t0, a1, a4
  mul   a2, a5, s4
  mul   a1, a5, t2
  addiw s4, t0, 56
  mul   s6, t2, t2
  xor   s7, s4, t2
  bnez  s0, block8
  .fill 37, 2, 0x0001
  /* block 8, 18 instructions */
  .globl block8
block8:
  add   a2, s7, t1
  .option rvc
  c.mv  t4, t1
  .option norvc
  add   s4, s6, s6
  srli  a2, t3, 19
  sltu  s4, t3, a3
  or    s5, s7, t1
  add   s4, t3, a4
  addiw a5, t4, 0
  mul   t0, t2, t3
  mul   t3, s6, a2
  addiw t1, a5, -12
  .option rvc
  c.xor a1, a2
  .option norvc
  xori  a2, a1, 33
  or    s5, s7, t2
  addi  t4, a5, -14
  xor   t1, t2, t1
  addiw t3, t3, -48
  .option rvc
  c.j   block9
  .fill 37, 2, 0x0001
  /* block 9, 20 instructions */
  .globl block9
block9:
  c.addi t3, 14
  .option norvc
  xor   a1, a1, a1
  .option rvc
  c.addi t0, 31
  .option norvc
  addi  a2, a4, -3
  add   t3, t4, s4
  .option rvc
  c.sub a1, a1
  .option norvc
  xori  t3, t3, 5
  add   s7, t3, a1
  .option rvc
  c.add t0, t0
  c.sub a5, a5
  c.mv  a4, s7
  c.addi a3, -14
  .option norvc
  add   a3, a5, t2
  add   t1, s6, a5
  or    t0, a1, t1
  xor   t1, t0, a2
  .option rvc
  c.add s4, s7
  .option norvc
  addiw t4, s7, 10
  xori  s5, t2, 43
  .option rvc
  c.bnez s0, block10
  .fill 46, 2, 0x0001
  /* block 10, 17 instructions */
  .globl block10
block10:
  .option norvc
  or    s4, t3, t0
  .option rvc
  c.sub a4, a3
  .option norvc
  or    s7, t3, s6
  or    t2, a3, s5
  mul   t2, s5, a4
  .option rvc
  c.mv  a5, t1
  .option norvc
  mul   a4, t3, a2
  addiw t2, a2, 8
  add   s5, s7, a4
  add   t4, t2, t2
  .option rvc
  c.addi t4, 2
  .option norvc
  sltu  s7, t4, t4
  or    t0, a3, a4
  addiw s6, a4, -33
  addiw a3, t4, -63
  sltu  s7, a4, t2
  .option rvc
  c.j   block11
  .fill 33, 2, 0x0001
  /* block 11, 18 instructions */
  .globl block11
block11:
  .option norvc
  addiw a5, a4, -43
  sltu  t2, t2, s5
  addiw a1, a4, 26
  sltu  s5, s5, t4
  or    a3, s5, a1
  xor   a3, s5, t4
  .option rvc
  c.sub a1, a3
  .option norvc
  addi  s4, a2, -40
  srli  t0, s7, 42
  addi  a5, a4, -59
  srli  a2, s6, 53
  xor   a3, a5, s7
  xor   s6, s4, a2
  xor   a3, a2, t2
  add   s7, a4, s6
  sub   a4, s6, a5
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
