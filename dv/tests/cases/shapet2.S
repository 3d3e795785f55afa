/* ============================================================================
 * shapet2.S
 * Random-shape stress of loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 90
  li    s2, 65617051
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
  xor   t0, s5, a1
  xori  t2, s7, 46
  xori  a7, s6, -55
  sub   a6, t0, t1
  .option rvc
  c.nop
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option norvc
  addi  s5, t1, -60
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 34
  andi  a0, a0, 1
  xor   a1, a6, s7
  .option rvc
  c.li  a4, -5
  .option norvc
  beqz  a0, .Lshape1
  addiw t2, a5, -38
  .option rvc
  c.add t0, s7
  .option norvc
  slli  a5, t1, 30
  .option rvc
  c.mv  a6, t0
  .option norvc
  slli  a7, t2, 31
  .option rvc
  c.addi s5, -19
  .option norvc
  addi  s5, a6, 31
  or    t3, s2, s6
  sltu  s6, t0, a6
  .option rvc
  c.add t0, s7
.Lshape1:
  .option norvc
  addiw s7, a6, 59
  .option rvc
  c.xor a2, a3
  c.slli a2, 30
  c.li  t1, -14
  .option norvc
  or    a2, s2, t1
  sltu  s7, s2, t2
  .option rvc
  c.xor a3, a2
  c.slli t3, 20
  .option norvc
  addi  a1, a4, 42
  .option rvc
  c.and a5, a3
  .option norvc
  bnez  s0, block0_head
block0_out:
  or    a7, a6, s5
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  t1, a1, -51
  addiw a4, t4, -1
  sub   t4, s5, s2
  mul   a6, s7, t2
  .globl block1_head
block1_head:
  sub   s4, s6, t4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  s6, a3, -30
  addi  t2, s6, -36
  .option rvc
  c.add s5, s5
  .option norvc
  sub   a6, t1, a3
  .option rvc
  c.and a3, a4
  c.and a4, a4
  .option norvc
  xori  t2, s4, 27
  sub   t3, t3, a1
  sltu  a7, s6, t3
  addiw a4, a4, -41
  sub   a4, s7, s6
  sltu  a6, t4, a1
  add   a5, s4, a7
  sub   t3, t0, t0
  addiw t1, a3, 63
  sltu  t2, t4, a4
  or    t0, t1, t0
  srli  a0, s2, 36
  andi  a0, a0, 1
  add   a4, a2, a5
  sltu  t3, t2, s6
  beqz  a0, block1_out
  add   a4, t1, a6
  xor   a2, t4, t4
  addi  a3, s7, -40
  .option rvc
  c.addi t0, -31
  c.add a4, a7
  c.and a5, a1
.Lshape2:
  .option norvc
  mul   t1, t1, a1
  .option rvc
  c.xor a3, a4
  .option norvc
  sub   s7, a4, t0
  .option rvc
  c.add s7, t4
  c.bnez s0, block1_head
block1_out:
  .option norvc
  addiw a3, a4, 42
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  s4, t2, 35
  xori  a2, a4, 27
  xor   t0, t0, a5
  or    a2, a6, a7
  .globl block2_head
block2_head:
  addiw a7, t4, -18
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add s5, s6
  .option norvc
  slli  a3, a3, 2
  srli  a4, a5, 57
  or    a5, a6, t1
  addiw t2, s7, 59
  slli  a1, t2, 12
  addi  t3, s2, 57
  srli  s7, t4, 58
  xori  t2, s7, 55
  srli  t4, s4, 24
  xori  a2, a2, -58
  add   a6, t4, s4
  slli  s7, t3, 27
  mul   t1, a2, a6
  xori  s6, t1, 38
  sltu  a7, a5, t1
  addiw a5, s4, -7
  add   s6, s4, t1
  srli  a0, s2, 48
  andi  a0, a0, 1
  beqz  a0, .Lshape3
  xor   s4, a2, t0
  .option rvc
  c.slli s7, 4
  .option norvc
  add   s7, t0, t3
  .option rvc
  c.nop
  .option norvc
  add   s5, t0, t2
  addiw s7, t0, -29
  mul   t4, a6, s6
  xori  a2, a3, -29
  sltu  a5, a7, s5
.Lshape3:
  xori  s6, s6, 54
  xor   a3, s5, a5
  addiw t3, s5, -37
  slli  a1, s6, 56
  .option rvc
  c.slli a4, 35
  .option norvc
  xori  a4, s4, -59
  srli  a2, s4, 14
  .option rvc
  c.add t1, a5
  .option norvc
  bnez  s0, block2_head
block2_out:
  xori  t1, a3, 58
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   s6, t3, t4
  mul   t0, s6, s5
  add   a1, t2, s5
  srli  a5, s7, 32
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  sub   s6, a7, a2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   s6, s5, a4
  slli  a1, a6, 21
  .option rvc
  c.addi a3, -27
  c.nop
  .option norvc
  slli  a2, a4, 50
  .option rvc
  c.mv  a4, s7
  .option norvc
  slli  a3, a2, 18
  or    a4, a6, s7
  add   s6, t3, t4
  add   a7, t4, a4
  addi  t3, a2, -59
  add   s7, t4, a5
  addiw t2, s7, -7
  xor   t3, s5, t4
  addiw t0, t2, 38
  srli  a0, s2, 39
  andi  a0, a0, 1
  slli  a1, a5, 53
  slli  t4, a7, 46
  addi  a6, a2, -41
  add   a7, a4, a3
  beqz  a0, .Lshape4
  sltu  a2, t0, s4
  srli  s5, t3, 38
  .option rvc
  c.addi a2, 23
  .option norvc
  addi  s4, a1, -32
  .option rvc
  c.add a7, a7
  .option norvc
  srli  s6, s2, 40
  or    s7, t1, t1
  srli  s7, s7, 5
  xor   a6, t0, t2
.Lshape4:
  add   a6, a4, t4
  add   t3, t1, s4
  .option rvc
  c.xor a3, a1
  c.li  t0, -19
  c.add t0, s6
  .option norvc
  srli  a4, s5, 49
  xor   t2, s6, a2
  mul   t3, a4, s2
  .option rvc
  c.addi s4, 8
  c.addi s6, -14
  c.bnez s0, block3_head
block3_out:
  .option norvc
  addi  a3, t3, 26
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  t3, a6, 35
  or    a5, t2, s2
  sub   s6, t0, s7
  .option rvc
  c.slli s6, 63
  c.add a2, s7
  .globl block4_head
block4_head:
  .option norvc
  sltu  a5, a5, s5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.and a3, a2
  .option norvc
  slli  s7, s2, 19
  .option rvc
  c.slli a2, 29
  .option norvc
  srli  a4, t4, 1
  xori  a2, s4, -52
  mul   s5, a1, s7
  slli  a2, a7, 30
  .option rvc
  c.and a3, a4
  .option norvc
  mul   a1, t4, s2
  sub   a3, s2, t2
  or    a2, a1, s6
  add   t1, a2, a6
  or    s6, s7, a5
  addi  t2, a4, -21
  sltu  a2, a4, t0
  sub   s6, t1, a6
  addi  t1, a5, 30
  srli  a4, a1, 27
  sub   a5, a6, a3
  sltu  a4, a7, s7
  srli  a0, s2, 44
  andi  a0, a0, 1
  addi  t1, s7, -17
  .option rvc
  c.xor a4, a5
  .option norvc
  addi  a5, a4, 3
  .option rvc
  c.li  t0, 12
  c.and a1, a2
  c.add a4, s4
  c.and a3, a1
  .option norvc
  sltu  s6, s7, a4
  .option rvc
  c.nop
  .option norvc
  sub   a1, s7, t2
  beqz  a0, .Lshape5
  add   a1, s2, t2
  add   a2, t4, t3
  srli  t2, a6, 50
  or    s5, t1, a5
  xori  t4, s4, 13
  sub   s4, s7, s7
  xor   s6, t4, t1
  sltu  s4, a4, a4
.Lshape5:
  mul   a5, a1, a6
  addi  t1, a2, 45
  .option rvc
  c.li  a6, 3
  .option norvc
  sub   s5, a2, t4
  sltu  a2, t3, t3
  xori  s5, t2, -59
  slli  s4, t2, 4
  add   t0, s7, s7
  .option rvc
  c.bnez s0, block4_head
block4_out:
  .option norvc
  addiw t4, a3, -34
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add s6, a2
  .option norvc
  sltu  s7, a6, t4
  sltu  t2, t0, s5
  .option rvc
  c.li  s7, -27
  .option norvc
  slli  s6, a2, 46
  .globl block5_head
block5_head:
  xor   a6, s7, a4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  s5, t4, 21
  add   a7, a2, s5
  slli  t4, s6, 47
  addi  t3, s6, -19
  xori  t0, a4, -22
  .option rvc
  c.add a5, a2
  .option norvc
  xori  a6, a2, -36
  sub   a1, a5, s2
  sub   a2, s2, s5
  sltu  a5, s2, s7
  slli  a7, a5, 11
  xor   t4, t2, a2
  sltu  s4, a5, a3
  xor   t1, t3, a2
  xor   a5, a4, s7
  xori  t1, a5, 19
  slli  t4, s6, 20
  srli  a0, s2, 56
  andi  a0, a0, 1
  .option rvc
  c.mv  t2, s6
  c.nop
  .option norvc
  beqz  a0, block5_out
  addiw a1, a5, -26
  sub   a6, t2, t1
  addi  t2, a4, 16
  .option rvc
  c.slli s4, 51
  c.xor a4, a3
.Lshape6:
  .option norvc
  xor   a1, s6, a6
  xori  a7, a2, -34
  sltu  a4, a5, s2
  .option rvc
  c.xor a3, a1
  c.bnez s0, block5_head
block5_out:
  .option norvc
  addi  t4, a2, -42
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  a1, a6, -21
  xori  a2, s7, -48
  xori  a1, a5, -9
  mul   a5, a4, t1
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  slli  a1, t2, 49
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t1, t2, t2
  slli  a3, s4, 56
  or    s7, a5, s2
  .option rvc
  c.mv  t4, t2
  .option norvc
  srli  t3, t2, 36
  xor   a5, a4, a7
  srli  s7, a1, 52
  mul   s4, t0, a2
  addi  a4, a2, -31
  slli  t1, s4, 58
  srli  a7, t0, 10
  addi  s4, t2, 29
  add   a3, s2, a6
  sub   s7, s5, t4
  addi  t3, t0, -46
  mul   a5, t1, t3
  slli  s4, a1, 55
  addi  a1, t2, -19
  add   a2, a6, a6
  srli  a0, s2, 41
  andi  a0, a0, 1
  srli  s7, a3, 36
  addiw s4, a7, 45
  .option rvc
  c.nop
  c.slli a5, 45
  c.nop
  .option norvc
  sltu  a7, t0, a6
  addi  t2, t3, -27
  .option rvc
  c.li  t2, 11
  .option norvc
  addi  a5, s4, 26
  .option rvc
  c.slli a1, 12
  c.beqz a0, .Lshape7
  .option norvc
  mul   t0, s4, s5
  .option rvc
  c.slli a4, 42
  c.xor a5, a5
  c.xor a1, a3
  .option norvc
  addiw t1, t2, -47
  .option rvc
  c.slli t3, 44
  c.li  t4, 4
  .option norvc
  addiw a2, t1, -30
  .option rvc
  c.li  t4, -19
  .option norvc
  addiw t1, a7, 20
  sltu  a3, a1, t2
.Lshape7:
  xori  a2, a1, 56
  sltu  a2, s5, a6
  addiw s7, a4, -15
  sub   s6, t2, a3
  addiw a6, t1, 49
  mul   s5, s5, t2
  sub   s6, s7, t4
  bnez  s0, block6_head
block6_out:
  slli  t3, t2, 5
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   t2, t3, a3
  .option rvc
  c.nop
  .option norvc
  sub   s7, a5, a4
  .option rvc
  c.slli s5, 35
  .option norvc
  srli  a3, t0, 47
  .globl block7_head
block7_head:
  add   a4, a5, t4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  a6, t3, -25
  .option rvc
  c.nop
  c.li  t2, 15
  .option norvc
  srli  a0, s2, 55
  andi  a0, a0, 1
  add   a7, s5, s7
  sub   s7, a3, s5
  xor   t4, t1, t0
  sltu  t1, t2, a2
  .option rvc
  c.nop
  c.xor a1, a2
  .option norvc
  sltu  t3, s5, t0
  or    t2, s5, a3
  .option rvc
  c.nop
  .option norvc
  beqz  a0, block7_out
  sltu  s6, s4, t4
  mul   s4, s7, t2
  slli  t3, s2, 2
  sltu  a4, t3, a3
.Lshape8:
  xor   a2, a7, a2
  srli  s4, s7, 19
  add   a3, a2, a5
  bnez  s0, block7_head
block7_out:
  xor   s4, a4, a1
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  a2, t4, 16
  .option rvc
  c.addi a6, -8
  .option norvc
  slli  t3, t3, 3
  xori  a1, a4, -20
  .option rvc
  c.li  a5, -29
  .globl block8_head
block8_head:
  .option norvc
  mul   s4, a4, a2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli a5, 15
  c.mv  a5, s6
  .option norvc
  xor   t1, s6, t3
  .option rvc
  c.addi t4, 19
  .option norvc
  mul   a1, s5, s7
  slli  t0, s7, 61
  mul   t1, s2, t3
  addiw a2, s4, 13
  or    s4, t2, a5
  xor   t3, a7, a2
  slli  t2, t1, 7
  srli  a5, s5, 63
  addi  a7, a5, -49
  xor   a5, a3, t1
  xor   t3, a2, a5
  srli  a0, s2, 39
  andi  a0, a0, 1
  .option rvc
  c.addi a1, -3
  .option norvc
  slli  a1, t3, 63
  add   a2, t1, t2
  .option rvc
  c.nop
  .option norvc
  xori  t4, a6, -2
  .option rvc
  c.xor a5, a3
  c.beqz a0, .Lshape9
  .option norvc
  add   t4, a1, s4
  .option rvc
  c.mv  a6, s4
  c.xor a1, a1
  .option norvc
  srli  s7, s7, 22
  add   t3, t3, a6
  sub   s4, t0, t3
  xori  a1, s5, -12
  xor   a7, s4, s4
  xori  a5, t2, 20
.Lshape9:
  srli  a4, a6, 61
  xor   s7, a2, s6
  xori  s5, s7, 18
  or    a5, s4, t0
  addiw s7, s6, 25
  addiw a3, a3, 35
  .option rvc
  c.and a2, a2
  c.slli t3, 8
  .option norvc
  bnez  s0, block8_head
block8_out:
  addiw a1, t3, -5
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   t2, a3, a5
  .option rvc
  c.li  t1, 30
  .option norvc
  or    a7, a3, s4
  xori  a3, t2, 16
  .option rvc
  c.xor a5, a5
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  slli  t3, a1, 50
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t0, a1, t1
  sub   t1, s2, t4
  .option rvc
  c.and a5, a2
  .option norvc
  srli  a0, s2, 51
  andi  a0, a0, 1
  or    a6, t3, s5
  slli  a4, s2, 52
  add   s6, s7, s2
  xori  a5, a5, 12
  .option rvc
  c.and a2, a4
  c.mv  s4, a4
  c.and a2, a2
  .option norvc
  or    s7, t0, a5
  .option rvc
  c.li  t1, -12
  .option norvc
  beqz  a0, .Lshape10
  sltu  a5, a2, a1
  slli  a6, a5, 37
  addiw t0, a2, 17
  .option rvc
  c.xor a3, a5
  c.mv  t3, s4
  c.addi a6, -31
  .option norvc
  mul   t0, a6, a3
  sub   a3, s6, t2
  addi  a4, t4, -37
  .option rvc
  c.slli t4, 57
.Lshape10:
  .option norvc
  add   t2, s2, t0
  mul   s5, a6, t1
  .option rvc
  c.and a1, a2
  c.addi a5, -6
  .option norvc
  add   a2, a3, a6
  .option rvc
  c.xor a1, a5
  .option norvc
  mul   t1, a4, t2
  add   a5, a5, a7
  .option rvc
  c.and a3, a4
  .option norvc
  bnez  s0, block9_head
block9_out:
  add   s6, a1, s2
  /* block 10 */
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    t4, a5, s7
  .option rvc
  c.mv  a3, a6
  .option norvc
  or    t4, a7, a5
  sub   s6, s4, s7
  .option rvc
  c.addi a5, 23
  .globl block10_head
