/* ============================================================================
 * shapef2.S
 * Random-shape stress with illegal words, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 36
  li    s2, 160618377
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
  .option rvc
  c.and a5, a4
  .option norvc
  sub   t1, a7, a2
  or    a2, a6, s6
  addi  a4, s7, 38
  .option rvc
  c.addi s4, 10
  c.mv  a5, t4
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option norvc
  add   s6, t0, s4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a1, s6, -58
  sub   a1, a6, t0
  .option rvc
  c.nop
  c.addi s5, -13
  c.li  s4, -24
  .option norvc
  .4byte 0x0000a063
  mul   t0, a1, a5
  srli  a0, s2, 47
  andi  a0, a0, 1
  .option rvc
  c.slli s4, 44
  .option norvc
  xori  t4, a2, -45
  or    t0, s6, a4
  addiw t2, t0, -60
  beqz  a0, .Lshape1
  or    t2, a2, t0
  slli  a1, s6, 19
  .option rvc
  c.xor a5, a3
  .option norvc
  addiw a7, a4, -39
  .option rvc
  c.addi s7, -14
  .option norvc
  addiw t2, a1, 49
  xori  t3, t2, -4
  add   a6, t3, a1
  mul   a3, t4, t3
  .option rvc
  c.li  s7, -24
.Lshape1:
  c.add a2, s4
  .option norvc
  slli  s7, a7, 46
  sltu  a5, s2, t3
  sltu  a6, a4, t3
  .option rvc
  c.addi a6, -18
  .option norvc
  mul   s5, a6, a5
  .option rvc
  c.and a5, a2
  c.xor a5, a5
  c.slli a5, 20
  c.xor a4, a5
  .option norvc
  bnez  s0, block0_head
block0_out:
  sltu  a7, a1, s6
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   a1, a2, a1
  .option rvc
  c.xor a5, a3
  .option norvc
  mul   t3, t1, s5
  .option rvc
  c.and a1, a5
  .option norvc
  addiw a7, a4, -51
  .globl block1_head
block1_head:
  add   a2, t4, a5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli t2, 7
  c.slli t1, 5
  .option norvc
  mul   t2, s2, a5
  .option rvc
  c.and a1, a1
  .option norvc
  addi  t2, a5, -64
  .option rvc
  c.mv  a7, s4
  .option norvc
  addi  a5, s5, -11
  .4byte 0x0000000b
  addi  s6, a7, 12
  srli  a0, s2, 33
  andi  a0, a0, 1
  slli  s7, a4, 0
  sub   a5, t1, s4
  .option rvc
  c.addi a5, 25
  .option norvc
  beqz  a0, .Lshape2
  add   a7, a3, t4
  xor   t0, a5, t0
  addi  t1, t1, -24
  xori  a7, t2, 3
  srli  a2, a3, 33
  .option rvc
  c.mv  s5, a3
  .option norvc
  xor   a4, s4, t0
  srli  s6, a1, 16
  .option rvc
  c.xor a3, a2
.Lshape2:
  .option norvc
  sltu  t0, t2, a5
  slli  a7, t0, 52
  xor   a7, t0, t2
  .option rvc
  c.nop
  c.xor a3, a3
  .option norvc
  or    s7, s7, t4
  .option rvc
  c.nop
  c.nop
  .option norvc
  mul   a7, a6, t2
  bnez  s0, block1_head
block1_out:
  sub   a4, a1, a7
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add t3, t0
  .option norvc
  sub   a1, a7, a4
  .option rvc
  c.xor a3, a5
  .option norvc
  slli  a6, s5, 5
  .globl block2_head
block2_head:
  .option rvc
  c.xor a1, a3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t2, t1, s2
  addiw a4, a2, -51
  addiw t0, a5, 29
  xori  t1, a5, 17
  .option rvc
  c.xor a2, a3
  .option norvc
  or    a4, t3, s4
  .option rvc
  .2byte 0x0004
  .option norvc
  xori  t2, t3, 42
  srli  a0, s2, 47
  andi  a0, a0, 1
  sltu  a7, s2, t3
  .option rvc
  c.li  s6, 11
  .option norvc
  slli  a3, t3, 7
  srli  a7, t2, 52
  beqz  a0, block2_out
  slli  t4, t2, 35
  mul   t0, s4, t4
  sub   a7, a5, t3
  .option rvc
  c.add s7, s4
  .option norvc
  xor   s7, s4, a4
  .option rvc
  c.add a1, s5
  c.addi a2, -19
.Lshape3:
  c.xor a4, a1
  .option norvc
  add   t1, a2, a4
  .option rvc
  c.mv  s7, t4
  .option norvc
  bnez  s0, block2_head
block2_out:
  .option rvc
  c.and a3, a4
  /* block 3 */
  .option norvc
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  t4, a5, -35
  mul   a6, s4, a2
  .option rvc
  c.nop
  .option norvc
  addiw a4, t1, 59
  addi  t3, a1, 63
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option rvc
  c.mv  s4, t3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 33
  andi  a0, a0, 1
  slli  a2, a1, 17
  .option rvc
  c.add t3, a2
  .option norvc
  beqz  a0, .Lshape4
  sub   t2, a2, a2
  srli  a7, t1, 15
  .option rvc
  c.add t3, t4
  .option norvc
  sltu  t2, s6, s2
  .option rvc
  c.addi s5, 29
  c.li  t0, -29
  .option norvc
  add   a5, a6, t1
  .option rvc
  c.add s4, t1
  .option norvc
  sltu  a1, a1, t1
  addi  s5, s4, 0
