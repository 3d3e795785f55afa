/* ============================================================================
 * shapew2.S
 * Random-shape stress of rewritten loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 90
  li    s2, 1248014695
  li    s3, 0x5851f42d4c957f2d
  j     pass_head

  .balign 64
  .option push
  .option norvc
  .globl stress_begin
stress_begin:
  .globl pass_head
pass_head:
  /* block 0 */
  srli  s0, s2, 20
  andi  s0, s0, 3
  addi  s0, s0, 1
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  sub   t4, s6, a2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  t0, t2, 20
  .option rvc
  c.li  t1, -8
  .option norvc
  addiw s6, t4, 19
  xor   s4, s5, a7
  srli  a0, s2, 42
  andi  a0, a0, 1
  addi  t1, s4, 44
  addi  s5, a1, -40
  .option rvc
  c.xor a3, a3
  c.beqz a0, block0_out
  .option norvc
  or    a5, a2, s5
  srli  a0, s2, 28
  andi  a0, a0, 1
  .option rvc
  c.and a5, a4
  .option norvc
  sub   t2, a6, s2
  .option rvc
  c.li  a3, -28
  .option norvc
  sub   s6, a4, s6
  or    a6, a7, s6
  srli  a5, t2, 8
  .option rvc
  c.addi t4, -3
.Lsite0:
  .2byte 0xe105, 0x0001
  c.slli s6, 14
  .option norvc
  xori  t3, t0, -19
  slli  s4, s6, 30
.Lshape1:
  .option rvc
  c.nop
  .option norvc
  sub   t4, s4, s4
  addi  t0, s2, -27
  slli  a5, t3, 3
  .option rvc
  c.nop
  c.bnez s0, block0_head
block0_out:
  .option norvc
  or    t4, s2, a7
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  t2, t1, 26
  add   t2, a2, t0
  sub   t3, s6, s6
  sltu  a7, a2, s6
  .globl block1_head
block1_head:
  .option rvc
  c.addi a1, -6
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   a5, s7, a2
  sltu  t1, a4, a3
  .option rvc
  c.xor a2, a4
  .option norvc
  srli  a0, s2, 46
  andi  a0, a0, 1
  sub   a4, t0, a7
  add   a7, s6, a5
  .option rvc
  c.add a4, a1
  .option norvc
  xor   a5, s7, a5
  xori  a2, s6, 39
  .option rvc
  c.addi a4, -14
  .option norvc
  xori  a2, a4, -4
  sub   s4, s4, a5
  beqz  a0, .Lshape2
  addiw t2, s4, -2
  srli  a0, s2, 26
  andi  a0, a0, 1
  addiw a6, s7, -15
  .option rvc
  c.addi a7, -11
  c.add t2, t1
  .option norvc
  sltu  s4, a5, t1
  .option rvc
  c.xor a5, a3
  c.addi s6, 11
  .option norvc
  addiw a6, a1, -53
.Lsite1:
  .2byte 0x1763, 0x0005, 0x0001
  srli  s4, a4, 56
  or    a7, t2, s4
.Lshape2:
  add   t0, s5, s2
  sub   s7, t2, s6
  addiw t2, a5, -2
  .option rvc
  c.nop
  .option norvc
  sub   s7, a4, a2
  .option rvc
  c.bnez s0, block1_head
block1_out:
  .option norvc
  xor   t4, s4, a6
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .globl block2_head
block2_head:
  .option rvc
  c.and a2, a1
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.li  a1, -11
  .option norvc
  mul   a6, s2, a5
  srli  a0, s2, 49
  andi  a0, a0, 1
  addiw a5, a2, -34
  or    s7, s7, t2
  addiw a6, s7, -49
  sub   a3, t1, a6
  xori  t3, a2, -6
  .option rvc
  c.beqz a0, .Lshape3
  .option norvc
  slli  s5, t0, 18
  srli  a0, s2, 44
  andi  a0, a0, 1
  sltu  s4, t3, t0
  or    t2, s2, s5
  xor   a5, a1, s4
  addiw a6, t1, 62
.Lsite2:
  .2byte 0x18a1, 0x1363, 0x0205
  add   a5, s2, s4
  .option rvc
  c.xor a2, a2
  c.slli a1, 12
  .option norvc
  or    a7, s2, s7
  addiw t4, a6, 55
  .option rvc
  c.add t2, s6
  .option norvc
  add   s5, s6, t4
  xor   t4, s7, a2
  xor   t3, a3, a2
  .option rvc
  c.nop
  c.slli t0, 18