block10_head:
  .option norvc
  slli  a2, a5, 11
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  t3, a6, 5
  or    a1, s4, s6
  sltu  a4, s7, t4
  .option rvc
  c.li  t3, -21
  .option norvc
  or    a1, t2, a4
  addi  a6, a7, 34
  slli  t2, t1, 38
  xor   s6, t4, s4
  xori  s7, t0, -23
  addiw s7, s5, 14
  add   s4, s6, s5
  add   t3, t3, t4
  mul   s6, a1, a5
  sub   a6, t2, t4
  sub   t3, a5, a2
  sub   t3, t2, s6
  srli  a0, s2, 54
  andi  a0, a0, 1
  mul   s4, s5, a7
  slli  t1, a1, 61
  beqz  a0, .Lshape11
  or    s5, a7, s7
  or    a3, s6, t0
  addiw s7, s4, 24
  sltu  t4, t4, a6
  xor   a2, a4, s4
  mul   t2, s5, t1
  mul   a2, a1, t2
  .option rvc
  c.slli a5, 26
  c.mv  t1, s4
.Lshape11:
  .option norvc
  srli  t3, a2, 18
  sub   t3, a7, s5
  add   t3, s5, t0
  mul   s5, s6, t0
  .option rvc
  c.nop
  c.li  s4, 20
  .option norvc
  mul   s7, a1, a1
  sub   t2, s6, a2
  .option rvc
  c.xor a5, a2
  c.bnez s0, block10_head
