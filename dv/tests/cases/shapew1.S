/* ============================================================================
 * shapew1.S
 * Random-shape stress of rewritten loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 100
  li    s2, 417765555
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
  add   a2, a1, a2
  .option rvc
  c.slli t4, 2
  .option norvc
  slli  s6, s7, 31
  .option rvc
  c.mv  t1, s5
  c.add a6, a4
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option norvc
  xor   a5, a3, a5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 41
  andi  a0, a0, 1
  .option rvc
  c.add a6, a1
  c.mv  a7, t4
  .option norvc
  add   t0, a1, a5
  .option rvc
  c.mv  s7, a1
  c.nop
  .option norvc
  beqz  a0, .Lshape1
  add   s6, s5, a4
  srli  a0, s2, 43
  andi  a0, a0, 1
  srli  a2, t0, 45
  .option rvc
  c.nop
  .option norvc
  add   t4, t2, t3
  .option rvc
  c.add a6, t3
  c.slli a3, 33
.Lsite0:
  .2byte 0x0715, 0x1263, 0x0205
  .option norvc
  mul   a2, a6, t2
  .option rvc
  c.slli s4, 59
  .option norvc
  srli  a3, s2, 1
  .option rvc
  c.nop
  .option norvc
  addi  s5, a1, -21
  or    a3, s4, t2
  addi  a2, a1, 0
  .option rvc
  c.li  s7, 2
  .option norvc
  sub   a2, t1, t2
  .option rvc
  c.mv  a4, a5
.Lshape1:
  c.mv  s5, a5
  .option norvc
  or    a4, a6, t0
  srli  a1, s7, 19
  srli  s4, s6, 49
  xori  t0, t0, -12
  .option rvc
  c.nop
  c.mv  a7, a6
  c.add s6, t0
  .option norvc
  bnez  s0, block0_head
block0_out:
  slli  t0, s2, 49
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   a6, s5, a4
  mul   s6, t3, s7
  .option rvc
  c.nop
  c.nop
  .option norvc
  addi  t1, s2, -1
  .option rvc
  c.xor a4, a4
  .globl block1_head
block1_head:
  .option norvc
  slli  t3, a7, 35
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a7, a2, 2
  addi  t2, t1, 11
  sub   a6, s2, a1
  mul   t0, t0, s7
  addi  a4, t2, -8
  mul   t3, a4, t4
  .option rvc
  c.addi a7, -27
  .option norvc
  addiw a7, a5, -52
  or    t4, s4, a6
  sltu  t4, t3, a7
  sub   a5, a5, a6
  or    a2, a5, a4
  or    a1, s4, a5
  mul   t1, a3, a1
  xor   t0, s7, t4
  srli  a0, s2, 33
  andi  a0, a0, 1
  sltu  a6, t2, t4
  mul   a7, s2, a3
  .option rvc
  c.addi t4, -10
  .option norvc
  beqz  a0, .Lshape2
  .option rvc
  c.mv  a2, a5
  .option norvc
  srli  a0, s2, 25
  andi  a0, a0, 1
  .option rvc
  c.addi a2, 28
  c.and a5, a4
  .option norvc
  addiw a3, s7, -48
  .option rvc
  c.addi t3, -29
  c.mv  a2, a6
  c.add a2, s4
  .option norvc
  slli  t2, t1, 2
  srli  s6, a1, 40
  .option rvc
  c.and a1, a5
.Lsite1:
  .2byte 0x1063, 0x0205
  .option norvc
  mul   s6, t1, t2
  mul   s5, s5, t4
  .option rvc
  c.nop
  .option norvc
  sub   a2, a5, t0
  .option rvc
  c.li  a2, -22
  .option norvc
  addiw s6, s2, -46
  sub   a7, s5, t4
  xor   t4, s2, s5
.Lshape2:
  .option rvc
  c.slli a7, 16
  .option norvc
  sub   s5, t0, a3
  .option rvc
  c.and a4, a5
  .option norvc
  addi  s5, s6, -35
  add   a6, t0, t2
  .option rvc
  c.nop
  .option norvc
  addi  t3, t4, -3
  .option rvc
  c.nop
  c.li  s5, 24
  .option norvc
  bnez  s0, block1_head
block1_out:
  addi  t2, t0, 43
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a5, a3
  c.and a5, a1
  c.addi s6, 25
  .globl block2_head
block2_head:
  c.mv  a2, a5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.xor a5, a3
  c.xor a4, a1
  c.and a3, a2
  .option norvc
  sub   t0, a2, a7
  srli  a0, s2, 56
  andi  a0, a0, 1
  addiw s4, a4, 25
  addiw a7, a7, -34
  add   t1, a5, s6
  mul   a2, t4, t0
  .option rvc
  c.li  t2, 21
  c.and a5, a3
  .option norvc
  beqz  a0, .Lshape3
  .option rvc
  c.and a2, a3
  .option norvc
  srli  a0, s2, 25
  andi  a0, a0, 1
  sub   a4, a3, s4
  srli  t0, a4, 45
  addi  s5, a7, -22
.Lsite2:
  .2byte 0xe10d, 0x0001
  xor   s5, a4, t0
  .option rvc
  c.slli a4, 6
  .option norvc
  add   a7, s2, s2
  .option rvc
  c.nop
  .option norvc
  srli  t4, s7, 21
  xor   s6, a3, a4
  .option rvc
  c.nop
  .option norvc
  xori  a7, a6, -16
  sub   s6, s6, s7
.Lshape3:
  .option rvc
  c.addi a4, 4
  .option norvc
  or    a3, s6, a7
  sltu  a1, a3, a3
  .option rvc
  c.li  a7, 0
  .option norvc
  xor   s7, t4, s4
  .option rvc
  c.add t1, s5
  .option norvc
  bnez  s0, block2_head
block2_out:
  .option rvc
  c.nop
  /* block 3 */
  .option norvc
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  a5, t1
  .option norvc
  addiw s5, t3, 7
  .option rvc
  c.addi s4, -8
  .option norvc
  xori  s5, t0, -43
  xori  a5, t1, -57
  addi  a7, t2, 28
  xori  s7, t4, 28
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option rvc
  c.and a5, a5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw t2, s5, 10
  mul   a6, s2, s5
  add   t4, a2, s5
  addi  a1, t0, -33
  slli  a6, t1, 56
  .option rvc
  c.slli a1, 33
  .option norvc
  xor   t1, s7, t2
  sltu  t2, a6, t3
  addiw s6, t0, -4
  sltu  t2, s5, t3
  addi  t0, a1, 23
  add   s6, t0, s2
  add   a4, t2, a6
  sltu  t1, s6, t3
  or    s5, t1, a7
  srli  t0, a1, 49
  or    t2, t4, t0
  add   a7, t0, s7
  slli  a2, s7, 4
  addi  s6, a6, 24
  sltu  s6, t3, a1
  add   a6, a1, t2
  srli  a0, s2, 45
  andi  a0, a0, 1
  sub   s5, s2, t3
  srli  t4, s7, 13
  add   s5, a5, a3
  xori  a5, s2, 44
  srli  t3, a7, 22
  .option rvc
  c.li  a7, -13
  .option norvc
  beqz  a0, .Lshape4
  mul   a5, s5, a4
  srli  a0, s2, 31
  andi  a0, a0, 1
  mul   t4, a4, a3
  srli  t2, a4, 5
  xor   a5, a4, t4
  .option rvc
  c.and a5, a2
