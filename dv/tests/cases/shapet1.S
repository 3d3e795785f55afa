/* ============================================================================
 * shapet1.S
 * Random-shape stress of loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 110
  li    s2, 600400002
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
  addiw a4, t0, 12
  mul   a3, t0, s6
  slli  a6, t2, 8
  or    a1, t3, a7
  .option rvc
  c.mv  s4, s6
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option norvc
  add   t4, a5, a6
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw a4, t1, -35
  slli  a2, t1, 61
  .option rvc
  c.addi s5, -28
  .option norvc
  addi  a7, t4, 1
  srli  a1, s7, 39
  xor   a7, a4, t3
  xori  a3, t0, 24
  xori  a5, t4, -25
  mul   t1, s5, s6
  xor   s6, s7, t0
  add   t1, s5, a3
  or    a3, a2, a7
  xor   s7, s6, a4
  or    a6, a1, s4
  xor   a4, a5, a6
  srli  a6, a4, 21
  addi  t3, a1, -29
  sub   a2, a3, t3
  addi  a2, a5, -59
  srli  a0, s2, 55
  andi  a0, a0, 1
  .option rvc
  c.slli a2, 45
  .option norvc
  sub   t0, t0, s7
  sub   a2, a5, t4
  or    s4, a4, a4
  or    t1, s2, s2
  add   t3, s6, s7
  .option rvc
  c.addi t3, 1
  .option norvc
  mul   a1, a1, t4
  beqz  a0, .Lshape1
  sltu  t3, a2, t2
  slli  a6, t0, 44
  .option rvc
  c.nop
  .option norvc
  xori  a2, t0, 14
  slli  s4, a2, 49
  .option rvc
  c.and a1, a2
  .option norvc
  add   a3, t1, s5
  .option rvc
  c.slli t2, 40
  .option norvc
  mul   s5, t3, s5
  .option rvc
  c.slli s5, 25
.Lshape1:
  .option norvc
  xor   a2, a7, t3
  .option rvc
  c.li  a5, -29
  .option norvc
  addiw t1, t1, 5
  slli  t1, a4, 22
  mul   t4, a4, a4
  addi  a3, t1, -9
  addiw a1, a3, -55
  .option rvc
  c.mv  a1, a4
  .option norvc
  bnez  s0, block0_head
block0_out:
  srli  t0, t3, 25
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw a3, a4, -13
  .option rvc
  c.nop
  c.mv  a1, t0
  c.li  a6, 12
  .option norvc
  or    t3, a6, t2
  .option rvc
  c.and a2, a4
  .globl block1_head
block1_head:
  .option norvc
  or    t4, a1, s5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.nop
  c.mv  a5, s5
  c.addi a7, -14
  .option norvc
  srli  t0, a2, 5
  xori  a2, t3, 33
  xori  a3, a2, 55
  or    a6, t0, t0
  addi  t2, t3, 36
  xor   s4, t3, a6
  or    t2, a6, t2
  slli  t2, t3, 31
  sltu  s6, t2, a2
  xor   s5, a5, t3
  xori  s4, a2, 7
  slli  t0, a5, 11
  xori  s6, t4, 18
  addi  a4, t3, -35
  or    t1, s7, t2
  mul   a2, s5, a5
  sub   t0, a1, a7
  sltu  t3, a7, t4
  addiw t1, a2, 23
  srli  a0, s2, 45
  andi  a0, a0, 1
  or    a5, a5, t1
  sub   s5, a7, t4
  srli  t1, t3, 17
  or    a3, a4, a4
  or    a2, a3, a3
  beqz  a0, .Lshape2
  xori  t2, s6, -30
  .option rvc
  c.li  a6, 27
  .option norvc
  slli  t4, a6, 63
  mul   a1, t0, a5
  .option rvc
  c.add t4, a4
  .option norvc
  srli  a7, a5, 40
  srli  t1, a5, 46
  mul   t1, s5, a3
  addiw a1, s6, -33
.Lshape2:
  addi  s7, a5, 9
  addi  s4, t0, -48
  mul   t4, t2, t3
  addiw a6, a2, -31
  sub   a7, t1, t1
  addiw a2, a2, -20
  .option rvc
  c.addi t1, 12
  .option norvc
  sub   t1, s5, s2
  .option rvc
  c.bnez s0, block1_head
block1_out:
  .option norvc
  sub   t4, s2, a4
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.li  s4, -6
  c.mv  s6, s4
  .option norvc
  addiw a1, a2, 42
  addi  t1, a2, 1
  addiw a2, t2, 49
  .globl block2_head
block2_head:
  sub   t0, a7, s7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    a2, t0, s5
  or    a3, a7, t1
  or    t0, s7, a2
  .option rvc
  c.nop
  .option norvc
  srli  t2, t2, 3
  slli  a3, a6, 9
  sub   s7, a2, t4
  add   s4, t4, s7
  srli  t1, a6, 59
  or    s4, a4, t0
  or    a5, s6, a5
  xor   t3, a5, t2
  sltu  a3, a2, s7
  or    a3, s7, a2
  mul   t4, a2, a2
  add   s6, t3, s5
  srli  a0, s2, 46
  andi  a0, a0, 1
  .option rvc
  c.add a6, t2
  .option norvc
  or    s6, a7, s2
  addi  a5, a3, 58
  .option rvc
  c.beqz a0, block2_out
  .option norvc
  slli  a6, s5, 62
  mul   t4, a7, a6
  slli  t0, s5, 61
  or    t2, t1, a7
  .option rvc
  c.add a4, t3
  .option norvc
  or    a5, a2, a4
  .option rvc
  c.and a4, a5
.Lshape3:
  .option norvc
  sub   a5, s5, a7
  bnez  s0, block2_head
block2_out:
  xori  a7, s6, -42
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  t2, a5, a4
  .option rvc
  c.addi a4, -21
  .option norvc
  sltu  a7, s7, a1
  .option rvc
  c.add a3, a1
  c.li  t1, -10
  c.addi s7, -22
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option norvc
  add   t2, s6, t2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  s6, s5, 0
  sub   t2, a2, s6
  slli  t4, s5, 12
  .option rvc
  c.add a6, a1
  .option norvc
  sub   a6, t0, a6
  addiw a5, s2, 15
  addi  s4, s5, 32
  slli  a6, a5, 50
  or    t2, s7, t3
  or    s4, a6, a2
  srli  a5, t1, 56
  addiw s5, a3, 48
  srli  a5, s7, 18
  srli  t0, a5, 63
  sub   a5, t1, t4
  xor   t0, a3, t0
  srli  a0, s2, 41
  andi  a0, a0, 1
  xor   s7, a3, s6
  .option rvc
  c.addi a3, -32
  c.slli s4, 14
  .option norvc
  beqz  a0, block3_out
  sltu  t0, a7, a7
  mul   t4, t3, t3
  xor   a6, a1, t2
  sltu  s7, t1, s2
  .option rvc
  c.nop
  c.addi s7, -9
  c.li  a1, 13
.Lshape4:
  .option norvc
  srli  t0, a4, 26
  addi  s7, s7, -50
  .option rvc
  c.bnez s0, block3_head
block3_out:
  .option norvc
  or    s6, s2, s7
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  s4, t2, -64
  addiw t4, a7, -14
  .option rvc
  c.slli s7, 5
  .option norvc
  sltu  t1, a6, a7
  .option rvc
  c.and a1, a3
  .globl block4_head
block4_head:
  .option norvc
  or    a3, a1, s5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi a1, -22
  .option norvc
  srli  a0, s2, 33
  andi  a0, a0, 1
  .option rvc
  c.nop
  c.add s7, t3
  .option norvc
  beqz  a0, .Lshape5
  addi  a1, t3, -61
  xori  t3, a2, 7
  slli  a1, a3, 55
  .option rvc
  c.and a1, a5
  .option norvc
  sub   a7, t2, t3
  slli  t1, t0, 59
  xori  s4, t3, -49
  or    a3, s5, a3
  .option rvc
  c.slli s4, 48
.Lshape5:
  .option norvc
  mul   a7, s5, a2
  xori  a7, a1, -20
  or    s4, s2, t3
  sub   t0, t1, s2
  mul   t4, s6, s6
  .option rvc
  c.addi t2, 10
  .option norvc
  xor   t0, a7, a5
  .option rvc
  c.addi t3, 20
  .option norvc
  bnez  s0, block4_head
block4_out:
  addiw a7, t3, 23
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  a4, a3
  .option norvc
  addiw s6, t4, -31
  sltu  t3, s6, t0
  .option rvc
  c.addi a7, 23
  c.slli a4, 46
  c.addi a7, -17
  .globl block5_head
block5_head:
  .option norvc
  xori  a3, a5, 32
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 56
  andi  a0, a0, 1
  slli  t2, t2, 38
  .option rvc
  c.addi t4, -28
  .option norvc
  beqz  a0, .Lshape6
  srli  t0, s6, 9
  xor   a4, a2, a3
  mul   a1, t1, a1
  srli  t2, a6, 18
  sub   t2, a3, t3
  .option rvc
  c.nop
  .option norvc
  add   a2, t1, t4
  xori  a1, s5, -20
  .option rvc
  c.nop
.Lshape6:
  .option norvc
  slli  t4, t4, 11
  addiw s4, t4, 50
  srli  a4, s5, 39
  slli  a4, s4, 38
  .option rvc
  c.xor a3, a3
  c.slli a4, 50
  .option norvc
  srli  s7, s5, 55
  add   t0, a7, a7
  bnez  s0, block5_head
block5_out:
  sltu  t0, a3, s5
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  t0, a5, 17
  mul   a4, s7, t2
  add   s4, a3, s2
  sub   t4, s4, s5
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  xor   a4, a3, a1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    a6, t0, a5
  srli  a0, s2, 41
  andi  a0, a0, 1
  .option rvc
  c.mv  a6, s5
  .option norvc
  beqz  a0, .Lshape7
  xor   a5, a6, s7
  .option rvc
  c.add t2, t1
  c.li  a7, 21
  .option norvc
  srli  s6, s6, 28
  addi  s5, t3, -29
  xori  t4, a2, 49
  or    a5, t4, t3
  slli  t2, t3, 57
  sltu  a1, t1, s5
.Lshape7:
  sltu  t2, s7, t2
  xori  a3, a5, 58
  srli  a3, a7, 22
  xor   s4, t0, t2
  or    s4, s2, s2
  addiw t3, a2, 62
  .option rvc
  c.li  s7, -10
  c.add a1, s5
  .option norvc
  bnez  s0, block6_head
block6_out:
  srli  a2, a4, 29
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  sub   s5, a3, t0
  sltu  a2, t0, a7
  addiw t2, a5, 19
  slli  a2, a3, 23
  .globl block7_head
block7_head:
  slli  a5, t4, 7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add a4, a2
  .option norvc
  sltu  s7, s7, t1
  xori  a1, t2, 0
  .option rvc
  c.addi s6, -31
  c.xor a1, a5
  .option norvc
  slli  a5, a1, 24
  xori  a4, a2, 59
  addi  t0, t2, 36
  or    s4, a1, a5
  add   a4, a6, a4
  addiw t0, s7, 46
  add   t2, t4, t2
  mul   t2, s7, s2
  xor   a2, s5, a5
  sub   a5, s5, a6
  srli  a1, t3, 7
  addi  a7, t2, 20
  srli  a0, s2, 43
  andi  a0, a0, 1
  xori  s5, a2, -64
  .option rvc
  c.add a5, s5
  .option norvc
  addi  a1, s2, 62
  .option rvc
  c.beqz a0, .Lshape8
  .option norvc
  add   a7, a7, s6
  sub   a3, a5, s2
  sltu  s7, t3, a2
  slli  a1, s4, 40
  add   t4, s4, t1
  sub   a7, s5, t3
  sltu  a1, s4, a6
  slli  a3, a2, 10
.Lshape8:
  mul   s4, a6, s6
  or    a4, a7, s4
  srli  a7, a6, 58
  mul   s4, s2, t3
  addiw t0, t1, 13
  .option rvc
  c.mv  a6, s6
  c.addi a4, -19
  c.li  a7, 25
  c.li  t1, -8
  .option norvc
  bnez  s0, block7_head
block7_out:
  sltu  a5, s4, s6
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   s5, a1, a7
  xori  a1, a6, -29
  xor   t3, a3, a5
  addi  a1, t4, 15
  .globl block8_head
block8_head:
  or    s5, t0, t4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   a1, s2, a3
  sltu  t3, t4, a7
  srli  a0, s2, 45
  andi  a0, a0, 1
  sltu  s5, s7, a4
  addi  s7, s7, 52
  addiw a7, s5, -31
  .option rvc
  c.mv  a1, s7
  .option norvc
  sltu  s7, a3, s2
  .option rvc
  c.slli a3, 25
  .option norvc
  sub   a6, t1, t2
  add   a7, a2, s7
  .option rvc
  c.and a3, a5
  .option norvc
  beqz  a0, .Lshape9
  xori  s4, a1, -63
  add   t4, s6, s2
  .option rvc
  c.and a1, a3
  .option norvc
  add   t2, t1, a2
  srli  a7, s5, 8
  addiw t1, a3, 35
  .option rvc
  c.addi s6, 24
  .option norvc
  srli  t2, t1, 52
  xori  s4, t2, -4
.Lshape9:
  xor   t2, a7, a1
  srli  a4, s5, 43
  .option rvc
  c.mv  t3, t3
  .option norvc
  xori  t0, t3, 58
  xor   a6, a6, t4
  mul   a4, t4, t0
  xor   a7, s4, s6
  .option rvc
  c.mv  a1, s7
  .option norvc
  bnez  s0, block8_head
block8_out:
  sltu  t4, s7, s6
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  a2, t2, 1
  add   t0, s5, s5
  xori  t0, s2, -61
  xor   a2, s4, a5
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  addi  a3, a1, -57
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   a3, a2, s6
  sltu  t3, s2, a7
  xori  s4, s2, 48
  xori  t4, a7, 59
  srli  a0, s2, 44
  andi  a0, a0, 1
  .option rvc
  c.mv  a1, t2
  c.nop
  c.slli a2, 45
  .option norvc
  xori  t3, t0, 19
  addi  a5, s2, -56
  addiw a6, a2, -1
  xor   t3, a7, a2
  beqz  a0, .Lshape10
  srli  s5, a2, 46
  mul   a3, t0, s7
  xori  a6, t0, -33
  sub   s7, s5, s7
  srli  s6, a6, 8
  sub   t2, a1, s5
  .option rvc
  c.and a5, a3
  c.nop
  .option norvc
  xor   t2, t2, s4
.Lshape10:
  sltu  s5, s6, a2
  .option rvc
  c.nop
  c.li  a3, 16
  .option norvc
  add   t1, s2, a4
  .option rvc
  c.add a1, t4
  .option norvc
  slli  t3, a2, 9
  srli  a1, t4, 31
  addiw a2, a6, -25
  .option rvc
  c.addi t1, 28
  .option norvc
  bnez  s0, block9_head
block9_out:
  mul   s6, a7, s2
  /* block 10 */
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw s5, s2, 27
  .option rvc
  c.addi a5, -18
  .option norvc
  mul   a3, a2, a2
  slli  s5, a5, 6
  .option rvc
  c.mv  a2, a7
  .globl block10_head