.Lshape3:
  c.mv  a7, a5
  .option norvc
  or    a5, t4, a1
  sltu  t3, t2, t4
  mul   a5, s5, s2
  .option rvc
  c.add s5, a2
  .option norvc
  slli  t4, a7, 21
  mul   t2, a3, t2
  .option rvc
  c.bnez s0, block2_head
block2_out:
  .option norvc
  addi  t4, a1, -56
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   a3, s6, t3
  srli  s4, s4, 8
  xor   t1, t2, s7
  .option rvc
  c.and a2, a1
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option norvc
  mul   a6, a4, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli a7, 48
  .option norvc
  sub   a6, t2, t3
  .option rvc
  c.mv  a3, a7
  .option norvc
  slli  t1, a2, 7
  add   a6, s5, s2
  .option rvc
  c.add a5, a7
  .option norvc
  srli  a3, s4, 22
  mul   s4, s2, t3
  add   a3, a4, s2
  sub   s5, a5, s6
  sltu  a6, t1, s2
  xor   s6, a4, a6
  addi  s6, a6, -50
  addi  a1, a5, 21
  xor   t0, s7, a3
  addiw a2, a7, 50
  addi  a4, t4, 17
  sltu  t2, a6, a2
  sltu  s6, a6, t1
  xor   a3, a1, a2
  sub   a3, a3, a5
  srli  a0, s2, 55
  andi  a0, a0, 1
  addiw a2, a5, 47
  or    a4, s7, t3
  .option rvc
  c.nop
  .option norvc
  srli  a5, a6, 32
  or    t0, a7, a2
  addiw t3, t2, 7
  srli  t1, s5, 43
  .option rvc
  c.beqz a0, block3_out
  .option norvc
  slli  a1, s2, 29
  srli  a0, s2, 23
  andi  a0, a0, 1
  .option rvc
  c.nop
  c.xor a2, a5
  .option norvc
  mul   t4, a7, s5
  .option rvc
  c.slli a6, 30
  .option norvc
  sltu  t1, a5, s4
  xori  t2, a3, -30
  xor   a1, a6, s7
.Lsite3:
  .2byte 0x1163, 0x0205, 0x0001
  addi  s6, s5, 6
  srli  s5, t3, 62
.Lshape4:
  mul   t0, t4, s4
  sltu  s7, t3, t4
  sub   a6, t3, a5
  sltu  a4, t2, a5
  bnez  s0, block3_head
block3_out:
  .option rvc
  c.and a3, a3
  /* block 4 */
  .option norvc
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  t0, t4, t3
  .option rvc
  c.add s6, t1
  c.slli t3, 29
  .option norvc
  slli  s6, a2, 48
  slli  a5, s5, 21
  .option rvc
  c.and a3, a4
  .globl block4_head
block4_head:
  .option norvc
  add   s4, a3, a4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 40
  andi  a0, a0, 1
  sub   t0, a2, t0
  .option rvc
  c.slli s7, 17
  c.beqz a0, .Lshape5
  .option norvc
  add   s6, a3, t4
  srli  a0, s2, 24
  andi  a0, a0, 1
  sub   a2, s7, a5
  .option rvc
  c.and a4, a2
  .option norvc
  xor   a2, a7, a6
  .option rvc
  c.slli a7, 54
  c.slli s5, 41
  .option norvc
  sltu  a3, s5, t0
.Lsite4:
  .2byte 0x0bf5, 0x1d63, 0x0005
  xori  a6, t1, 60
  srli  a7, s7, 6
  add   a3, s6, a3
  xori  t0, t1, -6
  addiw t3, a7, -8
  .option rvc
  c.li  t2, 13
.Lshape5:
  .option norvc
  or    a7, a6, a6
  bnez  s0, block4_head
block4_out:
  or    t4, a4, a4
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add a6, s5
  .option norvc
  xori  a4, s7, 26
  .option rvc
  c.and a2, a4
  c.nop
  .option norvc
  add   a6, s6, t4
  .option rvc
  c.mv  t3, a4
  .globl block5_head
block5_head:
  .option norvc
  add   t1, a4, a2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 57
  andi  a0, a0, 1
  .option rvc
  c.li  t0, -22
  c.li  t4, -1
  .option norvc
  mul   a4, a4, t3
  .option rvc
  c.xor a2, a1
  .option norvc
  mul   a2, s2, a1
  .option rvc
  c.and a5, a2
  .option norvc
  sub   t4, a4, t0
  .option rvc
  c.beqz a0, block5_out
  .option norvc
  addi  a1, t4, -29
  srli  a0, s2, 26
  andi  a0, a0, 1
  srli  s6, a1, 14
  sub   t1, t0, s4
