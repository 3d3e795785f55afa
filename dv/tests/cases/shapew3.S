/* ============================================================================
 * shapew3.S
 * Random-shape stress of rewritten loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 100
  li    s2, 2102494121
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
  sub   a7, a3, a4
  xor   t3, a4, s7
  xor   a1, a2, t0
  sltu  t2, a6, s5
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option rvc
  c.and a5, a5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw a7, a7, 0
  srli  a0, s2, 39
  andi  a0, a0, 1
  srli  s7, a5, 32
  .option rvc
  c.nop
  c.li  a3, 7
  c.beqz a0, .Lshape1
  c.li  s4, 5
  .option norvc
  srli  a0, s2, 20
  andi  a0, a0, 1
  xori  s4, s4, -48
  add   a2, t3, t2
  srli  t0, t0, 19
  addiw s4, a1, 20
  .option rvc
  c.li  a5, -28
.Lsite0:
  .2byte 0x1e45, 0x1263, 0x0205
  .option norvc
  sltu  t4, s2, a2
  slli  s7, t4, 8
  xori  a6, s5, 9
  xori  t3, s5, -56
  or    s6, t3, s5
  addiw s6, a1, -60
  .option rvc
  c.mv  t0, s6
  c.and a3, a1
  .option norvc
  or    a4, a2, a5
.Lshape1:
  xori  a2, t1, 47
  .option rvc
  c.bnez s0, block0_head
block0_out:
  .option norvc
  srli  s7, t2, 59
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   t2, s2, t2
  .option rvc
  c.nop
  c.addi t1, -1
  .option norvc
  sltu  a6, s2, a4
  slli  t2, t4, 25
  xori  a3, t3, -27
  xor   t3, t3, t1
  .globl block1_head
block1_head:
  or    a4, t2, t2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   t3, s6, t1
  .option rvc
  c.nop
  .option norvc
  xor   t1, t4, s5
  .option rvc
  c.addi a1, 22
  .option norvc
  add   a7, t4, t2
  sltu  a4, t4, a1
  xori  a5, a7, 41
  .option rvc
  c.add t2, a7
  c.nop
  c.mv  t2, s5
  .option norvc
  sltu  a6, s6, t2
  .option rvc
  c.mv  t1, t0
  c.li  s6, 28
  .option norvc
  add   t3, a3, a7
  mul   a4, a1, t3
  slli  t0, s4, 22
  or    t3, s6, a1
  addi  t0, a3, -3
  srli  a4, a4, 46
  srli  s7, a5, 6
  srli  s4, a3, 47
  or    a5, s7, s4
  add   s6, t1, t0
  sltu  t2, a5, a4
  xor   t2, a7, a1
  mul   s7, t2, a1
  sltu  t4, a2, s5
  slli  s4, t2, 34
  or    a5, s4, s7
  srli  a0, s2, 49
  andi  a0, a0, 1
  addiw a5, t0, -55
  xor   a2, t2, t3
  .option rvc
  c.mv  s6, s5
  c.and a2, a1
  .option norvc
  sltu  s7, t3, a1
  .option rvc
  c.beqz a0, .Lshape2
  .option norvc
  sltu  t0, t3, a1
  srli  a0, s2, 34
  andi  a0, a0, 1
  xor   s4, a6, a4
  mul   t4, a3, t4
  sub   s4, a6, t3
  or    t4, a6, s2
  .option rvc
  c.addi t1, 7
.Lsite1:
  .2byte 0x0a05, 0x1263, 0x0205
  c.li  a1, -25
  .option norvc
  sub   a4, t4, a2
  sltu  t1, a4, t4
  mul   t3, a2, a5
  addiw a1, a7, -26
  .option rvc
  c.li  t1, 31
  .option norvc
  srli  t4, s6, 25
  add   t1, s6, s5
  or    s6, s2, s4
.Lshape2:
  xor   a5, t4, s7
  srli  t4, s5, 9
  or    s6, t4, a3
  mul   a6, s7, s7
  slli  t0, a4, 32
  sltu  s4, t2, s2
  .option rvc
  c.addi t3, 25
  c.mv  s7, a6
  c.bnez s0, block1_head
block1_out:
  .option norvc
  mul   a1, a6, t4
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  t2, s2, 38
  addi  a7, a5, -38
  .option rvc
  c.li  s5, -3
  .option norvc
  xori  a5, a6, -58
  sub   s6, a2, t0
  sub   a5, s2, t3
  mul   t0, a4, s4
  .option rvc
  c.slli t1, 31
  .globl block2_head
block2_head:
  .option norvc
  sltu  a2, a1, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t2, t4, s2
  slli  s5, s6, 5
  srli  a0, s2, 58
  andi  a0, a0, 1
  addiw t1, t4, -24
  xori  t0, s4, -47
  or    s5, t3, a3
  xori  a3, s6, -33
  or    t3, s4, s6
  .option rvc
  c.beqz a0, .Lshape3
  .option norvc
  addi  t3, a1, -1
  srli  a0, s2, 25
  andi  a0, a0, 1
  .option rvc
  c.addi s6, -20
  .option norvc
  addiw t0, a3, 12
  mul   a1, s2, a1
  sub   a1, a3, s7
  .option rvc
  c.addi t1, -27
.Lsite2:
  .2byte 0x1881, 0x1763, 0x0205
  c.xor a1, a4
  c.slli a5, 19
  .option norvc
  or    a3, t3, a1
  or    a3, a1, t0
  srli  a4, a4, 63
  sub   a4, a1, a1
  or    a5, t4, t1
  srli  t1, a7, 50
  .option rvc
  c.slli s5, 43
  .option norvc
  slli  t4, t0, 38
  addiw t1, t3, -41
  mul   a7, s7, a3
.Lshape3:
  slli  a5, t0, 2
  .option rvc
  c.li  t4, 20
  c.li  a2, -28
  .option norvc
  addi  t3, t1, -48
  sub   a2, a1, t0
  mul   a2, a5, s2
  bnez  s0, block2_head
block2_out:
  mul   s6, a4, t1
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  t3, s6, 33
  sltu  t4, t0, a6
  sub   a1, a5, t3
  .option rvc
  c.mv  a1, t2
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option norvc
  addiw t3, s4, 32
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 60
  andi  a0, a0, 1
  .option rvc
  c.xor a3, a3
  .option norvc
  add   a1, t0, t1
  .option rvc
  c.beqz a0, block3_out
  .option norvc
  sub   s4, s7, a5
  srli  a0, s2, 27
  andi  a0, a0, 1
  xor   a2, a5, a2
  .option rvc
  c.addi s6, 3
  c.and a4, a2
  .option norvc
  add   a2, a3, t2
  slli  t3, a4, 55
  .option rvc
  c.xor a1, a2
.Lsite3:
  .2byte 0x1063, 0x0205
  c.xor a5, a3
  .option norvc
  sub   a4, t1, s5
.Lshape4:
  slli  s6, s2, 12
  addi  t4, a1, -19
  .option rvc
  c.slli t1, 10
  .option norvc
  slli  s4, t4, 6
  addiw t3, a1, 8
  bnez  s0, block3_head
block3_out:
  srli  a6, a5, 8
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw t3, s5, 49
  sub   t3, a1, s7
  sltu  s5, s4, t0
  sltu  s4, a4, s5
  xori  t2, t2, 28
  .globl block4_head
block4_head:
  srli  a7, s2, 53
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  t2, t2, 34
  .option rvc
  c.add a6, a1
  .option norvc
  srli  a0, s2, 37
  andi  a0, a0, 1
  or    t1, a7, a5
  or    t1, s7, s7
  or    t1, a5, a3
  or    a1, t4, t0
  addiw t1, a2, 53
  sub   a5, a7, s2
  srli  s4, a5, 25
  beqz  a0, .Lshape5
  slli  s6, t3, 37
  srli  a0, s2, 26
  andi  a0, a0, 1
  srli  a1, a4, 29
  mul   t2, t4, t2
  add   a6, t4, s2
  .option rvc
  c.xor a4, a2
  .option norvc
  sltu  s7, t3, a7
  .option rvc
  c.add t2, t0
.Lsite4:
  .2byte 0x1263, 0x0205
  .option norvc
  xor   a3, a2, t2
  add   a3, s2, a3
  .option rvc
  c.slli t2, 57
  .option norvc
  xori  s4, a5, 55
  srli  s5, a1, 58
  .option rvc
  c.and a5, a5
  .option norvc
  sub   s4, s5, t2
  add   s7, s2, t4
  .option rvc
  c.li  s7, 1
  c.mv  t1, a5
.Lshape5:
  .option norvc
  slli  s7, t0, 40
  .option rvc
  c.add s7, s5
  .option norvc
  sltu  t3, t2, t0
  slli  s6, s2, 58
  .option rvc
  c.mv  a5, s4
  .option norvc
  sub   t3, t1, a2
  xor   t4, t1, s4
  xor   a2, a7, t4
  .option rvc
  c.mv  a1, a2
  c.bnez s0, block4_head
block4_out:
  c.nop
  /* block 5 */
  .option norvc
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  t4, a2, 35
  addi  a5, s4, -53
  addiw t2, t4, -33
  .option rvc
  c.slli a7, 4
  .globl block5_head
