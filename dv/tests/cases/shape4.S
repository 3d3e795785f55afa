/* ============================================================================
 * shape4.S
 * Random-shape stress of loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 90
  li    s2, 818235697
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
  c.mv  s4, t2
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option norvc
  sub   s4, a1, t0
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 37
  andi  a0, a0, 1
  .option rvc
  c.slli a2, 8
  .option norvc
  beqz  a0, .Lshape1
  slli  t2, a7, 60
  or    a1, a4, a4
  slli  a6, a2, 28
  or    a2, t2, s4
  .option rvc
  c.li  a3, 20
.Lshape1:
  .option norvc
  add   s7, s4, t0
  .option rvc
  c.and a5, a1
  c.nop
  .option norvc
  sub   a3, a2, a4
  .option rvc
  c.and a5, a5
  .option norvc
  srli  a4, t0, 46
  .option rvc
  c.and a1, a3
  .option norvc
  slli  t0, t1, 48
  .option rvc
  c.slli s6, 47
  c.li  a7, -11
  .option norvc
  bnez  s0, block0_head
block0_out:
  sub   t0, a6, s7
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   a5, s7, t3
  mul   a4, s6, a7
  .option rvc
  c.and a3, a3
  .option norvc
  mul   a5, a5, s2
  add   a6, s5, a3
  .option rvc
  c.xor a4, a3
  .globl block1_head
block1_head:
  .option norvc
  xor   t1, s4, t0
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw s5, t2, -3
  addiw s7, s6, -18
  srli  a0, s2, 42
  andi  a0, a0, 1
  sub   s4, a2, a1
  sltu  s7, t3, t4
  sltu  a1, t0, a6
  srli  a5, a1, 3
  addi  t1, a1, 34
  .option rvc
  c.addi t3, 6
  .option norvc
  sltu  a6, s7, a3
  beqz  a0, .Lshape2
  addiw t4, a6, -42
  .option rvc
  c.nop
  c.li  t2, 17
  c.xor a3, a5
  c.li  a3, 15
  .option norvc
  xori  a6, s6, -24
  .option rvc
  c.li  a1, 8
  .option norvc
  srli  a1, a7, 15
  .option rvc
  c.mv  t1, t1
  .option norvc
  srli  a6, s7, 61
  add   t1, a6, t0
  .option rvc
  c.slli a2, 13
.Lshape2:
  c.xor a3, a3
  c.slli a5, 26
  c.addi t4, 10
  c.xor a5, a4
  .option norvc
  add   t0, a2, a7
  addiw t4, a1, 43
  sub   s7, a2, a4
  xor   a3, a3, a1
  .option rvc
  c.slli s6, 63
  .option norvc
  bnez  s0, block1_head
block1_out:
  sltu  t1, a2, a5
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.and a3, a4
  .option norvc
  or    a3, s2, s2
  sub   t2, a7, a6
  xor   t1, s7, s7
  sub   t0, a6, a1
  or    t1, t3, t0
  .option rvc
  c.mv  t1, a5
  .globl block2_head
block2_head:
  .option norvc
  xor   a1, s7, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 36
  andi  a0, a0, 1
  .option rvc
  c.slli t4, 16
  .option norvc
  beqz  a0, .Lshape3
  xor   t2, a3, a6
  .option rvc
  c.add a7, t1
  .option norvc
  mul   t2, a3, t4
  sltu  s7, t4, s4
  .option rvc
  c.mv  a4, a1
  .option norvc
  addiw t2, s5, -25
  .option rvc
  c.xor a1, a3
  .option norvc
  addi  t2, t2, 21
.Lshape3:
  addiw a1, s2, 44
  srli  a4, s5, 16
  sltu  a4, a1, s6
  addi  s5, t3, 42
  .option rvc
  c.slli t1, 26
  .option norvc
  or    t2, a7, t4
  .option rvc
  c.mv  a2, t3
  .option norvc
  add   s4, a2, s7
  or    s7, s5, t1
  bnez  s0, block2_head
block2_out:
  srli  s6, a5, 14
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  or    a1, a3, a7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  t4, s2, a2
  slli  s6, t3, 47
  srli  a0, s2, 35
  andi  a0, a0, 1
  add   a3, s6, a5
  add   a6, s7, s4
  addiw a4, a3, -16
  beqz  a0, .Lshape4
  or    a6, a4, s4
  mul   a3, a6, a2
  mul   s4, t3, a3
  addiw a6, t4, -33
  xori  s6, t4, 49
  .option rvc
  c.li  a2, 23
  .option norvc
  xori  s5, t3, -59
  sltu  t1, a1, s6
  .option rvc
  c.slli a6, 15
  c.nop
.Lshape4:
  .option norvc
  sub   s7, a7, a3
  xori  s6, a4, -8
  .option rvc
  c.addi s6, 9
  .option norvc
  sltu  t3, s6, t2
  .option rvc
  c.and a1, a4
  .option norvc
  mul   t1, a1, a1
  mul   t1, s6, t3
  .option rvc
  c.xor a5, a2
  .option norvc
  bnez  s0, block3_head
block3_out:
  .option rvc
  c.xor a3, a2
  /* block 4 */
  .option norvc
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  a7, s4
  .globl block4_head