.Lsite5:
  .2byte 0xe105, 0x0001
  .option rvc
  c.and a3, a5
  c.addi s6, 18
  c.and a2, a1
.Lshape6:
  .option norvc
  addi  t1, t0, 33
  slli  t4, s5, 41
  sub   t2, t2, s6
  .option rvc
  c.mv  a4, t3
  .option norvc
  or    s4, t2, t2
  bnez  s0, block5_head
block5_out:
  mul   s7, a4, a3
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    t0, t4, a1
  addiw a4, s4, -12
  .option rvc
  c.addi t1, -11
  .option norvc
  xori  t0, t0, 0
  .option rvc
  c.li  a2, -15
  c.slli t3, 26
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  .option norvc
  slli  s6, a6, 35
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   s6, s2, s2
  .option rvc
  c.xor a1, a1
  .option norvc
  srli  t2, s7, 44
  .option rvc
  c.xor a4, a2
  .option norvc
  srli  a0, s2, 54
  andi  a0, a0, 1
  mul   t0, a6, t3
  xor   a4, t4, a3
  .option rvc
  c.mv  a1, t1
  .option norvc
  xori  s4, a2, -25
  addi  s7, t0, 62
  .option rvc
  c.li  t3, -27
  .option norvc
  srli  s7, t3, 9
  .option rvc
  c.nop
  .option norvc
  beqz  a0, .Lshape7
  .option rvc
  c.mv  a6, a4
  .option norvc
  srli  a0, s2, 32
  andi  a0, a0, 1
  mul   s6, a6, a7
  xori  a7, s6, -49
  .option rvc
  c.and a1, a4
  c.li  t4, -24
  .option norvc
  mul   t3, a5, a6
  .option rvc
  c.and a3, a4
  c.xor a1, a3
.Lsite6:
  .2byte 0xe50d, 0x0001
  .option norvc
  addiw a4, t3, 32
  xor   a6, t2, a4
  add   a2, t4, a4
  .option rvc
  c.li  s4, -29
  .option norvc
  addi  t1, s7, 6
  sltu  t0, s7, t1
  srli  t1, a7, 11
  addi  a2, s2, 5
  sltu  t0, t4, t2
  sltu  a6, a1, s4
.Lshape7:
  srli  s4, t1, 24
  .option rvc
  c.nop
  .option norvc
  srli  t0, t4, 60
  mul   t4, a2, s7
  slli  s4, a4, 12
  .option rvc
  c.bnez s0, block6_head
block6_out:
  .option norvc
  srli  t3, t0, 35
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  t3, t3, 36
  slli  t0, a4, 18
  or    s7, t1, t3
  .option rvc
  c.xor a2, a3
  c.slli t0, 34
  c.li  a6, 14
  .option norvc
  srli  t1, t3, 13
  .globl block7_head
block7_head:
  .option rvc
  c.add a6, a2
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t2, t0, a4
  addi  a6, s5, 33
  mul   t2, t4, a4
  srli  a0, s2, 52
  andi  a0, a0, 1
  .option rvc
  c.and a4, a2
  .option norvc
  srli  a7, s2, 43
  srli  s4, t4, 62
  .option rvc
  c.li  s6, -8
  c.slli a3, 21
  .option norvc
  addi  a2, s4, -39
  sub   t0, t2, s4
  .option rvc
  c.addi a5, -6
  c.beqz a0, block7_out
  .option norvc
  addiw s5, a6, 50
  srli  a0, s2, 28
  andi  a0, a0, 1
  add   s5, s6, s6
  .option rvc
  c.slli s5, 29
  .option norvc
  xor   a5, a6, a6
  srli  a4, a4, 51
  addiw a1, t1, 31
  .option rvc
  c.add s5, a1
  c.and a2, a4
.Lsite7:
  .2byte 0xe105, 0x0001
  .option norvc
  addiw a2, t0, -4
  .option rvc
  c.addi t4, 31
  .option norvc
  xor   a5, t4, t2
  add   t4, a3, s7
.Lshape8:
  addiw a2, t4, -16
  addiw t0, s6, -60
  .option rvc
  c.add t1, a4
  .option norvc
  bnez  s0, block7_head
