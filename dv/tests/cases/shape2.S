/* ============================================================================
 * shape2.S
 * Random-shape stress of loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 110
  li    s2, 1986132999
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
  mul   t2, s5, s4
  .option rvc
  c.xor a2, a3
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option norvc
  xor   t0, s6, a1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 48
  andi  a0, a0, 1
  sltu  a2, a7, a2
  sltu  a6, a7, t4
  .option rvc
  c.xor a3, a5
  .option norvc
  sltu  s7, a6, s7
  .option rvc
  c.nop
  .option norvc
  beqz  a0, block0_out
  sltu  t3, s2, a7
  sltu  s5, a2, t1
.Lshape1:
  xori  t3, a4, 14
  slli  a4, s7, 18
  .option rvc
  c.li  s4, -11
  .option norvc
  srli  a2, a2, 2
  add   t0, a1, t0
  add   s6, a3, t4
  bnez  s0, block0_head
block0_out:
  .option rvc
  c.and a2, a1
  /* block 1 */
  .option norvc
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add s6, t2
  .globl block1_head
block1_head:
  .option norvc
  mul   a4, s2, a6
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli a4, 27
  .option norvc
  sub   a1, s6, t3
  .option rvc
  c.mv  s5, a3
  .option norvc
  srli  t0, t2, 38
  srli  a0, s2, 50
  andi  a0, a0, 1
  or    t3, s5, t0
  .option rvc
  c.li  t3, -18
  .option norvc
  add   s7, s6, t1
  addi  a1, a5, -57
  .option rvc
  c.mv  s6, s5
  .option norvc
  beqz  a0, .Lshape2
  mul   t1, s7, a6
  addiw a3, t0, 32
  .option rvc
  c.nop
  .option norvc
  xori  t3, s5, 6
  .option rvc
  c.xor a4, a1
  .option norvc
  xor   s7, t1, t1
  .option rvc
  c.mv  t4, a4
  c.nop
.Lshape2:
  .option norvc
  xori  s6, a1, -36
  addi  s5, a3, 28
  srli  a3, a6, 46
  xor   a3, a6, a2
  .option rvc
  c.mv  a1, a5
  .option norvc
  xori  a5, t2, -52
  .option rvc
  c.li  t3, -29
  .option norvc
  addi  a3, a6, 45
  .option rvc
  c.add s5, t4
  c.add t2, s6
  .option norvc
  bnez  s0, block1_head
block1_out:
  .option rvc
  c.mv  t4, s4
  /* block 2 */
  .option norvc
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  sub   s4, t4, a7
  .globl block2_head
block2_head:
  srli  a7, t3, 7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a6, s5, 16
  srli  t2, s6, 47
  addiw a1, s5, -16
  add   s5, a3, s6
  add   s4, t1, a2
  or    t4, t1, a6
  .option rvc
  c.li  s6, -17
  .option norvc
  sub   s5, s7, a5
  mul   t2, a4, a1
  xori  a7, a7, 4
  mul   t2, s5, s7
  addi  t2, t3, -25
  xori  a3, a5, 0
  add   a4, a3, a3
  xori  s7, a2, 5
  sub   s5, a1, a7
  srli  a0, s2, 56
  andi  a0, a0, 1
  .option rvc
  c.nop
  c.mv  t1, a1
  .option norvc
  add   s4, a2, s5
  slli  a5, a5, 53
  slli  s7, a3, 36
  xori  a2, a6, -35
  .option rvc
  c.mv  a6, a5
  .option norvc
  beqz  a0, .Lshape3
  addi  a4, s5, -21
  sub   a7, a3, t1
  srli  a5, a4, 45
  addi  s4, t3, -27
  or    s5, s6, a7
  sltu  t0, t3, a2
  .option rvc
  c.mv  a3, t4
  c.addi a2, -4
.Lshape3:
  c.mv  t1, t4
  .option norvc
  xor   a3, s5, s7
  or    s4, s4, a1
  slli  a3, a1, 18
  srli  t3, s4, 38
  srli  t1, s2, 22
  add   s4, t3, a5
  .option rvc
  c.slli a3, 57
  .option norvc
  sub   t4, a2, s5
  .option rvc
  c.bnez s0, block2_head
