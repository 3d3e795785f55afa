/* ============================================================================
 * shape1.S
 * Random-shape stress of loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 120
  li    s2, 971477687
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
  c.add a6, s7
  .option norvc
  xori  a6, a4, -28
  sub   a2, s4, s6
  .option rvc
  c.mv  a1, a3
  .option norvc
  addiw a7, t0, 19
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  sub   a7, s2, t0
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a3, s6, 10
  .option rvc
  c.xor a5, a3
  c.and a3, a4
  .option norvc
  addi  a1, a1, -51
  sltu  s4, s5, a3
  xori  t1, t3, 21
  addi  s5, a4, -39
  addiw a1, a2, -19
  addi  a7, s6, -31
  srli  s5, s4, 53
  sltu  a7, a1, t1
  or    t2, a1, a7
  or    s4, a4, a2
  add   a7, s6, t1
  srli  a0, s2, 57
  andi  a0, a0, 1
  sltu  a7, t0, a1
  sltu  s6, a5, s7
  xori  s4, a6, -6
  beqz  a0, .Lshape1
  sub   a7, a6, a7
  .option rvc
  c.li  s5, -26
  .option norvc
  addi  a2, s2, 36
  or    s7, t2, s2
  .option rvc
  c.li  a5, -3
  .option norvc
  xori  a7, a1, 41
  xori  a2, a2, 30
  or    a5, a3, t4
  .option rvc
  c.xor a5, a1
  c.nop
  c.addi a1, 7
  .option norvc
  slli  s7, a3, 17
  .option rvc
  c.li  s6, 15
  c.addi a5, 19
.Lshape1:
  c.xor a1, a4
  .option norvc
  bnez  s0, block0_head
block0_out:
  .option rvc
  c.nop
  /* block 1 */
  .option norvc
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  sub   a3, a3, a3
  .option rvc
  c.li  t1, 21
  .globl block1_head
block1_head:
  c.and a4, a4
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw a1, t2, -59
  xori  a4, s7, -62
  or    a5, a7, s2
  .option rvc
  c.xor a4, a2
  .option norvc
  srli  s5, a7, 28
  or    t3, a7, a5
  or    a2, a3, t1
  srli  s7, t1, 48
  slli  s7, t3, 9
  .option rvc
  c.slli a2, 44
  c.xor a5, a1
  .option norvc
  add   s4, s6, a7
  .option rvc
  c.slli t0, 50
  .option norvc
  xor   a2, a4, s6
  addi  t4, a3, 57
  addiw t1, a6, -55
  slli  a6, t0, 20
  srli  s4, t0, 49
  addi  a5, s6, -63
  addiw s4, s2, 19
  addi  a7, a4, -2
  mul   s4, a3, t2
  slli  t3, t1, 10
  srli  a0, s2, 34
  andi  a0, a0, 1
  srli  a1, a7, 4
  or    t3, a5, s7
  .option rvc
  c.nop
  .option norvc
  mul   a3, t0, s6
  mul   a6, s2, s2
  or    s4, a7, t2
  .option rvc
  c.slli s7, 13
  .option norvc
  beqz  a0, .Lshape2
  mul   a1, s4, a1
  xor   s4, a4, s7
  .option rvc
  c.nop
  c.and a2, a4
  .option norvc
  mul   t3, s5, s7
  xori  a7, s5, -31
  .option rvc
  c.addi a2, -20
  .option norvc
  slli  a1, t2, 31
  mul   a4, s7, a4
  add   a7, s2, s5
.Lshape2:
  mul   s5, s2, a6
  sub   a7, a5, t0
  .option rvc
  c.xor a3, a5
  .option norvc
  bnez  s0, block1_head
block1_out:
  xor   a7, a7, a7
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   a3, t1, s4
  srli  s5, a5, 2
  .option rvc
  c.li  a7, 13
  .globl block2_head
block2_head:
  c.xor a5, a3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add a3, s7
  .option norvc
  or    a2, s2, s7
  or    a4, a7, a6
  .option rvc
  c.li  a2, -15
  .option norvc
  srli  a0, s2, 47
  andi  a0, a0, 1
  sltu  t4, s5, a7
  srli  a2, a7, 58
  sltu  t4, s4, a7
  sub   a1, t3, a3
  .option rvc
  c.add t3, t1
  c.slli a4, 48
  .option norvc
  beqz  a0, .Lshape3
  mul   s4, a5, t3
  addi  s5, a6, -17
  xor   t3, t2, s7
  xori  t4, a2, 12
  srli  s4, a6, 63
  xor   a4, s4, a1
  srli  t0, t1, 6
  slli  t1, t1, 53
  .option rvc
  c.li  s6, -23
  .option norvc
  srli  a2, s4, 60
  .option rvc
  c.nop
  .option norvc
  mul   s7, s5, t2