block4_head:
  c.slli t3, 14
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.mv  s4, a3
  .option norvc
  add   s7, s2, t1
  srli  a0, s2, 56
  andi  a0, a0, 1
  .option rvc
  c.and a5, a5
  c.li  s4, -26
  .option norvc
  xor   t2, a3, a5
  srli  a7, a7, 60
  addi  t1, a4, -28
  .option rvc
  c.and a4, a2
  .option norvc
  sltu  a5, a5, a4
  .option rvc
  c.add t1, a3
  c.and a1, a4
  .option norvc
  beqz  a0, .Lshape5
  sub   t4, a3, a1
  slli  s5, a7, 28
  .option rvc
  c.nop
  c.and a4, a1
  .option norvc
  addi  s5, t1, -11
  srli  s4, a4, 28
  addiw t0, a2, 24
.Lshape5:
  addi  a6, a5, 19
  .option rvc
  c.xor a5, a2
  .option norvc
  sub   s5, t1, a7
  addi  a1, t2, 46
  .option rvc
  c.slli a1, 47
  .option norvc
  srli  a7, a5, 52
  or    s6, a6, t2
  addiw s4, s2, 53
  .option rvc
  c.mv  a1, a1
  .option norvc
  bnez  s0, block4_head
block4_out:
  or    t3, t3, a6
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw t0, s6, 38
  or    s7, t3, a4
  .option rvc
  c.nop
  c.li  a3, 24
  .globl block5_head
block5_head:
  .option norvc
  addi  a7, a4, -61
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 33
  andi  a0, a0, 1
  sltu  a6, t0, a2
  slli  a4, a6, 39
  beqz  a0, .Lshape6
  addiw t0, t2, 8
  sltu  t2, a7, s4
  xor   s6, s7, t1
  xor   s6, a3, t1
  addi  a1, a2, -32
  sub   t1, s6, a4
  xor   s5, t4, a7
  .option rvc
  c.li  a6, 11
  c.slli t3, 30
.Lshape6:
  .option norvc
  srli  a1, a6, 7
  .option rvc
  c.xor a1, a4
  .option norvc
  addiw a7, a2, 27
  add   a6, t3, t2
  or    s5, s4, a2
  add   t1, a6, a4
  .option rvc
  c.xor a1, a1
  .option norvc
  add   a3, a3, t3
  sltu  a6, t3, t0
  .option rvc
  c.bnez s0, block5_head