.Lsite3:
  .2byte 0x1763, 0x0205, 0x8b93, 0x69e8
  .option norvc
  addiw a4, a2, -16
  xor   a5, a2, t0
  addiw a6, a7, -53
  .option rvc
  c.mv  a7, t3
  .option norvc
  add   a3, t3, a3
  .option rvc
  c.nop
  .option norvc
  sltu  a2, t0, a1
  srli  s6, a6, 28
  slli  t3, s7, 29
  addi  a1, a3, -18
  .option rvc
  c.addi t1, 13
.Lshape4:
  .option norvc
  srli  a3, a5, 3
  .option rvc
  c.nop
  .option norvc
  slli  s4, a1, 46
  sub   a1, t1, a6
  .option rvc
  c.and a1, a1
  c.mv  a2, s5
  c.bnez s0, block3_head
block3_out:
  .option norvc
  slli  s6, a4, 13
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  a7, s5, 13
  .option rvc
  c.addi s4, 13
  .option norvc
  slli  s6, a4, 21
  or    s4, a6, a4
  srli  t3, t0, 7
  mul   t2, a5, t0
  .option rvc
  c.nop
  .globl block4_head
block4_head:
  .option norvc
  xori  a1, t3, 58
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli a2, 16
  .option norvc
  add   t3, a4, s5
  .option rvc
  c.li  t2, -9
  .option norvc
  srli  a1, a5, 9
  .option rvc
  c.and a1, a4
  c.xor a5, a5
  .option norvc
  addiw a6, t3, -54
  mul   a2, a3, t4
  .option rvc
  c.li  a4, -7
  c.nop
  .option norvc
  xori  a3, t3, -34
  xor   s5, a2, a2
  or    t4, s4, s7
  srli  s7, t2, 53
  addi  a2, a4, 1
  or    t2, s5, t4
  srli  t1, t4, 34
  mul   a7, a4, t4
  slli  a1, s5, 61
  xor   s4, a3, a4
  xori  t3, a3, -11
  srli  a6, t1, 26
  xor   a2, a6, t0
  mul   t4, a3, s2
  mul   t4, a1, t2
  mul   t1, t0, t3
  or    s7, s6, a4
  srli  a0, s2, 51
  andi  a0, a0, 1
  beqz  a0, .Lshape5
  .option rvc
  c.nop
  .option norvc
  srli  a0, s2, 28
  andi  a0, a0, 1
  addiw t3, t4, 57
  sub   t3, s5, t2
  sltu  a3, a7, s2
  .option rvc
  c.xor a1, a1
  .option norvc
  slli  t4, t3, 26
  srli  s6, a5, 53