block5_head:
  c.addi s4, -16
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   a4, t3, s6
  .option rvc
  c.addi a5, -26
  c.mv  t1, t4
  .option norvc
  addi  a7, s6, 25
  srli  a0, s2, 48
  andi  a0, a0, 1
  addiw a1, t4, 9
  .option rvc
  c.add a6, t0
  c.li  a3, 3
  .option norvc
  sltu  a1, a1, a3
  .option rvc
  c.nop
  .option norvc
  addiw t4, a1, 4
  addi  t1, t0, -60
  sub   a3, a1, a6
  .option rvc
  c.add t0, a3
  .option norvc
  beqz  a0, .Lshape6
  .option rvc
  c.li  s5, 5
  .option norvc
  srli  a0, s2, 30
  andi  a0, a0, 1
  xor   a7, s4, a1
  .option rvc
  c.nop
  .option norvc
  xor   a6, t0, t4
  .option rvc
  c.slli t3, 12
  .option norvc
  sub   s5, a6, a5
  .option rvc
  c.nop
  .option norvc
  xor   t1, t3, t2
.Lsite5:
  .2byte 0x1263, 0x0205
  addiw s4, t1, 55
  .option rvc
  c.and a2, a3
  .option norvc
  slli  a1, a2, 49
  add   t2, a5, t4
  addi  t2, a5, 19
  sub   a3, t3, t0
  .option rvc
  c.add t4, a7
  .option norvc
  xor   s6, a4, t2
  addi  a1, a3, -21