block2_out:
  c.li  t1, -10
  /* block 3 */
  .option norvc
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  t4, s5, t0
  addi  t1, t1, -20
  .option rvc
  c.mv  s7, t3
  c.and a3, a5
  .option norvc
  slli  s5, a2, 14
  xor   a5, a4, a6
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option rvc
  c.slli a5, 23
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  t4, t3, t2
  srli  a0, s2, 58
  andi  a0, a0, 1
  add   s4, t2, s2
  .option rvc
  c.beqz a0, .Lshape4
  c.addi s6, 3
  .option norvc
  add   a2, a5, s7
  .option rvc
  c.nop
  .option norvc
  xori  a5, a7, -15
  xori  s7, a1, 60
  .option rvc
  c.and a2, a1
  c.and a4, a1
  c.slli a6, 18
  c.add a7, t0
  .option norvc
  srli  t2, s2, 10
  .option rvc
  c.mv  s5, a7
.Lshape4:
  .option norvc
  add   a2, a7, a3
  sub   s5, t3, s7
  .option rvc
  c.add t1, a2
  c.mv  a1, a4
  .option norvc
  or    a4, a3, t0
  .option rvc
  c.nop
  .option norvc
  add   a2, a2, a6
  addi  s7, a1, 16
  .option rvc
  c.addi t3, 17
  .option norvc
  bnez  s0, block3_head
block3_out:
  .option rvc
  c.mv  s7, t4
  /* block 4 */
  .option norvc
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  t3, t2, 43
  .globl block4_head
block4_head:
  slli  a2, a2, 50
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   s5, t0, a3
  mul   a7, s5, a4
  xor   a2, s7, t1
  add   a4, s2, t0
  xori  s4, a2, -22
  slli  a5, a5, 61
  addi  s4, a1, 45
  addiw a7, t4, -57
  mul   s7, a7, t0
  .option rvc
  c.nop
  .option norvc
  slli  s6, t4, 10
  slli  t3, a6, 24
  xori  a1, t4, -2
  sltu  a7, a3, a6
  xor   a2, a2, t4
  addi  t0, a3, 33
  slli  a4, t3, 14
  or    t0, t4, t3
  xori  t0, s6, 5
  addi  a4, t3, -18
  addi  s5, t1, -19
  xori  s4, s4, -19
  srli  a0, s2, 45
  andi  a0, a0, 1
  beqz  a0, .Lshape5
  sltu  a3, a1, t2
  slli  s5, a5, 49
  slli  t4, s4, 26
  or    t3, s4, t0
  add   s5, a5, t4
  or    s5, s2, a3
  .option rvc
  c.addi s6, -15
  .option norvc
  slli  a1, a5, 14
.Lshape5:
  .option rvc
  c.add s7, t1
  .option norvc
  sub   s6, a1, a7
  addi  s7, a3, 41
  mul   a5, a3, t4
  .option rvc
  c.li  t1, -30
  c.li  a7, 13
  .option norvc
  addi  t3, t3, 31
  .option rvc
  c.addi t0, -13
  .option norvc
  or    s6, s2, t0
  addiw a4, s2, -31
  .option rvc
  c.bnez s0, block4_head
block4_out:
  .option norvc
  sub   s4, s5, t2
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   a2, a2, t4
  or    s6, a7, a7
  mul   s6, a4, t2
  .option rvc
  c.slli t1, 32
  .globl block5_head
block5_head:
  c.addi a4, -32
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  s7, t4, t4
  mul   t4, a2, a7
  srli  a3, a1, 5
  srli  a0, s2, 50
  andi  a0, a0, 1
  add   t2, s7, a3
  addiw t2, a2, 27
  xori  a1, s6, -5
  .option rvc
  c.xor a1, a1
  c.add t0, t1
  .option norvc
  add   s6, s6, a2
  sltu  a4, a5, t3
  .option rvc
  c.xor a1, a3
  .option norvc
  srli  s6, a1, 44
  beqz  a0, .Lshape6
  xori  t0, a5, -20
  .option rvc
  c.and a3, a2
  .option norvc
  mul   a2, t3, t3
  addi  t0, t2, 6
  .option rvc
  c.addi t0, -1
  c.addi s6, -25
  .option norvc
  xori  a6, a1, 41
  .option rvc
  c.xor a4, a5
  c.nop
  .option norvc
  xori  s4, a3, -36
  .option rvc
  c.xor a3, a1
.Lshape6:
  c.mv  s7, s6
  .option norvc
  or    a6, a3, s5
  or    t2, s7, a5
  sub   t4, s2, s2
  or    a7, t4, s2
  addiw a4, a2, -10
  mul   s6, s6, a1
  .option rvc
  c.and a5, a1
  .option norvc
  bnez  s0, block5_head