.Lsite4:
  .2byte 0xe10d, 0x0001
  .option rvc
  c.xor a5, a3
  .option norvc
  srli  a3, t0, 52
  sub   a3, s5, a6
  sub   s4, t1, t1
  .option rvc
  c.li  a5, 19
  c.li  a7, 3
  .option norvc
  xori  t4, t0, -63
  add   s6, a5, s6
  .option rvc
  c.mv  t2, s7
  c.xor a4, a1
.Lshape5:
  .option norvc
  slli  s5, a5, 31
  addiw t2, a3, -35
  xori  t1, t2, 18
  sltu  a1, a7, t3
  sub   s7, s5, a4
  or    a7, s4, a4
  .option rvc
  c.mv  t2, t3
  .option norvc
  bnez  s0, block4_head
block4_out:
  srli  a5, s4, 19
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw t1, a4, -49
  mul   s4, a6, a3
  .option rvc
  c.and a4, a3
  c.slli t2, 35
  c.nop
  c.nop
  .globl block5_head
block5_head:
  .option norvc
  addi  a6, a6, -35
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add t0, s6
  .option norvc
  srli  a0, s2, 34
  andi  a0, a0, 1
  beqz  a0, block5_out
  .option rvc
  c.slli s6, 46
  .option norvc
  srli  a0, s2, 39
  andi  a0, a0, 1
  .option rvc
  c.add s7, a3
  .option norvc
  slli  s7, a2, 58
  sltu  a3, t4, t2
  .option rvc
  c.li  a5, -16
  c.mv  t4, t4
  c.and a5, a5
  c.mv  a1, t0
  c.add s4, a7
  .option norvc
  sub   a7, a4, s4
.Lsite5:
  .2byte 0x1163, 0x0205, 0x0001
  .option rvc
  c.addi t4, -12
  c.addi s5, 14
.Lshape6:
  .option norvc
  sub   a1, s5, t1
  .option rvc
  c.addi a6, -28
  c.and a4, a4
  c.xor a2, a5
  .option norvc
  sltu  a7, a4, t0
  .option rvc
  c.addi a1, -22
  c.nop
  c.add t3, t0
  .option norvc
  bnez  s0, block5_head