.Lshape6:
  .option rvc
  c.xor a2, a2
  .option norvc
  sltu  t2, t0, t2
  xor   t0, a4, a6
  addi  a5, s4, 63
  mul   t1, t1, s7
  slli  s5, s2, 38
  .option rvc
  c.xor a3, a4
  .option norvc
  bnez  s0, block5_head
block5_out:
  .option rvc
  c.mv  t2, s5
  /* block 6 */
  .option norvc
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  t0, s5, 62
  slli  t4, t0, 39
  addiw t4, t1, -32
  .option rvc
  c.nop
  .option norvc
  sltu  t1, t4, s6
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  addi  s5, a2, -31
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  s7, t3, 25
  .option rvc
  c.slli a4, 43
  c.xor a2, a1
  .option norvc
  sub   t0, s2, a4
  addiw s5, t0, 21
  xori  a5, s5, -50
  xori  a4, t1, -43
  srli  a4, a7, 27
  add   s6, s7, t4
  addi  a1, a7, -25
  sub   s4, s2, s2
  sub   a6, s7, a5
  mul   s5, s2, s5
  sub   t2, a4, t3
  sub   t3, a5, t0
  srli  a0, s2, 46
  andi  a0, a0, 1
  .option rvc
  c.li  t1, 27
  .option norvc
  beqz  a0, .Lshape7
  add   t1, t2, a7
  srli  a0, s2, 39
  andi  a0, a0, 1
  sltu  a6, a7, a3
  sltu  t3, t3, t3
  mul   t4, a3, a3
  addi  s7, t2, 54
  sltu  a5, s2, a5
  mul   a1, t1, s6
  sub   a1, a3, s6
  .option rvc
  c.addi t3, -4