.Lshape4:
  .option rvc
  c.nop
  c.bnez s0, block3_head
block3_out:
  c.add s6, t4
  /* block 4 */
  .option norvc
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   t1, t3, a4
  mul   t3, a4, a1
  srli  t0, a3, 23
  .option rvc
  c.mv  a2, t4
  .globl block4_head
block4_head:
  c.mv  t4, s5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a7, a6, 49
  sltu  s6, a7, s6
  addi  s4, t4, 29
  .option rvc
  c.li  a4, 20
  c.addi s6, -4
  .option norvc
  addi  s7, s4, -28
  .option rvc
  c.and a1, a3
  c.addi a1, -10
  .option norvc
  .4byte 0x0000702b
  mul   s5, t0, s6
  srli  a0, s2, 37
  andi  a0, a0, 1
  mul   s7, s5, t3
  sub   t0, s6, a6
  addi  t3, a2, 53
  .option rvc
  c.beqz a0, block4_out
  .option norvc
  addiw a1, s4, 10
  add   a4, a5, t4
.Lshape5:
  addiw a7, s4, 54
  .option rvc
  c.nop
  .option norvc
  xor   t0, a5, s5
  xori  a3, a6, 20
  add   a5, s6, a3
  slli  s4, s7, 12
  .option rvc
  c.nop
  c.bnez s0, block4_head
block4_out:
  c.xor a2, a3
  /* block 5 */
  .option norvc
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a2, a3
  .option norvc
  slli  t4, s7, 21
  xori  s7, t4, -56
  .option rvc
  c.and a4, a4
  c.addi a3, -16
  c.and a3, a1
  .globl block5_head
block5_head:
  .option norvc
  xor   s7, t3, s7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   a1, a3, t2
  slli  a2, a1, 30
  sub   a5, s7, a6
  xor   a2, t3, s7
  addi  a6, t1, -17
  mul   t4, s4, t4
  .option rvc
  c.add t2, a4
  .option norvc
  sub   t4, s2, s4
  add   s7, s4, s7
  addi  a3, s4, -34
  xori  a1, a1, -34
  sub   a5, a5, t2
  sltu  s4, t1, s6
  sltu  s6, a5, a2
  xor   a2, s6, s2
  or    a6, a1, t3
  mul   t4, s6, s6
  or    t2, t3, a3
  srli  a1, a2, 12
  or    s4, s2, s7
  or    t3, a7, t1
  slli  a5, t2, 54
  srli  a4, a3, 46
  addiw s7, a6, -2
  srli  t1, s5, 62
  sub   t2, s6, s6
  srli  a3, a1, 47
  mul   s6, a6, a1
  or    a7, a1, a7
  .option rvc
  .2byte 0x2001
  .option norvc
  mul   a6, a1, a5
  srli  a0, s2, 60
  andi  a0, a0, 1
  .option rvc
  c.xor a3, a5
  c.xor a3, a2
  c.nop
  .option norvc
  add   s5, t1, s5
  .option rvc
  c.and a5, a3
  c.nop
  c.xor a3, a4
  c.add t0, s5
  c.beqz a0, .Lshape6
  c.li  s5, 28
  .option norvc
  slli  s7, s5, 55
  .option rvc
  c.add a4, a4
  .option norvc
  xor   a1, t2, a2
  sub   a6, a5, a7
  mul   t2, t1, t1
  xor   a5, a2, a3
  .option rvc
  c.li  t1, -22
.Lshape6:
  c.xor a2, a5
  c.bnez s0, block5_head
block5_out:
  .option norvc
  slli  s6, t2, 38
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   a5, s6, s2
  addi  s5, a5, 58
  xori  s6, s2, -24
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  sub   t3, a4, a6
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  s5, s2, 29
  slli  t3, a3, 27
  addi  a2, t3, 44
  slli  s7, s6, 16
  addi  s5, s6, 20
  .option rvc
  c.mv  s4, a7
  .option norvc
  .4byte 0x0000a063
  sltu  a5, a1, s4
  srli  a0, s2, 49
  andi  a0, a0, 1
  .option rvc
  c.mv  s7, a6
  .option norvc
  beqz  a0, block6_out
  .option rvc
  c.add t1, a3
  c.addi a4, 19
  c.slli s6, 39
  .option norvc
  add   s6, a6, t3
