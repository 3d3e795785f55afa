/* ============================================================================
 * hotl6.S
 * Hot loop of 206 uops around an inner loop of 16 uops, written by long_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 905
  j     loop_head

  .balign 64
  .option push
  .option norelax
  .option norvc
  .fill 31, 2, 0x0001
  /* block 0, 15 instructions */
  .globl loop_head
loop_head:
  xori  t4, t0, 58
  addi  a2, s6, -24
  addi  a2, a3, 16
  .option rvc
  c.addi a4, -7
  c.sub a4, a5
  .option norvc
  addiw s5, t2, 43
  mul   s5, a1, t2
  .option rvc
  c.sub a3, a4
  .option norvc
  addi  a5, s5, 6
  srli  t1, s4, 41
  xori  t4, a1, 58
  .option rvc
  c.li  s6, 8
  .option norvc
  addi  t2, t0, -12
  xori  t2, t3, -26
  .option rvc
  c.bnez s0, block1
  .fill 22, 2, 0x0001
  /* block 1, 13 instructions */
  .globl block1
block1:
  .option norvc
  add   t3, t0, t4
  .option rvc
  c.add t4, a2
  c.or  a3, a1
  c.mv  t4, t3
  c.add s6, a4
  .option norvc
  sub   a2, t4, a3
  .option rvc
  c.xor a3, a5
  c.add s6, s4
  .option norvc
  addiw a5, a1, 53
  srli  t0, a3, 36
  srli  t2, t0, 19
  .option rvc
  c.xor a5, a4
  .option norvc
  bnez  s0, block2
  .fill 31, 2, 0x0001
  /* block 2, 12 instructions */
  .globl block2
block2:
  xori  t1, t3, -18
  mul   t4, s7, a3
  .option rvc
  c.li  a2, 14
  c.xor a4, a2
  .option norvc
  mul   a4, a5, t4
  add   s5, t1, a3
  sub   a1, a4, t1
  .option rvc
  c.add s6, s5
  .option norvc
  mul   t1, t4, s5
  addiw s5, a3, 13
  li    s1, 8
  j     inner_head
  .fill 40, 2, 0x0001
  /* inner loop, 16 instructions, 8 trips */
  .globl inner_head
inner_head:
  .option rvc
  c.or  a4, a4
  .option norvc
  mul   t1, t3, a4
  xor   t4, t0, t0
  addi  t0, t4, -5
  addi  s4, a2, -57
  xori  t3, t3, 20
  addiw s5, a2, -47
  .option rvc
  c.addi s5, 21
  .option norvc
  addi  a3, a4, -42
  sub   t3, a4, a2
  addi  s1, s1, -1
  or    t1, s4, t1
  .option rvc
  c.addi t2, -7
  .option norvc
  sltu  s5, a4, s4
  xor   t2, a4, t1
  bnez  s1, inner_head
  /* rest of block 2, 12 instructions */
  xor   t0, s4, a4
  .option rvc
  c.li  t4, -20
  .option norvc
  srli  t0, a1, 25
  .option rvc
  c.addi a3, -28
  .option norvc
  xori  t2, a1, 20
  sltu  s5, t0, a1
  mul   s6, a1, t2
  srli  a1, a5, 48
  xori  a2, t4, -7
  add   a4, s5, a3
  addiw a5, a5, 4
  .option rvc
  c.j   block3
  .fill 48, 2, 0x0001
  /* block 3, 12 instructions */
  .globl block3
block3:
  c.li  s7, 0
  .option norvc
  add   t3, t3, s5
  .option rvc
  c.xor a1, a1
  .option norvc
  add   s5, t2, a5
  add   t4, t0, a2
  add   t3, t3, t2
  mul   t0, a2, a3
  xor   a3, a5, a3
  addiw s5, a1, -1
  mul   s4, t1, a4
  .option rvc
  c.mv  a3, a4
  .option norvc
  bnez  s0, block4
  .fill 34, 2, 0x0001
  /* block 4, 14 instructions */
  .globl block4
block4:
  mul   t1, a4, t0
  addiw s5, t3, 21
  .option rvc
  c.li  s7, -17
  .option norvc
  xor   a2, a4, t2
  xor   t3, s5, t3
  addiw t3, s7, 62
  xori  a5, a4, 19
  or    t4, s5, s5
  add   a4, a2, t1
  addi  a1, s6, -38
  sltu  t4, s5, s4
  or    a4, a5, a5
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