block5_out:
  .option norvc
  or    a6, s2, t3
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw a5, a3, 47
  .option rvc
  c.and a4, a5
  .option norvc
  addi  s4, a2, -49
  addiw a6, s7, 31
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  or    t1, a3, a6
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.nop
  .option norvc
  srli  a0, s2, 40
  andi  a0, a0, 1
  xori  a4, s5, 5
  .option rvc
  c.xor a5, a5
  .option norvc
  beqz  a0, .Lshape7
  add   s6, t2, a4
  .option rvc
  c.xor a2, a5
  c.xor a3, a3
  c.slli a1, 43
  c.and a3, a3
  .option norvc
  sub   s5, a6, a5
  xori  s7, a5, 13
  or    a5, a4, a1
  .option rvc
  c.mv  a3, a1
  .option norvc
  addi  s4, a7, 52
  .option rvc
  c.add t1, a6
.Lshape7:
  .option norvc
  or    t3, a1, t3
  add   t2, t1, a3
  srli  t0, a3, 13
  sltu  s6, t0, a2
  add   a3, a3, t1
  slli  a4, a5, 30
  addi  a3, t0, -35
  bnez  s0, block6_head
block6_out:
  .option rvc
  c.mv  a4, s4
  /* block 7 */
  .option norvc
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  s7, s6, 31
  .option rvc
  c.slli s6, 35
  .option norvc
  srli  a3, s5, 47
  sub   s6, t1, s4
  .option rvc
  c.slli t3, 35
  .globl block7_head
block7_head:
  c.mv  a3, a6
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   a4, t2, a2
  add   s5, s6, a5
  slli  t2, a3, 37
  .option rvc
  c.and a3, a1
  c.add t1, s7
  c.add t4, t2
  .option norvc
  mul   a4, a4, s2
  xor   t3, a1, s2
  addiw a7, s5, -5
  sub   a5, s2, s2
  add   s6, t2, s2
  add   a2, s2, t2
  xori  a7, s4, -15
  srli  t4, s7, 49
  xor   t0, t0, s6
  or    s6, s2, t2
  xor   t2, a2, t1
  slli  t3, a2, 49
  or    t0, a5, a5
  addiw t4, t4, -13
  or    s7, s2, s7
  srli  a0, s2, 44
  andi  a0, a0, 1
  addiw t4, a4, -47
  .option rvc
  c.addi a7, -1
  .option norvc
  sltu  s6, a2, a2
  sltu  a5, s4, s5
  add   t2, t4, t2
  sub   t4, a7, s2
  .option rvc
  c.slli a1, 21
  c.add a2, t3
  .option norvc
  beqz  a0, .Lshape8
  sltu  a7, a4, a7
  addiw a1, a4, -7
  sub   t3, s2, t4
  slli  a5, t3, 37
  .option rvc
  c.addi a1, 15
  c.slli t3, 40
  .option norvc
  sltu  s4, s6, a3
  addiw a5, s7, -56
  slli  s5, a7, 32
.Lshape8:
  slli  a1, t2, 5
  xori  t2, a7, -55
  .option rvc
  c.li  t4, -4
  c.nop
  c.xor a1, a2
  .option norvc
  addiw t3, a7, 14
  mul   a7, a6, s5
  slli  a1, t1, 18
  srli  a2, t0, 51
  bnez  s0, block7_head
block7_out:
  .option rvc
  c.mv  t3, s7
  /* block 8 */
  .option norvc
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw t1, s4, 22
  sltu  s5, s2, s7
  xor   a4, t1, t4
  sltu  a6, t1, a6
  .option rvc
  c.slli a5, 19
  .globl block8_head
block8_head:
  c.addi a4, -31
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add a5, s5
  .option norvc
  add   t4, a5, s5
  .option rvc
  c.and a4, a1
  .option norvc
  mul   t0, s2, s4
  xori  t3, s4, 18
  mul   a6, t2, a3
  xor   a1, s2, a6
  srli  t2, t0, 11
  or    s7, a1, a2
  sub   s6, t0, s5
  addi  a5, a5, -23
  xor   a7, t3, t2
  xori  t4, a2, 2
  xori  t0, a6, 46
  srli  a0, s2, 38
  andi  a0, a0, 1
  sltu  t0, s2, s5
  slli  a4, s7, 1
  srli  a4, a1, 50
  slli  t1, t0, 49
  sltu  a3, t1, a7
  .option rvc
  c.nop
  c.beqz a0, .Lshape9
  c.add a1, a1
  c.mv  s6, t1
  .option norvc
  mul   t2, a2, t3
  xori  a4, t2, 61
  or    t3, a4, t2
  xori  t1, a7, -12
  or    s5, s6, s2
  .option rvc
  c.nop
  .option norvc
  or    t3, t3, a1