block7_out:
  addiw s5, a5, -24
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  s4, t1, 5
  or    a5, a3, s4
  .option rvc
  c.nop
  .option norvc
  slli  s5, a3, 2
  or    s7, t2, s4
  add   a5, a3, a7
  addiw a6, a4, -35
  .globl block8_head
block8_head:
  or    s6, t0, a4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.nop
  .option norvc
  srli  a0, s2, 57
  andi  a0, a0, 1
  slli  s5, s7, 54
  sub   a1, a7, a6
  slli  s7, a5, 10
  .option rvc
  c.li  a1, -25
  .option norvc
  xor   s7, t4, a5
  sub   a4, s5, s5
  add   a1, s6, t1
  .option rvc
  c.mv  a5, s5
  .option norvc
  beqz  a0, block8_out
  .option rvc
  c.xor a4, a1
  .option norvc
  srli  a0, s2, 25
  andi  a0, a0, 1
  .option rvc
  c.and a5, a4
  .option norvc
  mul   s4, a7, t4
  slli  a1, t1, 21
  mul   t4, t2, t4
  sub   t1, a1, a4
.Lsite8:
  .2byte 0x1163, 0x0205, 0x0001
  sltu  a3, t2, a5
  sltu  a7, t0, t1
  addi  a1, t0, -47
.Lshape9:
  srli  a4, a5, 54
  add   a5, a3, s6
  mul   a7, t4, t4
  .option rvc
  c.mv  a4, a3
  c.bnez s0, block8_head
block8_out:
  c.and a2, a3
  /* block 9 */
  .option norvc
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli a1, 16
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  addiw a7, a3, -51
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   t0, a5, t0
  sub   a6, a4, t3
  .option rvc
  c.xor a1, a3
  .option norvc
  srli  a0, s2, 59
  andi  a0, a0, 1
  sub   a2, a3, s4
  add   t2, s5, t3
  .option rvc
  c.addi s5, -11
  .option norvc
  addi  a2, t2, 10
  .option rvc
  c.beqz a0, block9_out
  .option norvc
  sub   a7, t4, a2
  srli  a0, s2, 45
  andi  a0, a0, 1
  .option rvc
  c.nop
  .option norvc
  xori  t0, t1, 14
  or    a1, a5, a4
  .option rvc
  c.nop
  .option norvc
  srli  a2, t2, 58
  or    s5, s2, t0
.Lsite9:
  .2byte 0x1063, 0x0205
  .option rvc
  c.slli t1, 48
  c.and a3, a3
  c.nop
  .option norvc
  addiw t3, t0, 2
  .option rvc
  c.addi s7, -3
  c.addi a7, 25
.Lshape10:
  .option norvc
  xori  t3, a1, -49
  xori  a6, s4, 38
  .option rvc
  c.slli s5, 39
  c.and a4, a1
  c.bnez s0, block9_head
block9_out:
  c.add s7, a2
  /* block 10 */
  .option norvc
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add a2, t0
  .option norvc
  sub   s5, s4, s6
  slli  a6, a4, 4
  .option rvc
  c.xor a5, a3
  c.mv  s7, t2
  .globl block10_head
block10_head:
  .option norvc
  mul   s5, t2, s5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi a3, -25
  c.nop
  .option norvc
  srli  a0, s2, 51
  andi  a0, a0, 1
  add   a6, t0, t4
  srli  a4, s4, 55
  beqz  a0, block10_out
  mul   a1, t0, s7
  srli  a0, s2, 42
  andi  a0, a0, 1
  sub   s5, t4, t4
  xor   s5, a5, s4
  or    s5, s7, s4
  .option rvc
  c.mv  t1, t2
  c.mv  a7, a5
.Lsite10:
  .2byte 0x1063, 0x0205, 0x0001
  .option norvc
  xori  a2, t0, -14
  xor   a7, a6, s6
.Lshape11:
  srli  a2, a1, 10
  sltu  t2, t1, t2
  addi  s6, s2, -20
  .option rvc
  c.li  a7, 30
  .option norvc
  bnez  s0, block10_head
block10_out:
  sub   t4, t2, s5
  /* block 11 */
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add t0, a4
  .globl block11_head