.Lshape7:
  addiw a7, a1, 55
  .option rvc
  c.and a3, a3
  c.bnez s0, block6_head
block6_out:
  .option norvc
  srli  t0, a6, 26
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    a4, t2, s4
  addiw s7, t1, -11
  addi  a5, s2, 16
  srli  a6, a2, 63
  mul   s7, t0, s4
  .option rvc
  c.nop
  c.mv  t4, a3
  .globl block7_head
block7_head:
  c.nop
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t1, a5, a2
  mul   t1, t1, s5
  .option rvc
  c.addi s6, -5
  c.and a3, a2
  .option norvc
  mul   a1, t0, t1
  mul   a6, t1, s2
  addi  t4, a5, -42
  sub   t4, s7, t4
  or    t2, s2, a5
  slli  t1, s4, 9
  add   a1, s5, s6
  add   a4, s5, a3
  sub   a2, t3, a3
  sltu  t2, a7, a5
  sltu  a7, t1, t1
  mul   t3, s7, t0
  srli  a0, s2, 55
  andi  a0, a0, 1
  xori  t1, a6, 3
  slli  a4, a5, 46
  slli  t2, s6, 12
  .option rvc
  c.li  t1, 24
  c.mv  s5, s4
  c.slli t4, 63
  c.xor a1, a4
  c.nop
  .option norvc
  slli  t4, t4, 58
  beqz  a0, .Lshape8
  srli  a1, a7, 51
  .option rvc
  c.li  a5, -24
  .option norvc
  xori  s5, a4, -11
  slli  t3, a7, 37
  xori  t3, a5, 25
  slli  s7, s4, 20
  slli  a5, a4, 19
  xor   t3, s4, a2
  .option rvc
  c.mv  a4, t2
.Lshape8:
  c.li  a1, -14
  .option norvc
  addi  s6, a6, -58
  mul   t4, t0, s5
  or    a2, t2, t4
  addi  a1, t2, -26
  mul   a6, a1, a7
  sltu  a2, s2, a6
  addiw a4, t2, -13
  bnez  s0, block7_head
block7_out:
  srli  s6, a1, 15
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  s4, a5
  .option norvc
  sub   s6, t3, t2
  xori  s5, a7, 12
  addiw s4, s7, -60
  .option rvc
  c.nop
  .globl block8_head
block8_head:
  .option norvc
  add   a5, t4, s5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  t0, a5, 27
  slli  a5, a2, 50
  .4byte 0x04000033
  .option rvc
  c.add a3, a5
  .option norvc
  srli  a0, s2, 50
  andi  a0, a0, 1
  .option rvc
  c.nop
  .option norvc
  slli  a4, s5, 23
  .option rvc
  c.li  a6, -3
  c.nop
  c.mv  a1, s6
  .option norvc
  xori  t2, a6, -63
  sltu  s6, t3, t2
  or    t0, a6, t2
  .option rvc
  c.slli s5, 13
  .option norvc
  beqz  a0, .Lshape9
  mul   t1, s5, s7
  .option rvc
  c.li  a3, 30
  c.xor a3, a5
  .option norvc
  add   a5, a6, t3
  .option rvc
  c.and a2, a4
  .option norvc
  or    a5, s6, s2
  sltu  a6, a1, s6
  addiw s7, t2, -29
  .option rvc
  c.nop
  c.li  a3, 14
.Lshape9:
  .option norvc
  slli  s4, a6, 24
  srli  t4, a1, 63
  .option rvc
  c.addi t4, 3
  c.slli t1, 31
  .option norvc
  addi  a5, a2, -51
  sub   t0, a7, t2
  addi  s6, s4, -27
  .option rvc
  c.and a1, a5
  .option norvc
  bnez  s0, block8_head
block8_out:
  .option rvc
  c.slli a2, 59
  /* block 9 */
  .option norvc
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw a3, a3, 46
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option rvc
  c.add s5, s5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a7, a5, 9
  sub   a6, t3, s2
  .option rvc
  c.li  a4, -15
  c.and a3, a1
  .option norvc
  addi  a2, t1, -36
  addi  a2, a2, 39
  .option rvc
  c.nop
  .option norvc
  srli  a6, t4, 56
  or    s5, t4, s6
  .option rvc
  .2byte 0x8000
  .option norvc
  or    t0, a4, a7
  srli  a0, s2, 53
  andi  a0, a0, 1
  srli  s5, a1, 39
  .option rvc
  c.nop
  .option norvc
  sub   t0, s2, a7
  .option rvc
  c.nop
  .option norvc
  addiw t3, a1, 12
  .option rvc
  c.nop
  .option norvc
  mul   a2, s4, s4
  beqz  a0, .Lshape10
  add   s7, a4, t3
  or    a3, t3, a5
  xori  s5, t2, -11
  .option rvc
  c.li  s4, -2
  .option norvc
  mul   a6, s5, s6
  addiw s5, a7, 60
  addiw s4, t1, -31
  .option rvc
  c.addi a3, 18