block10_out:
  .option norvc
  add   s7, s5, t4
  /* block 11 */
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   s7, s5, a4
  .option rvc
  c.nop
  .option norvc
  or    a5, t1, a4
  addi  s4, s5, -33
  .option rvc
  c.xor a1, a5
  .globl block11_head
block11_head:
  .option norvc
  addiw s7, s7, 19
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli a6, 61
  c.mv  s6, a6
  .option norvc
  xori  t3, s2, 16
  srli  a0, s2, 60
  andi  a0, a0, 1
  srli  s5, a1, 45
  or    t2, a1, s2
  addiw t0, a3, -28
  .option rvc
  c.and a4, a2
  .option norvc
  addiw t1, a3, 21
  .option rvc
  c.xor a2, a1
  .option norvc
  sltu  t0, s4, a7
  .option rvc
  c.addi a3, -21
  .option norvc
  xor   a2, t4, t2
  beqz  a0, .Lshape12
  slli  t2, t3, 56
  or    a3, a2, t2
  xor   a7, s7, a2
  .option rvc
  c.nop
  c.addi t0, -16
  c.addi a5, -4
  .option norvc
  srli  s4, s6, 9
  slli  t2, t4, 31
  or    t3, s5, t0
  .option rvc
  c.xor a5, a1