block11_head:
  .option norvc
  xor   a3, t2, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 52
  andi  a0, a0, 1
  slli  t3, s4, 52
  sltu  t2, a1, s2
  .option rvc
  c.nop
  .option norvc
  slli  s7, s5, 10
  sub   a1, s5, s2
  xor   a4, t2, s4
  .option rvc
  c.beqz a0, .Lshape12
  c.li  a7, -4
  .option norvc
  srli  a0, s2, 35
  andi  a0, a0, 1
  slli  t0, a4, 61
  xori  a3, a1, -48
  .option rvc
  c.and a1, a2
  .option norvc
  xor   s4, a2, a5
  .option rvc
  c.addi a6, 16
  .option norvc
  or    t2, t2, t1
  srli  t3, a7, 43
.Lsite11:
  .2byte 0xe105, 0x0001
  mul   s5, t0, t4
  add   a7, t0, s5
  or    a5, s2, a6
  sub   a6, a3, t3
  .option rvc
  c.addi s6, 20
  .option norvc
  mul   a1, a2, a4
  mul   a4, t2, a1
  .option rvc
  c.addi t0, -6
.Lshape12:
  .option norvc
  or    a1, a3, t1
  .option rvc
  c.slli a5, 43
  .option norvc
  xori  s4, t3, -60
  .option rvc
  c.mv  s7, a2
  c.nop
  c.slli t0, 8
  .option norvc
  or    s7, a1, t1
  xor   a7, s5, s7
  sub   a2, t0, s5
  xor   a6, a6, t2
  .option rvc
  c.bnez s0, block11_head
block11_out:
  c.mv  a2, a2
  /* block 12 */
  .option norvc
  srli  s0, s2, 32
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  t0, s5, 31
  slli  a5, t3, 0
  .option rvc
  c.add t0, t1
  .option norvc
  add   s4, s7, a6
  .option rvc
  c.li  t4, 31
  .globl block12_head
block12_head:
  .globl trap_site_4
trap_site_4:
  c.li  a5, 5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t2, s2, s4
  slli  a2, a7, 7
  srli  a0, s2, 38
  andi  a0, a0, 1
  beqz  a0, .Lshape13
  sub   s5, s2, a4
  srli  a0, s2, 34
  andi  a0, a0, 1
  addiw t4, s7, -57
  sub   a1, t3, a7
  .option rvc
  c.mv  s4, t4
  c.nop
  .option norvc
  or    a7, a2, s2
.Lsite12:
  .2byte 0x1163, 0x0205, 0x1315
  sltu  a1, t2, t3
  .option rvc
  c.add s7, s5
  .option norvc
  sltu  s4, a5, s6
  .option rvc
  c.addi t4, -16
  c.add t3, a3
  .option norvc
  xori  s6, t4, -54
  add   t2, t2, t0
  srli  s7, t2, 53
  .option rvc
  c.xor a2, a3
.Lshape13:
  .option norvc
  sltu  t4, a6, a4
  xori  a5, a2, -31
  srli  a2, t2, 33
  srli  s7, a7, 51
  xor   a5, s4, t4
  sltu  a3, t0, t1
  slli  s7, a7, 42
  .option rvc
  c.xor a4, a1
  .option norvc
  bnez  s0, block12_head
block12_out:
  slli  a4, a6, 48
  /* block 13 */
  srli  s0, s2, 39
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.addi t3, -16
  c.nop
  c.mv  a2, a1
  c.nop
  .option norvc
  addiw s4, t4, 60
  sub   a7, t1, s6
  addi  a5, s4, -37
  .globl block13_head
block13_head:
  .option rvc
  c.xor a3, a3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 60
  andi  a0, a0, 1
  .option rvc
  c.nop
  .option norvc
  beqz  a0, .Lshape14
  xor   a4, a5, s2
  srli  a0, s2, 34
  andi  a0, a0, 1
  addiw a4, t1, 57
  or    s6, t0, t3
  add   a1, t2, s4
  xori  t2, s5, 18
  .option rvc
  c.li  s4, 16
.Lsite13:
  .2byte 0x1263, 0x0205, 0x0793, 0x433a
  .option norvc
  add   t2, t0, s6
  .option rvc
  c.mv  t0, s6
  .option norvc
  srli  s4, s2, 33
  xori  a2, s7, 49
  xori  s7, t1, -8
  slli  s6, a3, 42
  sltu  a6, a1, s2
  .option rvc
  c.slli s5, 63
.Lshape14:
  c.nop
  .option norvc
  srli  a6, s5, 61
  bnez  s0, block13_head