.Lshape3:
  xori  t2, t4, 59
  .option rvc
  c.slli a1, 1
  c.addi a6, -6
  c.and a3, a4
  .option norvc
  srli  t3, a3, 61
  bnez  s0, block2_head
block2_out:
  xor   t0, a2, s2
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add a4, a2
  .option norvc
  add   s6, a4, a7
  addiw a5, a4, -29
  slli  s6, t1, 17
  .option rvc
  c.mv  t0, s7
  .option norvc
  xori  t2, s2, 5
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  addi  a7, t1, -1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add a2, a2
  .option norvc
  sltu  t1, s5, a1
  xor   t0, t1, a3
  .option rvc
  c.mv  t0, t4
  .option norvc
  srli  a0, s2, 44
  andi  a0, a0, 1
  sltu  a3, a4, s6
  .option rvc
  c.add s6, s5
  c.and a3, a2
  .option norvc
  srli  t3, t2, 47
  mul   s6, t3, a3
  add   s7, s6, t2
  .option rvc
  c.li  t2, -5
  .option norvc
  beqz  a0, .Lshape4
  xori  t2, s7, -28
  slli  t3, t4, 56
  xori  t1, s6, 53
  slli  t0, a3, 3
  sltu  s4, s4, a7
  or    s4, a5, a6
  addi  s6, t2, -50
  .option rvc
  c.mv  t2, a1
.Lshape4:
  .option norvc
  mul   s5, a3, t2
  sub   t3, a3, a1
  addi  a4, s5, 61
  .option rvc
  c.xor a4, a3
  .option norvc
  addiw t3, a5, -46
  .option rvc
  c.addi s5, 17
  c.xor a4, a1
  c.addi t4, 14
  .option norvc
  or    a4, s5, s5
  .option rvc
  c.add a6, s4
  .option norvc
  bnez  s0, block3_head
block3_out:
  srli  t3, a7, 37
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.addi s7, -13
  .globl block4_head
block4_head:
  c.slli a5, 50
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.nop
  .option norvc
  srli  a0, s2, 58
  andi  a0, a0, 1
  addi  t0, s7, 49
  xori  t1, s4, 58
  .option rvc
  c.nop
  c.xor a4, a2
  .option norvc
  mul   a7, a5, s4
  .option rvc
  c.slli a2, 43
  c.add a1, s7
  .option norvc
  beqz  a0, .Lshape5
  srli  t0, s5, 20
  mul   a5, t1, s2
  or    a6, a1, a7
  .option rvc
  c.li  t4, 2
  .option norvc
  add   a3, s2, t2
  .option rvc
  c.and a1, a4
  .option norvc
  or    s5, s2, s7
  .option rvc
  c.slli t3, 20
  .option norvc
  slli  t2, s6, 9
  xor   a4, s4, s6
  addi  a1, s4, 11
  .option rvc
  c.li  s6, -31
.Lshape5:
  c.add a5, t2
  c.and a3, a2
  .option norvc
  xori  a4, t3, 56
  .option rvc
  c.xor a4, a1
  .option norvc
  or    a4, a5, a6
  xor   a2, s6, a3
  .option rvc
  c.bnez s0, block4_head
block4_out:
  .option norvc
  srli  a6, a4, 9
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  a5, a7, 61
  sltu  s5, a1, s4
  .option rvc
  c.xor a5, a5
  .globl block5_head
block5_head:
  .option norvc
  xori  t3, a7, 48
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 39
  andi  a0, a0, 1
  mul   a6, t1, t2
  addi  a5, a7, -58
  .option rvc
  c.add a3, a5
  c.beqz a0, block5_out
  .option norvc
  slli  t3, t3, 34
  .option rvc
  c.nop
  .option norvc
  slli  a3, t1, 18
  addi  a1, t2, 28
  .option rvc
  c.mv  a3, s6
.Lshape6:
  .option norvc
  sub   a6, a5, t2
  .option rvc
  c.mv  a7, s5
  .option norvc
  xor   a5, s2, s4
  or    a6, t3, s2
  sub   t3, a2, a2
  .option rvc
  c.mv  s4, s7
  .option norvc
  bnez  s0, block5_head