block5_out:
  addiw a4, t3, -60
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  t1, t1, 61
  xor   a3, a3, a5
  slli  a7, a6, 44
  add   t2, a3, t4
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  sub   t2, a5, t1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t0, a4, t3
  slli  s4, t4, 42
  addi  t0, a5, -16
  .option rvc
  c.addi a7, -19
  .option norvc
  mul   a5, s6, t0
  xor   s5, t4, a3
  sub   a5, t3, t2
  add   a3, t3, a6
  sub   s4, t4, s4
  add   a1, a5, s4
  sub   a6, a6, s5
  addiw a6, s7, -49
  or    a3, s5, t1
  srli  a0, s2, 47
  andi  a0, a0, 1
  xor   t2, a3, a4
  mul   s4, a6, a6
  sltu  t3, t1, t3
  mul   t0, a2, t0
  sub   a1, a5, t2
  beqz  a0, .Lshape7
  addi  a5, a5, -35
  addi  a4, a1, -13
  add   a2, a2, a5
  sltu  a5, s4, a6
  add   t2, t1, a7
  .option rvc
  c.xor a4, a5
  .option norvc
  sltu  a1, t3, a7
  .option rvc
  c.nop
  c.nop
.Lshape7:
  .option norvc
  slli  s4, t3, 37
  .option rvc
  c.bnez s0, block6_head
block6_out:
  .option norvc
  srli  t2, s4, 30
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   a4, a2, a1
  or    a3, s7, t4
  add   a4, t1, s7
  .option rvc
  c.addi a7, -28
  .globl block7_head
block7_head:
  .option norvc
  add   a1, t0, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi s7, -12
  .option norvc
  sltu  t1, a6, s4
  sltu  a4, a2, a4
  xori  a6, s4, 58
  .option rvc
  c.and a3, a1
  .option norvc
  addiw a6, a7, -64
  xor   a6, a5, a7
  or    a7, a5, s4
  xori  t3, s2, 54
  mul   s5, t0, t2
  xori  s7, a2, 34
  slli  a7, t0, 43
  addiw s5, a1, 21
  mul   s5, s5, s2
  sltu  a1, s7, t4
  mul   s4, s5, s6
  sltu  s5, s6, t4
  srli  a0, s2, 48
  andi  a0, a0, 1
  addiw a3, s7, -25
  beqz  a0, .Lshape8
  addiw a5, s4, -29
  or    t3, t1, s2
  xor   a1, a3, s5
  mul   s4, t0, t2
  .option rvc
  c.slli s6, 6
  .option norvc
  addi  s7, s2, -15
  sltu  s7, a1, a5
  slli  a2, t1, 23
  .option rvc
  c.slli s6, 17
.Lshape8:
  c.add a4, s5
  c.addi s7, 15
  c.and a2, a1
  .option norvc
  xori  t3, t3, -60
  add   t2, t0, t2
  mul   a6, s4, a3
  mul   t1, t2, a6
  xori  a1, t2, 14
  .option rvc
  c.addi a5, -11
  .option norvc
  bnez  s0, block7_head
block7_out:
  .option rvc
  c.mv  t4, t0
  /* block 8 */
  .option norvc
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a5, a1
  c.mv  a7, t4
  .option norvc
  or    t2, s6, t0
  xor   a7, s2, t3
  .option rvc
  c.mv  s6, t1
  .globl block8_head
block8_head:
  .option norvc
  mul   t2, a4, a1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t2, s6, s4
  srli  a0, s2, 40
  andi  a0, a0, 1
  srli  t4, a5, 22
  .option rvc
  c.addi t1, -24
  c.li  s4, -23
  .option norvc
  add   a1, s5, a5
  slli  a3, a4, 30
  sub   a4, s6, s5
  beqz  a0, block8_out
  sltu  s5, s2, t3
  .option rvc
  c.slli a7, 12
.Lshape9:
  .option norvc
  srli  t0, s4, 40
  addi  a2, s7, 1
  bnez  s0, block8_head
