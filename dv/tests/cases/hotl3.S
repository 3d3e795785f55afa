/* ============================================================================
 * hotl3.S
 * Hot loop of 59 uops in 4 blocks with a CSR read, written by long_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 3010
  j     loop_head

  .balign 64
  .option push
  .option norelax
  .option norvc
  /* block 0, 18 instructions */
  .globl loop_head
loop_head:
  xor   s7, t1, t1
  or    s7, a2, a1
  add   t3, a5, s6
  .option rvc
  c.xor a3, a2
  .option norvc
  add   a4, a4, s5
  .option rvc
  c.or  a2, a5
  .option norvc
  xor   a5, s6, t2
  .option rvc
  c.sub a3, a5
  .option norvc
  addi  s4, a3, -52
  .option rvc
  c.or  a5, a4
  .option norvc
  addi  t3, a4, 42
  mul   a4, t1, t4
  sltu  t0, t4, t4
  mul   s6, s6, t4
  .option rvc
  c.sub a1, a1
  .option norvc
  xori  t3, t2, 4
  srli  a1, a3, 54
  .option rvc
  c.j   block1
  .fill 33, 2, 0x0001
  /* block 1, 13 instructions */
  .globl block1
block1:
  .option norvc
  srli  a4, t3, 51
  xori  a2, a1, -50
  csrr  a1, mscratch
  srli  s4, s4, 35
  .option rvc
  c.or  a3, a1
  .option norvc
  addi  a2, s7, -59
  .option rvc
  c.sub a1, a2
  .option norvc
  addi  s6, s4, 16
  .option rvc
  c.addi s4, 18
  .option norvc
  mul   a4, a4, t2
  .option rvc
  c.xor a4, a2
  c.sub a4, a2
  c.j   block2
  .fill 32, 2, 0x0001
  /* block 2, 15 instructions */
  .globl block2
block2:
  c.addi t3, -27
  .option norvc
  add   s4, s5, a5
  srli  s7, a1, 63
  sub   t1, t4, t0
  addi  s4, a4, -63
  xor   t0, a5, t1
  mul   s6, t3, s4
  sub   t2, t3, a2
  sltu  a2, a1, a1
  addi  a2, s5, 10
  xori  t2, s4, 41
  .option rvc
  c.or  a4, a4
  .option norvc
  sub   a5, s6, t0
  srli  s4, a5, 42
  .option rvc
  c.j   block3
  .fill 26, 2, 0x0001
  /* block 3, 12 instructions */
  .globl block3
block3:
  c.add s6, s5
  .option norvc
  xor   s5, a4, t2
  srli  t2, s4, 39
  add   a4, t3, a5
  xori  s6, s6, -8
  addiw a1, s6, 7
  .option rvc
  c.addi a3, 27
  .option norvc
  addi  s6, a3, -46
  sub   a4, t2, a5
  addiw s4, t3, 33
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