block5_out:
  sltu  s7, t4, s5
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   s6, s5, s5
  srli  t3, s2, 53
  .option rvc
  c.xor a3, a5
  c.and a3, a5
  c.add a4, s6
  c.add s4, a2
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  .option norvc
  mul   a4, s2, t0
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   t0, a3, t4
  sltu  a6, t0, s5
  add   a5, a4, s6
  or    t2, a1, t3
  or    s6, s2, s4
  .option rvc
  c.xor a1, a3
  .option norvc
  slli  s6, t3, 63
  addi  a5, s7, 11
  slli  a2, a7, 60
  mul   a1, a6, a7
  sub   t0, a7, a2
  xori  a4, t2, 43
  srli  a5, t3, 10
  xor   a6, t0, t2
  srli  a0, s2, 55
  andi  a0, a0, 1
  sub   t2, t1, t4
  xori  a4, s2, -18
  addiw t1, a5, -45
  add   a3, s2, a2
  .option rvc
  c.beqz a0, .Lshape7
  .option norvc
  or    t1, s5, a3
  .option rvc
  c.add t0, a6
  .option norvc
  add   a1, a6, a5
  add   s4, a1, s7
  add   t4, t3, s7
  sltu  a6, a6, a4
  xori  s6, t1, 61
  addi  s7, t1, -51
  sltu  a6, t3, a5
  .option rvc
  c.addi s7, 20
.Lshape7:
  .option norvc
  xor   s6, t1, a1
  bnez  s0, block6_head
block6_out:
  xori  t0, a5, 44
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli s7, 6
  .option norvc
  addi  a6, s4, -24
  .globl block7_head
block7_head:
  srli  s6, a2, 59
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  a2, a5, s7
  .option rvc
  c.mv  s6, a2
  c.mv  a3, s4
  .option norvc
  add   s7, s5, a3
  .option rvc
  c.add t2, t1
  .option norvc
  xor   t0, s5, s6
  slli  t0, t4, 27
  sltu  a2, a6, s4
  addiw a2, t3, 36
  add   a7, s4, s4
  addi  a7, s5, -17
  srli  a6, s7, 27
  addiw s6, t2, 61
  mul   a6, s7, a7
  srli  a0, s2, 45
  andi  a0, a0, 1
  or    t1, a1, s2
  .option rvc
  c.and a3, a1
  .option norvc
  addi  a5, t4, -34
  xor   t3, s4, s6
  .option rvc
  c.and a3, a5
  .option norvc
  addiw t2, s4, -54
  .option rvc
  c.beqz a0, block7_out
  .option norvc
  xori  a5, a2, 41
  slli  a5, s2, 57
  mul   a5, a7, t1
  .option rvc
  c.and a4, a5
  c.add a4, t2
.Lshape8:
  .option norvc
  add   a7, a5, a2
  .option rvc
  c.slli a3, 59
  c.xor a3, a2
  c.slli a3, 52
  .option norvc
  addiw s4, s7, 34
  .option rvc
  c.xor a4, a3
  c.bnez s0, block7_head
block7_out:
  .option norvc
  or    s4, a7, s7
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    a3, t3, s5
  srli  t1, t2, 15
  add   a3, s4, t1
  xori  t2, s7, -46
  .globl block8_head
block8_head:
  sltu  t4, t3, t4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  a6, s7, s4
  xor   t4, a1, a7
  srli  a0, s2, 52
  andi  a0, a0, 1
  srli  s6, s6, 4
  .option rvc
  c.slli t2, 32
  .option norvc
  xori  a1, a5, -6
  add   t0, t0, s2
  .option rvc
  c.and a2, a5
  .option norvc
  slli  a3, t3, 13
  .option rvc
  c.xor a4, a2
  c.mv  a6, t3
  .option norvc
  srli  s7, t2, 36
  .option rvc
  c.xor a2, a2
  .option norvc
  beqz  a0, .Lshape9
  .option rvc
  c.mv  a3, a3
  c.slli a4, 55
  .option norvc
  slli  s5, s7, 32
  slli  s4, t1, 41
  sub   a7, a5, s5
  .option rvc
  c.slli a6, 9
  .option norvc
  add   t2, t0, a6
  srli  a5, t1, 32
  add   s4, s4, a5