.Lshape12:
  .option norvc
  sub   a5, t3, a7
  addi  t3, s6, 18
  mul   s7, a3, s7
  xori  a5, a1, 60
  addi  t3, a4, 24
  sltu  a1, s6, a6
  xor   t2, a5, t0
  bnez  s0, block11_head
block11_out:
  xori  a3, t0, 32
  /* block 12 */
  srli  s0, s2, 32
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   s6, t4, a4
  srli  a3, t4, 36
  xori  a5, a4, -15
  slli  s7, a4, 61
  .globl block12_head
block12_head:
  .globl trap_site_4
trap_site_4:
  xor   t2, t4, t3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   s6, s7, a6
  mul   a7, t4, a2
  xor   a7, t4, t2
  srli  a0, s2, 58
  andi  a0, a0, 1
  .option rvc
  c.mv  a2, t3
  .option norvc
  sub   s4, s5, t4
  .option rvc
  c.nop
  .option norvc
  mul   s4, t2, a4
  slli  s6, a3, 33
  .option rvc
  c.nop
  .option norvc
  xori  s6, a3, -63
  sltu  a4, a3, s5
  beqz  a0, block12_out
  slli  s4, s2, 11
  addiw a3, t0, -11
.Lshape13:
  addi  s4, s2, 50
  .option rvc
  c.li  a6, 29
  .option norvc
  xor   a7, t1, s2
  slli  s6, t2, 7
  .option rvc
  c.add a6, t2
  c.and a1, a2
  c.slli a4, 38
  c.addi s7, 18
  c.bnez s0, block12_head