block5_out:
  .option rvc
  c.mv  s5, s5
  /* block 6 */
  .option norvc
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  t1, s6
  .option norvc
  sltu  t4, a2, t1
  mul   a2, t0, a1
  sub   a1, t4, a7
  .option rvc
  c.slli a3, 57
  c.and a4, a4
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  .option norvc
  srli  s6, s5, 41
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  a7, t3, 35
  addi  s7, t4, -48
  xor   a4, t1, a2
  .option rvc
  c.addi s5, -7
  .option norvc
  srli  t0, a7, 17
  sub   a7, t3, a7
  sltu  a4, a7, s4
  addi  a4, a6, -16
  xor   s6, a4, a1
  addiw t1, a6, 18
  mul   t2, t2, s2
  xori  t1, a5, -1
  xor   t2, a6, s4
  sub   a5, s5, a5
  srli  a4, s5, 56
  sltu  s7, s2, t3
  sub   t3, a7, t0
  mul   a1, s6, t3
  sub   a2, t3, s4
  addi  a5, a7, -2
  srli  a0, s2, 38
  andi  a0, a0, 1
  slli  s7, a4, 52
  addi  t4, t2, -41
  xor   a3, a4, t1
  .option rvc
  c.slli a6, 47
  .option norvc
  sltu  a2, t4, s2
  mul   s6, s4, t0
  .option rvc
  c.nop
  c.addi t0, -2
  .option norvc
  beqz  a0, .Lshape7
  .option rvc
  c.li  s7, -5
  .option norvc
  srli  a0, s2, 25
  andi  a0, a0, 1
  srli  a6, a6, 39
  sltu  a3, s5, a2
  addiw t4, t3, 25
  sltu  s4, s5, s5
.Lsite6:
  .2byte 0x1163, 0x0205, 0x8e13, 0xdea3
  slli  a6, a1, 63
  or    a3, a5, a1
  or    t4, s6, s6
  xor   a1, t2, s5
  slli  a3, t2, 58
  addi  t2, a2, 9
  .option rvc
  c.slli s5, 14
.Lshape7:
  .option norvc
  mul   a1, s7, t2
  sltu  a1, a3, a5
  mul   a1, t1, s7
  sltu  t2, s7, a7
  .option rvc
  c.bnez s0, block6_head
block6_out:
  .option norvc
  srli  a2, a6, 22
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  a3, t0, 61
  addi  a1, t3, 47
  sltu  s5, s7, t1
  xori  t3, s2, -8
  sltu  a4, t2, s6
  or    a5, s5, a1
  xori  s5, t2, 61
  .globl block7_head
block7_head:
  srli  s6, a7, 0
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t2, a5, a2
  srli  a0, s2, 48
  andi  a0, a0, 1
  srli  a7, a5, 31
  .option rvc
  c.addi s7, -6
  .option norvc
  beqz  a0, block7_out
  or    t3, t0, t0
  srli  a0, s2, 34
  andi  a0, a0, 1
  srli  t3, a2, 43
  sltu  a2, s6, t2
  xori  t3, a5, 46
  addi  a3, a5, 23
  .option rvc
  c.slli s4, 36
.Lsite7:
  .2byte 0x1163, 0x0205, 0x0001
  c.nop
  c.and a5, a5
.Lshape8:
  c.add t2, a6
  c.and a5, a2
  c.nop
  c.nop
  c.add s4, t0
  .option norvc
  slli  s6, s7, 28
  slli  s6, t4, 31
  .option rvc
  c.mv  a1, s4
  c.xor a3, a2
  c.bnez s0, block7_head
block7_out:
  c.xor a3, a5
  /* block 8 */
  .option norvc
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add a7, t4
  .option norvc
  slli  a5, t2, 40
  or    a5, a5, t2
  sltu  a6, a5, t0
  xori  s5, t2, -2
  sub   s5, t1, a1
  xor   a3, a6, s6
  .globl block8_head
block8_head:
  xori  t4, s6, 32
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.and a4, a3
  .option norvc
  xori  a1, a3, 61
  .option rvc
  c.slli a5, 24
  .option norvc
  addiw t2, s4, 15
  srli  a0, s2, 43
  andi  a0, a0, 1
  sltu  a1, a4, s6
  .option rvc
  c.addi a3, 31
  .option norvc
  mul   a2, s7, s6
  xor   s4, a1, s2
  .option rvc
  c.slli t1, 51
  .option norvc
  beqz  a0, .Lshape9
  mul   s6, t4, s2
  srli  a0, s2, 24
  andi  a0, a0, 1
  .option rvc
  c.xor a2, a2
  .option norvc
  mul   t3, s2, s7
  sltu  a7, s5, a2
  .option rvc
  c.li  t0, 9
  .option norvc
  sub   a1, s6, s6
  .option rvc
  c.and a3, a4
  .option norvc
  sltu  a1, t2, t1