.Lshape9:
  addiw a4, a6, 52
  xor   s4, t2, t0
  .option rvc
  c.add t2, t3
  c.xor a3, a1
  c.mv  t2, s4
  .option norvc
  xor   s4, s2, t2
  or    a2, s6, s4
  sltu  a5, a2, t2
  add   t3, s4, s6
  bnez  s0, block8_head
block8_out:
  addi  a5, a3, -26
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.li  s6, -3
  c.addi t0, -26
  c.mv  s6, s4
  .option norvc
  srli  t1, a1, 36
  sub   t4, s2, t2
  .option rvc
  c.xor a3, a4
  c.add t1, a2
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  sltu  t3, s2, t1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  t0, t4, -3
  .option rvc
  c.xor a3, a5
  .option norvc
  addi  a4, t3, -30
  .option rvc
  c.xor a5, a5
  .option norvc
  addiw t0, a6, -2
  srli  t1, s7, 48
  or    a1, s6, a6
  srli  a6, a1, 27
  xori  a4, s5, -43
  slli  a7, s4, 20
  sltu  t0, a2, t0
  or    s4, s4, t3
  srli  a0, s2, 51
  andi  a0, a0, 1
  addiw t0, s7, -34
  .option rvc
  c.add a6, a7
  .option norvc
  addiw t4, t4, -3
  xori  a6, a7, -23
  sub   a4, a3, t3
  .option rvc
  c.xor a5, a4
  c.addi t1, -22
  c.slli t1, 56
  .option norvc
  beqz  a0, .Lshape10
  xori  a5, a3, -31
  .option rvc
  c.and a3, a4
  .option norvc
  slli  s4, a5, 48
  addiw a5, a2, -28
  xor   t0, s5, s6
  add   a7, t0, a3
  slli  a7, a5, 26
  sub   t4, t0, a7
.Lshape10:
  .option rvc
  c.li  s7, 2
  c.li  s6, -12
  .option norvc
  addi  s4, a7, 49
  xori  s6, a6, -14
  .option rvc
  c.slli t0, 60
  c.add a1, t2
  .option norvc
  addiw a4, s7, -57
  .option rvc
  c.slli s5, 37
  .option norvc
  bnez  s0, block9_head
block9_out:
  addiw a1, s4, -64
  /* block 10 */
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.addi s4, -20
  .option norvc
  sub   t2, t1, s5
  addiw t1, t2, 18
  .option rvc
  c.xor a4, a2
  .option norvc
  slli  a4, a4, 0
  addiw a1, a3, -18
  .option rvc
  c.nop
  .option norvc
  addiw a2, s7, -58
  mul   t0, a2, a2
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
  srli  a0, s2, 37
  andi  a0, a0, 1
  .option rvc
  c.slli a2, 24
  .option norvc
  beqz  a0, .Lshape11
  xori  s6, t4, -48
  .option rvc
  c.nop
  .option norvc
  mul   s7, a5, s6
  addi  a2, a6, 41
  .option rvc
  c.and a4, a2
  .option norvc
  xor   a1, s5, t2
  sltu  t0, t2, a6
  sltu  s5, t2, s2
  sub   t4, t0, s4
.Lshape11:
  addiw a2, t1, 43
  .option rvc
  c.add s7, a4
  c.add t4, s7
  c.li  a4, -5
  .option norvc
  sub   s5, a6, a7
  sub   t0, s6, s4
  add   a6, a6, a3
  slli  t1, t2, 46
  .option rvc
  c.slli t2, 4
  c.xor a1, a5
  .option norvc
  bnez  s0, block10_head
