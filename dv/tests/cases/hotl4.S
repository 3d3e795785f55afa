/* ============================================================================
 * hotl4.S
 * Hot loop of 61 uops in 4 blocks, sp moved by -16 a pass, written by long_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 2913
  j     loop_head

  .balign 64
  .option push
  .option norelax
  .option norvc
  .fill 4, 2, 0x0001
  /* block 0, 13 instructions */
  .globl loop_head
loop_head:
  sub   a1, s6, a3
  xor   a1, a1, a5
  xor   a3, a2, t1
  mul   t1, t0, t2
  .option rvc
  c.add a5, s4
  .option norvc
  srli  t3, a5, 60
  sltu  a4, a3, t0
  srli  a1, a3, 3
  or    t1, a5, a3
  xori  a2, s5, -4
  add   s6, s6, s5
  addiw s7, t2, -13
  .option rvc
  c.j   block1
  .fill 9, 2, 0x0001
  /* block 1, 16 instructions */
  .globl block1
block1:
  .option norvc
  addi  a3, t4, -35
  sub   t3, s6, s7
  add   a2, t0, s5
  .option rvc
  c.addi a1, 18
  .option norvc
  add   s4, t4, a5
  xori  t2, s6, -47
  addi  t0, a5, 34
  srli  t4, s6, 36
  .option rvc
  c.add t1, s7
  .option norvc
  or    a4, a1, a2
  xori  a5, a5, -30
  .option rvc
  c.sub a1, a4
  .option norvc
  or    t0, s7, a4
  .option rvc
  c.add s6, s6
  c.li  s4, -8
  .option norvc
  bnez  s0, block2
  .fill 24, 2, 0x0001
  /* block 2, 18 instructions */
  .globl block2
block2:
  addi  a5, s4, 34
  .option rvc
  c.mv  t1, t2
  c.or  a5, a1
  .option norvc
  sub   t3, t1, s4
  addiw a1, s7, -48
  .option rvc
  c.sub a4, a2
  c.add s5, t0
  .option norvc
  xori  t0, t4, 54
  sltu  s5, s4, a5
  srli  t0, t4, 31
  xor   t0, a4, a3
  xori  t4, t2, -12
  xori  a5, a3, 51
  or    t1, s4, s4
  addi  sp, sp, -16
  xori  t3, a3, -59
  or    s5, t2, t0
  bnez  s0, block3
  .fill 31, 2, 0x0001
  /* block 3, 14 instructions */
  .globl block3
block3:
  .option rvc
  c.sub a1, a2
  .option norvc
  addiw a5, t1, -28
  sub   a4, s5, t2
  srli  s5, t3, 39
  xori  a3, a3, 60
  sltu  t0, a1, s6
  .option rvc
  c.sub a5, a1
  c.sub a4, a5
  .option norvc
  or    s6, t0, t3
  sub   t3, a5, t0
  xor   a1, t0, a3
  addi  a5, s7, 22
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