.Lsite8:
  .2byte 0x1d63, 0x0005
  .option rvc
  c.add t1, a1
  .option norvc
  sub   t2, s5, t0
  sltu  a4, a1, a4
  .option rvc
  c.mv  s5, a5
  .option norvc
  slli  t2, s2, 2
  add   a1, t3, a3
  .option rvc
  c.li  s6, 1
.Lshape9:
  .option norvc
  srli  s5, s7, 9
  bnez  s0, block8_head
block8_out:
  add   a5, s4, t0
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  s7, a6, t2
  xori  a5, s7, -5
  xori  s4, s5, -12
  .option rvc
  c.li  s6, 7
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  xor   a5, t0, t3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    t2, a4, s7
  .option rvc
  c.nop
  .option norvc
  addiw a7, s4, 26
  .option rvc
  c.addi t3, -32
  c.add s7, s7
  .option norvc
  addiw t0, a5, -31
  slli  t4, s4, 12
  xor   t0, s5, s6
  mul   a6, s6, t2
  sltu  s4, s4, s4
  sub   s4, t0, s4
  sub   s6, a4, t2
  sub   t4, a5, a6
  or    t1, a4, a6
  or    a2, s4, a3
  add   s7, t0, s5
  addi  a6, t3, 32
  slli  a1, s2, 20
  xor   a2, a2, s7
  addiw t0, a3, 13
  addiw t1, a4, -10
  sub   a2, t3, a2
  srli  a0, s2, 34
  andi  a0, a0, 1
  addi  a4, t1, -54
  .option rvc
  c.xor a1, a1
  c.and a4, a3
  c.addi s7, 23
  c.beqz a0, .Lshape10
  c.add s6, t2
  .option norvc
  srli  a0, s2, 36
  andi  a0, a0, 1
  .option rvc
  c.add t2, a5
.Lsite9:
  .2byte 0x1f63, 0x0005
  .option norvc
  addiw t0, a2, -45
  sub   a4, a3, a4
  add   s4, s2, a6
  xori  a4, s6, -13
  .option rvc
  c.addi a7, -25
  c.mv  s7, s4
  c.xor a5, a4
  .option norvc
  sltu  a3, s2, a1
.Lshape10:
  add   a6, s7, a2
  addiw a7, s7, -63
  or    t0, a5, a5
  srli  s4, s2, 11
  sub   a3, s4, a6
  addiw t3, a3, 49
  mul   a7, t3, a6
  .option rvc
  c.mv  s7, a7
  c.bnez s0, block9_head
block9_out:
  c.nop
  /* block 10 */
  .option norvc
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  s6, a2, -21
  .option rvc
  c.add t4, t2
  c.addi s5, -26
  .option norvc
  sltu  t3, t2, a6
  xor   a6, s2, t3
  addiw a7, s5, 17
  .globl block10_head
block10_head:
  .option rvc
  c.nop
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 44
  andi  a0, a0, 1
  sltu  s6, a4, t1
  addi  s5, a5, 50
  .option rvc
  c.slli a1, 37
  c.beqz a0, .Lshape11
  .option norvc
  srli  t3, t0, 43
  srli  a0, s2, 28
  andi  a0, a0, 1
  addi  t3, s2, 10
  slli  a6, a6, 7
  .option rvc
  c.xor a3, a1
  c.addi t4, 29
  .option norvc
  add   s7, s4, t3
.Lsite10:
  .2byte 0x1f63, 0x0005, 0x8b93, 0x30eb
  sub   a2, t3, s2
  addi  s5, a4, -52
  .option rvc
  c.mv  a1, a2
  .option norvc
  or    t4, t2, s7
  xor   a3, t1, a1
  or    a4, a1, a3
.Lshape11:
  addi  t3, s5, -37
  or    t3, s2, a3
  addi  t1, a4, 35
  srli  a2, t2, 47
  slli  s5, a5, 32
  xor   t2, t0, s5
  addi  a2, s4, 41
  sub   t2, s5, t0
  bnez  s0, block10_head