block10_out:
  srli  a5, s7, 25
  /* block 11 */
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    a1, s4, a1
  addiw t3, a2, -35
  xori  t0, a2, -52
  .option rvc
  c.add a6, a4
  .globl block11_head
block11_head:
  .option norvc
  mul   t2, t2, s4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t2, a3, a3
  srli  t0, s5, 15
  addi  t0, a3, -32
  srli  a0, s2, 59
  andi  a0, a0, 1
  xor   a4, t0, s4
  add   s5, a6, a2
  sltu  a1, s6, s4
  addiw a2, s6, 46
  .option rvc
  c.and a1, a2
  .option norvc
  addi  t1, a7, -63
  slli  s7, a2, 59
  beqz  a0, block11_out
  sub   t0, a4, t4
  add   a1, t4, s2
  xor   t3, s5, a7
  addi  s6, a2, 53
  srli  a6, s5, 26
  addi  s6, a4, -64
  mul   s6, t2, a4
.Lshape12:
  .option rvc
  c.and a5, a2
  c.bnez s0, block11_head
block11_out:
  .option norvc
  addiw s5, s2, -46
  /* block 12 */
  srli  s0, s2, 32
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.addi a5, 19
  .option norvc
  srli  t1, t4, 16
  sltu  a1, s2, s2
  .option rvc
  c.nop
  c.nop
  .option norvc
  xori  s5, t4, -46
  .globl block12_head
block12_head:
  .globl trap_site_4
trap_site_4:
  .option rvc
  c.slli s7, 61
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add t4, s4
  c.and a3, a4
  .option norvc
  srli  a0, s2, 59
  andi  a0, a0, 1
  beqz  a0, .Lshape13
  .option rvc
  c.add s5, t2
  c.mv  a6, s7
  .option norvc
  addiw s5, t2, -41
  slli  a4, s4, 7
  mul   s5, a2, t3
  .option rvc
  c.add t3, s4
  c.addi a7, -5
  c.slli a5, 34
  .option norvc
  srli  t2, s4, 27
  sltu  a2, a3, t0
  addiw t4, s2, -25
.Lshape13:
  xori  s5, s7, -23
  slli  s5, t1, 23
  slli  a4, s4, 10
  .option rvc
  c.addi t4, 29
  c.and a4, a4
  .option norvc
  sub   s5, s5, t1
  .option rvc
  c.nop
  .option norvc
  addi  t1, a4, 26
  .option rvc
  c.nop
  c.mv  a6, s5
  c.bnez s0, block12_head
block12_out:
  c.addi t1, 12
  /* block 13 */
  .option norvc
  srli  s0, s2, 39
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.and a3, a5
  .option norvc
  xor   t1, a6, a6
  srli  a4, s7, 18
  slli  s6, s2, 24
  mul   s6, a2, a7
  addiw t1, t4, 19
  .globl block13_head
block13_head:
  .option rvc
  c.mv  a5, s4
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi a7, 23
  .option norvc
  add   a6, t0, t4
  mul   s5, t3, a6
  .option rvc
  c.addi a5, -2
  .option norvc
  addiw a6, s7, 1
  addi  a5, a6, 11
  addiw s4, s6, -35
  sub   a4, a4, a6
  addiw a6, a2, 41
  add   t3, a7, a6
  xori  t2, s5, 19
  xori  t2, a2, -7
  add   t2, s6, a1
  xori  a2, a2, 14
  or    s7, t4, s5
  xori  a3, t2, -52
  or    s7, t0, t3
  srli  a5, t0, 56
  add   t4, t4, s6
  srli  a0, s2, 50
  andi  a0, a0, 1
  add   t3, t3, s7
  or    s6, a6, a2
  addi  a1, a1, -59
  sltu  a6, a4, a4
  .option rvc
  c.xor a1, a3
  c.mv  a7, t3
  c.nop
  c.addi a1, 30
  .option norvc
  xor   a4, a2, s2
  beqz  a0, .Lshape14
  sltu  a1, t4, a7
  add   t3, s7, a7
  add   a2, t0, s7
  srli  a5, s7, 7
  .option rvc
  c.li  a1, -21
  .option norvc
  sltu  s4, a7, a2