block8_out:
  .option rvc
  c.mv  t4, a3
  /* block 9 */
  .option norvc
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  a3, a2, 44
  .option rvc
  c.li  s4, 14
  .option norvc
  addiw s4, a4, 49
  sltu  a3, a7, s2
  sltu  a6, a1, t1
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  add   t1, t3, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   a1, s6, t4
  .option rvc
  c.mv  t2, s6
  .option norvc
  mul   a6, a7, a5
  xor   a2, t4, t4
  addiw t4, s2, 0
  or    a6, a6, a5
  add   t2, a3, t0
  srli  s7, t3, 57
  slli  s7, t4, 39
  xori  a5, t2, 44
  srli  a0, s2, 41
  andi  a0, a0, 1
  .option rvc
  c.addi t1, -4
  .option norvc
  beqz  a0, .Lshape10
  or    a1, t0, s7
  addi  s4, a6, -62
  add   s6, t1, s6
  addi  s5, t4, 23
  addiw a6, a2, -25
  add   s5, s6, t4
  .option rvc
  c.li  t0, -15
  .option norvc
  xor   a5, a6, s6
.Lshape10:
  sltu  a7, s5, s7
  addi  a6, a1, 27
  .option rvc
  c.li  s6, -23
  .option norvc
  addi  s7, t0, -60
  srli  s6, a4, 55
  slli  a2, s7, 61
  .option rvc
  c.addi a1, 10
  c.xor a4, a3
  c.xor a4, a2
  .option norvc
  bnez  s0, block9_head
block9_out:
  xor   t3, t3, s7
  /* block 10 */
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add s6, a1
  .option norvc
  or    a3, s6, t0
  .option rvc
  c.slli s5, 5
  .option norvc
  slli  s5, a1, 50
  sub   t0, a4, s7
  .option rvc
  c.li  t2, 2
  .globl block10_head
block10_head:
  .option norvc
  sltu  a6, t4, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   s5, s5, a3
  slli  t1, t1, 16
  sub   a2, a6, s4
  sltu  s7, a2, s5
  addiw t1, t3, 18
  mul   t3, a6, s5
  mul   a3, t0, t3
  sub   a5, t0, t1
  mul   a6, t4, t4
  xori  s5, t4, 31
  mul   a1, s4, a6
  srli  a0, s2, 59
  andi  a0, a0, 1
  slli  s5, t1, 37
  .option rvc
  c.slli s4, 30
  c.nop
  .option norvc
  beqz  a0, .Lshape11
  .option rvc
  c.mv  a4, s5
  c.addi a6, 25
  .option norvc
  slli  t2, t3, 40
  xori  t3, t3, 33
  .option rvc
  c.li  a2, 13
.Lshape11:
  .option norvc
  or    t3, s4, a6
  mul   t1, t3, s2
  or    a5, t4, a7
  .option rvc
  c.and a5, a4
  .option norvc
  slli  a6, s7, 20
  srli  t1, a1, 13
  sub   t4, a5, a1
  .option rvc
  c.slli t2, 36
  .option norvc
  bnez  s0, block10_head
block10_out:
  .option rvc
  c.slli a7, 10
  /* block 11 */
  .option norvc
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  t2, t3, a3
  mul   a6, a5, t1
  slli  a5, s6, 63
  slli  t3, t3, 15
  .option rvc
  c.add a2, a3
  c.nop
  .globl block11_head
block11_head:
  .option norvc
  srli  a4, a3, 58
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   a3, t3, s2
  .option rvc
  c.addi t0, 1
  .option norvc
  add   a2, s7, t3
  slli  s7, s5, 36
  add   a6, a5, s4
  or    s5, a1, a7
  sub   t3, t2, t3
  addiw a5, s5, -58
  add   a3, s5, a2
  xor   s4, s2, s6
  slli  a3, a6, 52
  or    t2, s6, t3
  add   s5, s6, a3
  addiw a2, a2, -27
  mul   a6, t3, a4
  srli  a0, s2, 60
  andi  a0, a0, 1
  .option rvc
  c.li  t2, 3
  c.xor a5, a5
  .option norvc
  addiw t4, t3, 7
  .option rvc
  c.xor a4, a4
  .option norvc
  mul   a5, s4, s7
  .option rvc
  c.addi s4, 24
  .option norvc
  addiw t2, s6, -18
  .option rvc
  c.add t1, s6
  c.addi a4, -27
  c.beqz a0, .Lshape12
  .option norvc
  addiw s4, a5, -22
  addi  a7, s7, 15
  .option rvc
  c.add s6, t4
  .option norvc
  xor   a2, s6, a2
  or    s5, t3, a4
  .option rvc
  c.slli a5, 42