.Lsite6:
  .2byte 0x1363, 0x0205, 0x1e71
  .option norvc
  addi  s5, t3, 2
  xor   a6, a2, a3
  xori  a3, a3, -46
  sub   a6, t0, t1
  .option rvc
  c.slli t3, 59
  .option norvc
  xor   t3, s2, t0
  .option rvc
  c.addi t0, 7
  c.add t2, a1
  .option norvc
  addiw a2, a2, 35
  .option rvc
  c.add a2, s5
.Lshape7:
  .option norvc
  mul   s6, a5, t4
  addiw t1, a5, 54
  srli  s7, a3, 44
  xor   t4, t0, a3
  addiw t2, a4, -7
  or    a1, a7, a1
  xori  a1, s4, -54
  .option rvc
  c.xor a3, a3
  c.bnez s0, block6_head
block6_out:
  .option norvc
  xori  a4, s4, -9
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.nop
  .option norvc
  slli  a4, t4, 45
  slli  s6, a4, 3
  xori  t1, s2, -59
  .globl block7_head
block7_head:
  add   s4, a4, a6
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  a5, a7, a2
  srli  a0, s2, 53
  andi  a0, a0, 1
  .option rvc
  c.add s5, a5
  c.and a3, a3
  .option norvc
  add   a5, s2, t1
  xor   a6, t3, a5
  xori  t1, s6, 26
  sub   s6, t3, a2
  .option rvc
  c.and a3, a1
  .option norvc
  beqz  a0, block7_out
  slli  a1, s5, 20
  srli  a0, s2, 47
  andi  a0, a0, 1
  sltu  s5, a3, s2
  add   t4, a5, s5
  addi  a7, a4, -64
  .option rvc
  c.add s5, s7
  .option norvc
  or    a5, a7, a2
  mul   a6, a7, a3
  or    s6, a1, a5
  .option rvc
  c.and a1, a5
.Lsite7:
  .2byte 0x0ae5, 0x1263, 0x0205
  .option norvc
  sltu  s7, t0, s5
.Lshape8:
  .option rvc
  c.li  t4, 16
  .option norvc
  sub   s5, s5, s2
  .option rvc
  c.nop
  .option norvc
  xor   a7, t3, a5
  .option rvc
  c.and a2, a4
  .option norvc
  slli  s6, s6, 41
  .option rvc
  c.xor a2, a2
  .option norvc
  addi  t0, a6, -27
  bnez  s0, block7_head
block7_out:
  slli  s5, t2, 17
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  sub   t1, t3, s2
  or    a1, s2, t0
  addi  a6, s4, -32
  .option rvc
  c.li  t1, -21
  .globl block8_head
block8_head:
  c.xor a5, a4
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  a5, s2, 13
  addiw t2, t3, 9
  .option rvc
  c.mv  a6, a4
  c.mv  a1, s5
  .option norvc
  srli  a0, s2, 41
  andi  a0, a0, 1
  addiw t0, t0, -61
  xori  s7, t1, -53
  .option rvc
  c.addi t3, 30
  c.add a5, t2
  .option norvc
  or    a3, a2, t4
  sltu  s6, t4, a6
  mul   a6, t3, s2
  .option rvc
  c.slli a6, 63
  c.xor a3, a4
  .option norvc
  beqz  a0, block8_out
  slli  t2, s6, 54
  srli  a0, s2, 21
  andi  a0, a0, 1
  srli  t0, a4, 38
  addi  t1, t0, 15
  srli  a7, s5, 43
  or    t3, a4, s5