block13_out:
  addi  s6, s4, -16
  /* pass loop */
  addi  s1, s1, -1
  mul   t4, a2, s6
  beqz  s1, pass_done
  /* site layouts of the next pass */
  la    t0, .Lsite0
  la    t1, .Llayout0
  srli  a0, s2, 24
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  la    t0, .Lsite1
  la    t1, .Llayout1
  srli  a0, s2, 25
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  la    t0, .Lsite2
  la    t1, .Llayout2
  srli  a0, s2, 26
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  la    t0, .Lsite3
  la    t1, .Llayout3
  srli  a0, s2, 27
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  la    t0, .Lsite4
  la    t1, .Llayout4
  srli  a0, s2, 28
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  la    t0, .Lsite5
  la    t1, .Llayout5
  srli  a0, s2, 29
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  la    t0, .Lsite6
  la    t1, .Llayout6
  srli  a0, s2, 30
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  la    t0, .Lsite7
  la    t1, .Llayout7
  srli  a0, s2, 31
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  la    t0, .Lsite8
  la    t1, .Llayout8
  srli  a0, s2, 32
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  la    t0, .Lsite9
  la    t1, .Llayout9
  srli  a0, s2, 33
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  la    t0, .Lsite10
  la    t1, .Llayout10
  srli  a0, s2, 34
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  la    t0, .Lsite11
  la    t1, .Llayout11
  srli  a0, s2, 35
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  la    t0, .Lsite12
  la    t1, .Llayout12
  srli  a0, s2, 36
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  la    t0, .Lsite13
  la    t1, .Llayout13
  srli  a0, s2, 37
  andi  a0, a0, 1
  slli  a0, a0, 3
  add   t1, t1, a0
  lhu   t2, 0(t1)
  sh    t2, 0(t0)
  lhu   t2, 2(t1)
  sh    t2, 2(t0)
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  lhu   t2, 6(t1)
  sh    t2, 6(t0)
  fence.i
  j     pass_head
  .globl stress_end
stress_end:
  .option pop

pass_done:
  program_exit
  skip_handler

  /* Handler of the traps that the back end injects */
  .balign 64
  .globl irq_handler
irq_handler:
  nop
  c.nop
  nop
  mret

  .section .data
  .balign 8
.Llayout0:
  .2byte 0xe105, 0x0001, 0x0001, 0x0001
  .2byte 0x0313, 0xae6e, 0x0001, 0x0001
.Llayout1:
  .2byte 0x1763, 0x0005, 0x0001, 0x0001
  .2byte 0x1e8d, 0x8293, 0x4285, 0x0001
.Llayout2:
  .2byte 0x18a1, 0x1363, 0x0205, 0x0001
  .2byte 0x8693, 0x4afa, 0xe115, 0x0001
.Llayout3:
  .2byte 0x1163, 0x0205, 0x0001, 0x0001
  .2byte 0x1ec1, 0x8313, 0xa28b, 0x0001
.Llayout4:
  .2byte 0x0bf5, 0x1d63, 0x0005, 0x0001
  .2byte 0x0b93, 0x3cab, 0xed01, 0x0001
.Llayout5:
  .2byte 0xe105, 0x0001, 0x0001, 0x0001
  .2byte 0x8e13, 0x66ee, 0x0001, 0x0001
.Llayout6:
  .2byte 0xe50d, 0x0001, 0x0001, 0x0001
  .2byte 0x8393, 0xf287, 0x0001, 0x0001
.Llayout7:
  .2byte 0xe105, 0x0001, 0x0001, 0x0001
  .2byte 0x8b13, 0x5997, 0x0001, 0x0001
.Llayout8:
  .2byte 0x1163, 0x0205, 0x0001, 0x0001
  .2byte 0x0a1d, 0x8a13, 0xae32, 0x0001
.Llayout9:
  .2byte 0x1063, 0x0205, 0x0001, 0x0001
  .2byte 0xe105, 0x05ed, 0x0001, 0x0001
.Llayout10:
  .2byte 0x1063, 0x0205, 0x0001, 0x0001
  .2byte 0x1e3d, 0x0293, 0x9fa3, 0x0001
.Llayout11:
  .2byte 0xe105, 0x0001, 0x0001, 0x0001
  .2byte 0x0b93, 0x1596, 0x0001, 0x0001
.Llayout12:
  .2byte 0x1163, 0x0205, 0x1315, 0x0001
  .2byte 0x0311, 0x0693, 0x4dfb, 0x0001
.Llayout13:
  .2byte 0x1263, 0x0205, 0x0793, 0x433a
  .2byte 0x03e5, 0x17a9, 0x1063, 0x0205

  program_data