.Lshape14:
  addi  t1, s5, 13
  .option rvc
  c.and a3, a1
  .option norvc
  bnez  s0, block13_head
block13_out:
  or    a2, s4, a1
  /* block 14 */
  srli  s0, s2, 46
  andi  s0, s0, 3
  addi  s0, s0, 1
  .globl block14_head
block14_head:
  xori  t3, a2, 42
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  t2, t3, 7
  addiw t0, a3, 55
  addi  a3, a1, -9
  .option rvc
  c.li  a7, -30
  .option norvc
  sub   a6, a2, t0
  or    t2, s2, s2
  .option rvc
  c.and a4, a4
  .option norvc
  addi  t3, t4, -39
  .option rvc
  c.xor a5, a1
  .option norvc
  xor   a4, t1, t4
  srli  a7, s7, 49
  addi  s7, s5, 54
  xor   a6, s4, s5
  sltu  t3, s4, a1
  addi  a3, a4, 51
  srli  a4, t4, 3
  addi  s5, t0, -6
  addi  s6, t2, -26
  xor   t1, a3, t2
  sub   t1, s4, a2
  sub   s7, t1, a4
  addi  s6, t2, -19
  srli  a0, s2, 59
  andi  a0, a0, 1
  sub   s5, t4, a5
  beqz  a0, .Lshape15
  addi  t0, t3, -14
  or    a5, s7, a4
  mul   t2, t1, s5
  slli  t1, a6, 58
  .option rvc
  c.xor a4, a3
  .option norvc
  xor   a7, t1, s2
  .option rvc
  c.xor a4, a2
  .option norvc
  sub   t4, a2, s2
  addiw t3, a7, -4
.Lshape15:
  mul   t3, s2, a7
  addiw a1, s4, -28
  sub   a3, a3, s2
  .option rvc
  c.xor a1, a2
  .option norvc
  add   t2, t2, t1
  xori  a4, t0, 9
  add   s6, a2, a5
  .option rvc
  c.add t2, a5
  .option norvc
  bnez  s0, block14_head
block14_out:
  addiw a1, s2, 52
  /* block 15 */
  srli  s0, s2, 53
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  t3, s5
  c.slli s7, 46
  .option norvc
  or    a1, t1, a7
  addi  t0, t1, -6
  mul   a7, a2, a2
  .option rvc
  c.add s4, a7
  .globl block15_head
block15_head:
  .globl trap_site_5
trap_site_5:
  c.mv  a1, a5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  a7, a3, 24
  .option rvc
  c.mv  a3, a1
  .option norvc
  or    a7, s5, t3
  mul   a7, a5, t1
  mul   s6, t0, a2
  add   a7, t0, a5
  or    s4, t1, a3
  sltu  s7, s2, s6
  xori  t0, a3, -18
  mul   t4, t1, t4
  srli  a0, s2, 53
  andi  a0, a0, 1
  beqz  a0, .Lshape16
  sltu  t3, s4, a5
  or    s6, s5, a1
  add   a6, s6, a6
  slli  a2, a4, 56
  .option rvc
  c.addi a2, -23
.Lshape16:
  c.xor a2, a1
  c.addi s7, 28
  .option norvc
  sltu  t4, s6, s7
  bnez  s0, block15_head
block15_out:
  addi  t2, a7, -6
  /* pass loop */
  addi  s1, s1, -1
  slli  a1, a7, 43
  .option rvc
  c.xor a4, a3
  .option norvc
  srli  a7, a7, 46
  slli  t3, s2, 44
  sub   a4, t4, a6
  mul   a6, s6, s5
  xori  a4, a3, -39
  or    s6, s4, t2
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