.Lsite8:
  .2byte 0x06c5, 0x1163, 0x0205
  add   s5, a7, t4
  .option rvc
  c.li  a5, -15
  .option norvc
  sub   a4, t1, t0
  xor   a7, a6, a1
  srli  a6, s5, 63
  .option rvc
  c.nop
.Lshape9:
  .option norvc
  sltu  a4, s2, s7
  slli  t2, a7, 40
  .option rvc
  c.bnez s0, block8_head
block8_out:
  .option norvc
  xori  t0, t1, -42
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   t3, s6, a5
  xori  a6, a4, 34
  .option rvc
  c.add s5, t3
  c.addi a6, -18
  .option norvc
  srli  t0, a1, 0
  .option rvc
  c.xor a2, a3
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  sub   t2, t3, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a6, a4, 18
  slli  a7, t1, 40
  srli  a4, s7, 11
  srli  a0, s2, 52
  andi  a0, a0, 1
  .option rvc
  c.slli t0, 23
  .option norvc
  beqz  a0, .Lshape10
  sltu  t2, t2, t3
  srli  a0, s2, 45
  andi  a0, a0, 1
  .option rvc
  c.slli a4, 1
  .option norvc
  add   t3, s4, a7
.Lsite9:
  .2byte 0x1835, 0x1363, 0x0205
  sltu  a7, a6, s6
  .option rvc
  c.addi a5, 15
  c.and a3, a1
  .option norvc
  xori  t0, t4, -37
  .option rvc
  c.xor a2, a1
  c.xor a5, a2
  .option norvc
  sltu  a4, s7, s7
  slli  a7, a4, 31
  .option rvc
  c.mv  a7, a7
  .option norvc
  sltu  a1, s2, a3
  addi  t2, t1, -35
.Lshape10:
  addi  s5, s4, -18
  .option rvc
  c.xor a3, a1
  .option norvc
  slli  a3, a2, 12
  .option rvc
  c.addi a4, 10
  c.add s7, t2
  .option norvc
  addi  a1, a2, 18
  .option rvc
  c.slli a1, 27
  .option norvc
  sltu  a6, s7, a7
  .option rvc
  c.slli a7, 1
  c.bnez s0, block9_head
block9_out:
  .option norvc
  slli  s5, t3, 45
  /* block 10 */
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw a7, a5, -29
  .option rvc
  c.and a2, a4
  .option norvc
  add   s4, t2, a5
  .option rvc
  c.slli t2, 43
  .option norvc
  xor   t0, t1, t2
  .globl block10_head
block10_head:
  .option rvc
  c.xor a4, a4
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t2, s5, t3
  add   a3, s6, s6
  slli  s6, s5, 19
  srli  a0, s2, 42
  andi  a0, a0, 1
  xori  a3, a4, -48
  .option rvc
  c.addi a3, -6
  c.li  s5, 19
  .option norvc
  sub   a1, a7, s2
  mul   a2, t4, a1
  .option rvc
  c.nop
  .option norvc
  sltu  a2, a4, t4
  .option rvc
  c.and a2, a2
  c.slli s5, 38
  .option norvc
  beqz  a0, .Lshape11
  xori  a1, a1, 26
  srli  a0, s2, 25
  andi  a0, a0, 1
  addiw t0, a6, 53
  .option rvc
  c.xor a4, a1
  .option norvc
  or    a7, t2, t0
  .option rvc
  c.add a3, t1
  .option norvc
  slli  a1, a6, 36
  .option rvc
  c.li  s5, 7
.Lsite10:
  .2byte 0x1163, 0x0205, 0x1325
  .option norvc
  sub   t1, a1, s5
  .option rvc
  c.slli s4, 36
  .option norvc
  mul   a6, a7, s5
  addi  a2, s6, 31
  xor   s5, s4, a7
  .option rvc
  c.nop
  .option norvc
  slli  a4, s6, 23
  .option rvc
  c.nop
  c.slli a3, 4
.Lshape11:
  .option norvc
  or    a5, a3, s4
  addiw t0, s7, 16
  sub   a1, a2, a7
  sub   t1, s6, a1
  .option rvc
  c.add t1, t2
  .option norvc
  sub   a6, t1, s2
  addi  t0, t1, 3
  .option rvc
  c.slli t4, 55
  .option norvc
  bnez  s0, block10_head