block12_out:
  .option norvc
  slli  a1, s7, 37
  /* block 13 */
  srli  s0, s2, 39
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  a1, s5, a7
  .option rvc
  c.add s4, s4
  c.xor a4, a4
  .option norvc
  srli  s5, s7, 2
  slli  s4, a3, 24
  .globl block13_head
block13_head:
  add   t3, s5, t2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t0, s5, t4
  sub   a6, t1, s2
  .option rvc
  c.slli a3, 15
  .option norvc
  mul   s4, a7, a1
  add   t4, a7, a2
  .option rvc
  c.and a3, a3
  c.addi t0, -28
  .option norvc
  xor   a7, a2, s5
  sltu  t3, t4, a4
  add   t4, t3, a6
  mul   s4, a6, t0
  xor   t0, s5, t2
  add   t4, a1, s5
  addi  a4, s6, 7
  add   s5, a2, s5
  addi  a6, s6, 32
  xori  t0, s5, -38
  sub   a3, a2, a2
  addiw a3, t2, -56
  srli  t1, s2, 15
  srli  a0, s2, 60
  andi  a0, a0, 1
  xor   a6, t0, s6
  .option rvc
  c.nop
  .option norvc
  or    a6, a4, a4
  addiw s6, a4, -49
  xori  s4, t2, 48
  .option rvc
  c.nop
  .option norvc
  sltu  a2, t0, t4
  sub   a4, a2, t2
  beqz  a0, .Lshape14
  add   a6, a2, s5
  .option rvc
  c.addi s6, 16
  .option norvc
  sub   t1, s5, t3
  .option rvc
  c.mv  s7, t3
  .option norvc
  or    t0, s6, a4
  srli  a2, t0, 45
  addiw s7, s6, 45
  xor   t3, a7, a1
  add   s5, a7, a5