.Lshape10:
  .option norvc
  srli  t0, a1, 12
  .option rvc
  c.add a3, a4
  .option norvc
  srli  a7, t2, 1
  addi  t3, s6, 61
  xori  a4, t3, 28
  addi  t4, t3, 30
  .option rvc
  c.mv  t0, s7
  .option norvc
  or    t1, t2, a3
  .option rvc
  c.xor a2, a1
  .option norvc
  bnez  s0, block9_head
block9_out:
  .option rvc
  c.and a1, a5
  /* block 10 */
  .option norvc
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   t4, a4, a4
  .option rvc
  c.slli a7, 6
  .globl block10_head
block10_head:
  c.xor a4, a1
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.and a2, a4
  .option norvc
  srli  a6, s2, 10
  add   a1, a5, t2
  or    a2, s4, s6
  srli  a0, s2, 40
  andi  a0, a0, 1
  xori  t2, s4, -37
  .option rvc
  c.and a3, a2
  .option norvc
  beqz  a0, .Lshape11
  xor   s7, a4, a1
  addiw s7, a5, 47
  .option rvc
  c.addi a6, 15
  .option norvc
  addiw a6, t1, -30
  .option rvc
  c.add t1, a7
  c.nop
  c.nop
  .option norvc
  sltu  s6, a5, s4
  .option rvc
  c.addi a4, -17
  c.and a2, a3
  c.li  a7, -7
  c.slli s7, 48
.Lshape11:
  .option norvc
  srli  s4, t0, 23
  .option rvc
  c.bnez s0, block10_head
block10_out:
  .option norvc
  xori  s4, a2, -7
  /* block 11 */
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  t2, s4, s7
  addi  a4, t3, -15
  .option rvc
  c.xor a4, a1
  .globl block11_head
block11_head:
  .option norvc
  mul   a3, t0, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw s5, a7, -42
  .option rvc
  c.mv  a5, t0
  .option norvc
  xori  a5, a6, -14
  addi  s6, a1, -10
  xori  t2, s6, -55
  addi  a2, s2, 5
  xori  t3, a4, 22
  or    a7, s4, a2
  xori  a5, a6, -8
  sltu  a7, t1, a7
  or    s7, a7, s2
  .option rvc
  c.nop
  .option norvc
  sltu  t3, s7, s2
  add   t0, t0, a2
  add   a3, a7, t4
  mul   t0, a6, a7
  addi  s5, s6, -26
  .option rvc
  c.li  t4, -8
  c.and a5, a1
  .option norvc
  .4byte 0x0000000b
  xori  s6, t4, -25
  srli  a0, s2, 36
  andi  a0, a0, 1
  add   a4, s2, s5
  xori  a3, s6, -23
  xor   s4, a7, t0
  addiw t3, t1, -27
  .option rvc
  c.addi t1, -23
  .option norvc
  sltu  t2, t2, s7
  xor   a6, a3, a2
  .option rvc
  c.beqz a0, .Lshape12
  c.li  s5, -2
  .option norvc
  xor   t0, s5, t2
  add   a6, t4, s2
  addi  a4, t1, 12
  or    t2, t3, s2
  .option rvc
  c.mv  s4, t0
  c.xor a5, a3
  c.and a2, a4
  c.nop
  .option norvc
  mul   a3, a6, a3
  or    s4, t4, s5
.Lshape12:
  mul   s7, t4, s4
  xor   a3, a2, t0
  add   s6, s2, a5
  xor   a6, t4, t2
  addi  s6, a3, -19
  xori  t2, s4, 44
  .option rvc
  c.mv  a5, a7
  .option norvc
  srli  a7, a1, 0
  .option rvc
  c.addi a4, -19
  c.bnez s0, block11_head
block11_out:
  .option norvc
  add   s4, a5, a1
  /* pass loop */
  addi  s1, s1, -1
  or    s5, s6, s2
  or    t1, a1, a5
  mul   t2, a6, a3
  .option rvc
  c.and a1, a1
  .option norvc
  xor   a1, s7, a6
  .option rvc
  c.and a1, a2
  .option norvc
  beqz  s1, pass_done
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

  program_data