block10_out:
  xori  a5, s6, 25
  /* block 11 */
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli t0, 60
  .option norvc
  sltu  s6, s7, t2
  srli  a4, s2, 28
  .option rvc
  c.add t1, t1
  .option norvc
  srli  a7, s6, 34
  .option rvc
  c.li  s7, -26
  .globl block11_head
block11_head:
  c.addi t4, -2
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   a3, a1, a3
  srli  a0, s2, 39
  andi  a0, a0, 1
  .option rvc
  c.addi a7, 31
  c.add a1, t1
  c.slli t4, 29
  c.beqz a0, block11_out
  .option norvc
  add   s6, t3, s7
  srli  a0, s2, 37
  andi  a0, a0, 1
  add   t1, t1, s2
  .option rvc
  c.xor a1, a5
  c.slli t3, 31
  .option norvc
  addi  a6, a1, 2
  .option rvc
  c.nop
  c.addi a6, 5
.Lsite11:
  .2byte 0x15fd, 0x1163, 0x0205
  c.nop
  .option norvc
  xor   s4, t2, a2
  mul   t2, a7, a2
  xori  a5, t1, 43
  slli  a6, s2, 53
.Lshape12:
  xor   t3, a4, s5
  sub   a1, a7, a6
  bnez  s0, block11_head
block11_out:
  .option rvc
  c.mv  a4, a2
  /* pass loop */
  .option norvc
  addi  s1, s1, -1
  .option rvc
  c.and a4, a5
  c.mv  a1, a4
  .option norvc
  mul   a1, a1, a2
  srli  s5, t3, 22
  .option rvc
  c.and a4, a3
  .option norvc
  xor   s5, t1, a2
  .option rvc
  c.xor a3, a1
  .option norvc
  sltu  t1, a4, a7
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
  lhu   t2, 4(t1)
  sh    t2, 4(t0)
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
  .2byte 0x1e45, 0x1263, 0x0205, 0x0001
  .2byte 0x0713, 0x1e7b, 0xe10d, 0x0001
.Llayout1:
  .2byte 0x0a05, 0x1263, 0x0205, 0x0001
  .2byte 0x0613, 0x0607, 0xe10d, 0x0001
.Llayout2:
  .2byte 0x1881, 0x1763, 0x0205, 0x0001
  .2byte 0x8313, 0x8a2b, 0xe515, 0x0001
.Llayout3:
  .2byte 0x1063, 0x0205, 0x0001, 0x0001
  .2byte 0x02dd, 0x0ea5, 0x0001, 0x0001
.Llayout4:
  .2byte 0x1263, 0x0205, 0x0001, 0x0001
  .2byte 0x1a2d, 0x0e45, 0x0001, 0x0001
.Llayout5:
  .2byte 0x1263, 0x0205, 0x0001, 0x0001
  .2byte 0x02f1, 0x1861, 0x0001, 0x0001
.Llayout6:
  .2byte 0x1363, 0x0205, 0x1e71, 0x0001
  .2byte 0x1bd9, 0x0893, 0x71fb, 0x0001
.Llayout7:
  .2byte 0x0ae5, 0x1263, 0x0205, 0x0001
  .2byte 0x8a93, 0xe9de, 0xe10d, 0x0001
.Llayout8:
  .2byte 0x06c5, 0x1163, 0x0205, 0x0001
  .2byte 0x8813, 0xeb9b, 0xe105, 0x0001
.Llayout9:
  .2byte 0x1835, 0x1363, 0x0205, 0x0001
  .2byte 0x8a93, 0x21e8, 0xe115, 0x0001
.Llayout10:
  .2byte 0x1163, 0x0205, 0x1325, 0x0001
  .2byte 0x0a75, 0x8a13, 0xcaf7, 0x0001
.Llayout11:
  .2byte 0x15fd, 0x1163, 0x0205, 0x0001
  .2byte 0x0893, 0x9b93, 0xe105, 0x0001

  program_data