.Lshape12:
  .option norvc
  sub   a4, a3, s7
  add   t3, a7, a4
  .option rvc
  c.xor a4, a1
  c.add t4, t1
  .option norvc
  add   a1, a1, a3
  xor   a3, a2, t3
  sltu  a1, s5, a5
  addi  a5, s7, 17
  .option rvc
  c.mv  a6, t0
  c.bnez s0, block11_head
block11_out:
  .option norvc
  xori  a7, a6, -51
  /* block 12 */
  srli  s0, s2, 32
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.nop
  .option norvc
  xori  s5, t1, 0
  .option rvc
  c.mv  s5, a4
  .option norvc
  add   a6, s6, a2
  sltu  a5, s7, s7
  .option rvc
  c.and a5, a1
  .globl block12_head
block12_head:
  .globl trap_site_4
trap_site_4:
  .option norvc
  add   s4, t0, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi s6, 7
  .option norvc
  sub   a4, t1, a4
  or    s4, a7, t0
  mul   a2, t4, a2
  add   a4, s5, a3
  addiw t1, s4, 57
  xor   a4, a4, a1
  add   a4, a5, s5
  slli  a7, a4, 24
  or    s7, a6, t4
  addi  t2, a2, -20
  addi  a3, t4, -3
  sltu  a5, a3, a3
  srli  a0, s2, 53
  andi  a0, a0, 1
  slli  a6, a3, 6
  xor   s4, a6, a6
  sltu  a1, t3, a6
  srli  a4, t1, 41
  .option rvc
  c.nop
  c.nop
  .option norvc
  beqz  a0, .Lshape13
  add   a5, s5, a5
  xori  a4, s5, 2
  .option rvc
  c.li  a1, -3
  .option norvc
  mul   s7, a5, s6
  add   a5, a7, t1
  add   a2, t4, s7
  .option rvc
  c.add t4, t2
  .option norvc
  slli  s7, t1, 55
  addiw a7, a7, 34
  .option rvc
  c.and a4, a2
.Lshape13:
  .option norvc
  srli  s7, a3, 23
  slli  a7, t3, 48
  sltu  a4, t0, s6
  slli  a3, s2, 10
  bnez  s0, block12_head
block12_out:
  xori  a5, s7, -22
  /* block 13 */
  srli  s0, s2, 39
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add s7, t3
  c.and a2, a3
  .option norvc
  addiw t2, a7, 24
  addiw a7, a7, 57
  slli  s4, t3, 20
  addiw a6, a1, -57
  .option rvc
  c.xor a2, a5
  .globl block13_head
block13_head:
  .option norvc
  xori  t4, t1, 24
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi a7, 8
  c.nop
  .option norvc
  xor   t3, s6, s6
  sltu  s7, t1, s6
  xori  t0, a2, -36
  .option rvc
  c.xor a3, a2
  c.xor a2, a4
  c.nop
  .option norvc
  or    a5, a3, s7
  .option rvc
  c.add s7, a1
  c.add s7, s5
  .option norvc
  add   a4, a3, s2
  or    s7, t2, s4
  xor   t2, s2, s4
  slli  s5, a6, 48
  sltu  a4, a7, s7
  srli  t2, t2, 3
  or    t0, s7, t0
  xori  t1, a7, -63
  mul   s5, t2, t2
  srli  a4, a1, 61
  mul   t2, a6, t4
  addi  t3, a2, -26
  addiw s7, a6, 12
  slli  a3, a3, 33
  xori  s4, s4, 47
  srli  a0, s2, 34
  andi  a0, a0, 1
  .option rvc
  c.slli a5, 6
  .option norvc
  add   a2, t0, a7
  addi  a1, t0, -11
  sub   s5, a6, s5
  beqz  a0, block13_out
  or    t1, t2, s4
  addiw s6, s7, -14
  .option rvc
  c.li  s6, -18
  .option norvc
  xor   t0, a7, a1
  mul   a7, a7, a4
.Lshape14:
  addi  t2, s2, -42
  sltu  s4, a7, t3
  .option rvc
  c.nop
  c.nop
  .option norvc
  add   s5, a4, t2
  .option rvc
  c.bnez s0, block13_head
block13_out:
  .option norvc
  xor   s7, a3, a4
  /* pass loop */
  addi  s1, s1, -1
  .option rvc
  c.xor a4, a1
  c.slli t3, 15
  .option norvc
  addi  t2, a3, 51
  .option rvc
  c.mv  s6, t0
  c.slli a6, 41
  .option norvc
  addi  t1, a3, 59
  .option rvc
  c.nop
  c.add a7, t3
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