.Lshape9:
  xori  a4, a2, 27
  .option rvc
  c.nop
  .option norvc
  addi  t2, s6, 36
  .option rvc
  c.and a5, a4
  .option norvc
  addiw a7, t2, -20
  .option rvc
  c.slli s7, 28
  .option norvc
  sltu  t3, a1, t1
  slli  t1, s4, 29
  mul   a7, t4, t1
  .option rvc
  c.addi a5, -28
  c.bnez s0, block8_head
block8_out:
  .option norvc
  or    t2, a3, a1
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add s5, s7
  .option norvc
  addi  t4, s4, 0
  sltu  t2, t0, s6
  .option rvc
  c.addi a6, 23
  c.addi a6, 3
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  add   a3, t1, t4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   s6, a1, a7
  .option rvc
  c.addi t1, 20
  .option norvc
  mul   s7, s4, t2
  .option rvc
  c.li  s7, 19
  .option norvc
  srli  a0, s2, 46
  andi  a0, a0, 1
  srli  a5, t0, 47
  slli  t1, t4, 39
  slli  t3, a4, 27
  .option rvc
  c.add a2, a5
  c.slli a7, 12
  .option norvc
  beqz  a0, .Lshape10
  srli  t4, t4, 2
  slli  a2, s4, 26
  .option rvc
  c.xor a5, a1
.Lshape10:
  .option norvc
  addi  t3, s5, 63
  .option rvc
  c.li  s4, 9
  c.xor a2, a4
  c.addi a7, 8
  .option norvc
  sltu  s6, s5, s2
  .option rvc
  c.li  s6, 23
  .option norvc
  addi  s5, s4, 32
  mul   a2, s2, a2
  sltu  s6, t2, a2
  slli  t3, a5, 32
  .option rvc
  c.xor a4, a5
  c.bnez s0, block9_head
block9_out:
  .option norvc
  addi  a5, s7, -17
  /* block 10 */
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli t1, 5
  .option norvc
  mul   a2, t3, t1
  .option rvc
  c.nop
  .option norvc
  xori  s5, a7, -3
  xor   s6, s7, t0
  .option rvc
  c.addi a3, 19
  c.xor a1, a3
  .option norvc
  xor   t4, t0, t2
  .globl block10_head
block10_head:
  addiw s4, a1, -46
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 39
  andi  a0, a0, 1
  slli  s5, s4, 40
  .option rvc
  c.slli a7, 45
  .option norvc
  add   a5, a6, s6
  sltu  a4, t1, t4
  xor   t2, a7, a1
  addi  t4, t2, -27
  .option rvc
  c.beqz a0, block10_out
  .option norvc
  addiw t4, s5, -30
  srli  a4, t4, 30
  xori  a4, t2, -44
  srli  s6, t0, 25
  .option rvc
  c.add s6, a3
  .option norvc
  sub   t3, t2, s6
.Lshape11:
  .option rvc
  c.slli a1, 44
  .option norvc
  xori  t1, s4, 23
  addi  a4, a4, -42
  .option rvc
  c.xor a3, a1
  .option norvc
  bnez  s0, block10_head
block10_out:
  .option rvc
  c.xor a2, a4
  /* block 11 */
  .option norvc
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  t3, s7, -59
  .option rvc
  c.and a2, a5
  c.addi a3, -3
  .option norvc
  addiw a7, s2, 30
  .option rvc
  c.and a1, a1
  c.mv  t1, s7
  .globl block11_head
block11_head:
  c.li  s5, 27
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  t4, a1, 52
  srli  a0, s2, 50
  andi  a0, a0, 1
  .option rvc
  c.li  a3, -2
  .option norvc
  xori  a3, s2, 11
  addiw t0, t0, -51
  beqz  a0, .Lshape12
  or    a6, a4, s6
  .option rvc
  c.mv  a5, a6
  .option norvc
  xor   a1, t0, a5
  .option rvc
  c.and a3, a5
  .option norvc
  xori  s4, a4, -53
  xori  t2, a3, -36
  addi  s5, t3, -29
  xori  a4, s4, 2
  srli  a3, s5, 45
.Lshape12:
  add   t3, s6, a4
  sub   t3, s4, t0
  slli  t4, a2, 61
  .option rvc
  c.nop
  c.xor a5, a1
  .option norvc
  bnez  s0, block11_head
block11_out:
  sltu  t4, t0, t4
  /* pass loop */
  addi  s1, s1, -1
  .option rvc
  c.addi t3, -21
  .option norvc
  addi  t4, a2, 0
  xor   s5, t4, s4
  addi  a4, a3, 0
  xori  t3, a5, 8
  sltu  s7, a2, s4
  .option rvc
  c.li  a5, 11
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