block10_out:
  .option rvc
  c.slli a5, 2
  /* block 11 */
  .option norvc
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   t0, t2, a4
  .option rvc
  c.and a4, a4
  .option norvc
  xor   t0, s7, a1
  addiw a1, a6, -34
  .option rvc
  c.mv  a6, t3
  c.addi a6, -1
  .globl block11_head
block11_head:
  .option norvc
  addi  t0, s2, -37
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a2, t0, 20
  addiw a6, s7, 58
  srli  a0, s2, 37
  andi  a0, a0, 1
  add   a4, t4, s5
  .option rvc
  c.slli a7, 46
  .option norvc
  addiw t1, s6, 8
  sltu  s5, s6, t0
  .option rvc
  c.slli s6, 13
  .option norvc
  xor   a7, a1, a2
  srli  a3, t2, 24
  add   a3, s6, a4
  .option rvc
  c.and a5, a2
  .option norvc
  beqz  a0, .Lshape12
  sltu  s6, t1, s7
  srli  a0, s2, 46
  andi  a0, a0, 1
  sub   s7, t0, t1
  .option rvc
  c.and a1, a3
  .option norvc
  xor   t3, s6, a3
  sltu  a5, a2, a3
  xori  s4, s2, 17
.Lsite11:
  .2byte 0x07c5, 0x1063, 0x0205
  .option rvc
  c.nop
  .option norvc
  xori  a2, a5, -36
  .option rvc
  c.slli a4, 21
  .option norvc
  mul   a3, a5, s5
  sltu  a1, t2, a2
  sub   t3, t4, t2
  xori  a6, s7, -11
  or    s5, t2, t2
.Lshape12:
  .option rvc
  c.li  a1, 24
  .option norvc
  srli  a7, a5, 51
  .option rvc
  c.xor a3, a3
  c.li  a4, -23
  .option norvc
  bnez  s0, block11_head
block11_out:
  sub   s6, a6, t4
  /* pass loop */
  addi  s1, s1, -1
  slli  s6, t3, 35
  sltu  a3, s6, a5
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
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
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
  lhu   t2, 6(t1)
  sh    t2, 6(t0)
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
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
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
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
  lhu   t2, 6(t1)
  sh    t2, 6(t0)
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
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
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
  lhu   t2, 6(t1)
  sh    t2, 6(t0)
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
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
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
  .2byte 0x0715, 0x1263, 0x0205, 0x0001
  .2byte 0x8b93, 0x8bb6, 0xe10d, 0x0001
.Llayout1:
  .2byte 0x1063, 0x0205, 0x0001, 0x0001
  .2byte 0xe105, 0x03b9, 0x0001, 0x0001
.Llayout2:
  .2byte 0xe10d, 0x0001, 0x0001, 0x0001
  .2byte 0x8b13, 0x2c6a, 0x0001, 0x0001
.Llayout3:
  .2byte 0x1763, 0x0205, 0x8b93, 0x69e8
  .2byte 0x17c9, 0x1ec5, 0x1563, 0x0205
.Llayout4:
  .2byte 0xe10d, 0x0001, 0x0001, 0x0001
  .2byte 0x8b13, 0x69a6, 0x0001, 0x0001
.Llayout5:
  .2byte 0x1163, 0x0205, 0x0001, 0x0001
  .2byte 0x1bed, 0x0e93, 0xcc43, 0x0001
.Llayout6:
  .2byte 0x1163, 0x0205, 0x8e13, 0xdea3
  .2byte 0x0e9d, 0x1ecd, 0x1f63, 0x0005
.Llayout7:
  .2byte 0x1163, 0x0205, 0x0001, 0x0001
  .2byte 0x0eb5, 0x0b93, 0x34ea, 0x0001
.Llayout8:
  .2byte 0x1d63, 0x0005, 0x0001, 0x0001
  .2byte 0xed09, 0x05fd, 0x0001, 0x0001
.Llayout9:
  .2byte 0x1f63, 0x0005, 0x0001, 0x0001
  .2byte 0xed19, 0x12e9, 0x0001, 0x0001
.Llayout10:
  .2byte 0x1f63, 0x0005, 0x8b93, 0x30eb
  .2byte 0x02cd, 0x12e5, 0x1d63, 0x0005
.Llayout11:
  .2byte 0x07c5, 0x1063, 0x0205, 0x0001
  .2byte 0x8e93, 0x1407, 0xed19, 0x0001

  program_data