block10_head:
  .option norvc
  or    s4, a1, t1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 49
  andi  a0, a0, 1
  or    s7, s5, a6
  .option rvc
  c.xor a1, a4
  .option norvc
  beqz  a0, .Lshape11
  xori  t0, a3, -53
  add   t2, t3, t3
  sub   t1, t2, s5
  addi  t1, a2, 24
  sltu  t4, s4, t4
  sltu  t2, s5, s6
  addiw s5, a2, -12
  .option rvc
  c.xor a1, a4
  c.li  a6, -31
.Lshape11:
  .option norvc
  or    a2, s2, s7
  xor   s5, t0, s5
  addiw s7, t4, -32
  slli  a4, a2, 47
  slli  a5, t2, 32
  srli  t3, a7, 14
  .option rvc
  c.mv  a6, a1
  .option norvc
  mul   a4, a3, a4
  .option rvc
  c.bnez s0, block10_head
block10_out:
  .option norvc
  slli  a6, a7, 53
  /* block 11 */
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  s7, s7, s6
  add   a4, t1, t4
  xor   t0, s2, a1
  add   s6, a3, s7
  .globl block11_head
block11_head:
  addiw a5, t1, -55
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   s5, a2, a3
  addiw t2, t1, -50
  or    s7, a5, s4
  srli  a1, t0, 20
  sub   s7, a5, s5
  .option rvc
  c.nop
  .option norvc
  xori  a2, a6, -17
  xor   t2, a4, a7
  sltu  a2, t3, t2
  mul   t2, a6, s2
  sltu  a4, t3, a4
  slli  t2, t2, 54
  srli  t0, a1, 33
  xori  s6, a1, 10
  slli  a3, s5, 22
  addiw a3, t0, -14
  or    t4, t0, s2
  srli  t0, s7, 52
  srli  a0, s2, 37
  andi  a0, a0, 1
  .option rvc
  c.xor a5, a2
  c.beqz a0, block11_out
  .option norvc
  srli  a7, t0, 13
  sub   a6, s7, a3
  xor   a7, a6, t4
.Lshape12:
  sltu  a2, s2, a5
  xor   s7, a2, a5
  add   a6, s5, s2
  addiw a1, t4, 60
  bnez  s0, block11_head
block11_out:
  add   a4, a5, a7
  /* pass loop */
  addi  s1, s1, -1
  xor   a5, t2, a6
  addiw a5, t4, 40
  xori  a6, s5, -38
  add   a5, t4, t0
  .option rvc
  c.li  t2, -8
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