.Lshape14:
  xor   s6, s7, a6
  add   s5, t0, s2
  srli  s5, t3, 0
  sub   a3, a6, a2
  .option rvc
  c.nop
  c.slli a4, 41
  .option norvc
  slli  a1, s5, 54
  srli  s5, t3, 52
  bnez  s0, block13_head
block13_out:
  xori  a3, t3, 54
  /* block 14 */
  srli  s0, s2, 46
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   s7, t4, t1
  .option rvc
  c.xor a4, a3
  .option norvc
  slli  t4, a5, 55
  or    t1, s4, a1
  .option rvc
  c.add a4, a7
  .globl block14_head
block14_head:
  .option norvc
  sltu  t2, s2, a5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   t1, t4, t1
  sub   t1, a3, a3
  .option rvc
  c.addi a3, 10
  .option norvc
  slli  t1, s7, 23
  srli  a0, s2, 55
  andi  a0, a0, 1
  xor   a2, t2, s4
  .option rvc
  c.mv  a3, s4
  c.mv  a5, a3
  .option norvc
  sltu  t4, t3, t4
  .option rvc
  c.addi t0, -5
  .option norvc
  srli  t2, a6, 47
  sub   a5, t1, t2
  .option rvc
  c.add t2, t0
  .option norvc
  beqz  a0, .Lshape15
  srli  t4, t2, 54
  addi  t4, a4, 21
  .option rvc
  c.addi a4, 8
  .option norvc
  add   s4, a2, s4
  or    t3, s5, t1
  .option rvc
  c.add t3, a3
  c.slli s7, 34
  .option norvc
  xori  s7, t2, 34
  .option rvc
  c.and a5, a1
  .option norvc
  slli  a1, a6, 19
.Lshape15:
  addiw t3, s5, 31
  or    s4, t2, t1
  .option rvc
  c.li  s7, -7
  .option norvc
  xori  a4, a4, 40
  addi  t0, a5, 35
  .option rvc
  c.addi a5, 3
  .option norvc
  sltu  a7, t1, a1
  xori  s4, t1, -3
  bnez  s0, block14_head
block14_out:
  sub   s4, s2, s6
  /* block 15 */
  srli  s0, s2, 53
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  t3, s5, t4
  .option rvc
  c.li  a6, -24
  .option norvc
  xori  a1, a4, -50
  addiw t0, a7, -30
  .option rvc
  c.xor a4, a4
  .globl block15_head
block15_head:
  .globl trap_site_5
trap_site_5:
  .option norvc
  sub   a1, a4, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.and a4, a2
  .option norvc
  or    a3, s2, t1
  srli  a0, s2, 40
  andi  a0, a0, 1
  beqz  a0, .Lshape16
  mul   a2, t4, t4
  sub   s5, a1, s7
  .option rvc
  c.mv  a2, s5
  .option norvc
  srli  s5, s2, 31
  sltu  t3, a7, t4
  .option rvc
  c.slli a3, 32
  .option norvc
  sltu  t2, a1, s6
  xori  t3, s5, 8
  or    a6, a3, a4
.Lshape16:
  mul   s4, a7, s5
  mul   t2, a2, t2
  sub   a3, t3, a5
  .option rvc
  c.slli a5, 32
  .option norvc
  addi  t1, a1, -40
  addiw s6, a4, 47
  addiw s6, a7, -46
  .option rvc
  c.mv  a2, a6
  .option norvc
  bnez  s0, block15_head
block15_out:
  mul   a5, a4, a4
  /* pass loop */
  addi  s1, s1, -1
  .option rvc
  c.addi a4, 30
  .option norvc
  mul   a5, a1, a7
  srli  a1, s6, 0
  sltu  a3, a6, a5
  .option rvc
  c.mv  s6, s6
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
