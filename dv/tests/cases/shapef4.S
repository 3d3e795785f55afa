/* ============================================================================
 * shapef4.S
 * Random-shape stress with illegal words, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 12
  li    s2, 1065487253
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
  or    a2, a7, a7
  slli  a2, s5, 38
  addiw a7, s7, -22
  slli  a1, a1, 49
  addiw a6, t3, 18
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  mul   a5, s5, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.mv  a1, t4
  .option norvc
  addiw s6, a2, 45
  xor   a7, t1, t1
  sltu  a6, a4, s5
  xori  a6, t1, 17
  .4byte 0x0000001f
  sub   s7, a6, t3
  srli  a0, s2, 51
  andi  a0, a0, 1
  addiw a1, s2, 37
  .option rvc
  c.li  a2, 26
  .option norvc
  addiw s6, a6, 4
  beqz  a0, .Lshape1
  sltu  s4, a2, s5
  xori  s6, s4, 32
  .option rvc
  c.and a2, a1
  c.addi t1, -29
  .option norvc
  sltu  a4, a2, t0
  mul   s5, a4, a3
  mul   t2, s7, a7
  xor   s6, s5, t0
  addiw t0, t4, 29
  .option rvc
  c.addi a6, 2
.Lshape1:
  .option norvc
  addiw t4, s7, 8
  .option rvc
  c.slli t0, 53
  c.mv  a5, s6
  .option norvc
  sub   s5, s5, a2
  .option rvc
  c.li  a7, 8
  .option norvc
  sub   a6, a1, a5
  or    t2, a3, s5
  or    t2, s2, a1
  bnez  s0, block0_head
block0_out:
  .option rvc
  c.add t3, a2
  /* block 1 */
  .option norvc
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.li  a1, -12
  .option norvc
  xori  t4, a2, 55
  xori  s7, s4, -20
  mul   s5, t1, a2
  xori  s6, s5, 56
  xori  t4, a2, -6
  .globl block1_head
block1_head:
  add   t1, t3, a7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi a7, -1
  .option norvc
  addiw s6, a6, -15
  mul   a4, s2, t0
  xor   a6, s2, a4
  mul   a7, s2, t2
  .4byte 0x0000a063
  .option rvc
  c.li  t3, 9
  .option norvc
  srli  a0, s2, 47
  andi  a0, a0, 1
  add   s5, a3, t2
  sltu  t1, t3, s6
  .option rvc
  c.mv  t0, s7
  .option norvc
  beqz  a0, block1_out
  mul   t0, s6, a4
  add   s4, a3, t0
.Lshape2:
  .option rvc
  c.li  t0, -13
  c.add s7, a4
  c.and a1, a1
  .option norvc
  xor   t0, s4, t1
  .option rvc
  c.nop
  .option norvc
  xor   t1, s2, s2
  sub   t4, t2, t3
  bnez  s0, block1_head
block1_out:
  mul   a7, a4, s4
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   t1, s7, t2
  slli  t1, t3, 38
  xori  t4, s5, -5
  srli  a3, s7, 20
  .globl block2_head
block2_head:
  addi  a7, s5, -35
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   a4, s4, t3
  xor   s7, s5, a1
  sub   a6, s4, a7
  .option rvc
  c.slli t3, 9
  .option norvc
  xor   s5, s2, a1
  .option rvc
  c.add t1, a1
  .option norvc
  srli  t3, t4, 45
  .4byte 0x0000702b
  or    s7, t3, a2
  srli  a0, s2, 48
  andi  a0, a0, 1
  .option rvc
  c.add a5, a6
  .option norvc
  addi  s6, a2, 57
  .option rvc
  c.add s5, a3
  c.beqz a0, .Lshape3
  .option norvc
  sltu  a1, a1, s5
  .option rvc
  c.and a5, a5
  c.add s4, s6
  .option norvc
  sltu  s5, a1, t1
  .option rvc
  c.li  a6, -19
  c.xor a5, a2
  .option norvc
  mul   a5, a2, s4
  mul   a1, s6, a1
  sub   t3, a4, t2
  add   a7, t3, t2
.Lshape3:
  or    a4, s6, s7
  sltu  a5, a6, a2
  mul   s5, a3, a7
  addi  t4, s5, 55
  xori  t0, s4, 18
  .option rvc
  c.addi t3, 4
  .option norvc
  or    a3, s5, s6
  addi  a3, a2, -27
  bnez  s0, block2_head
block2_out:
  .option rvc
  c.li  t4, -21
  /* block 3 */
  .option norvc
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  s6, a6, 40
  srli  s6, t3, 59
  slli  s6, a3, 44
  .option rvc
  c.mv  a7, t1
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option norvc
  addi  t4, a1, -14
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.mv  s4, a4
  .option norvc
  sub   s4, t4, t0
  .option rvc
  c.slli a1, 18
  c.and a4, a3
  .option norvc
  sub   s7, a7, s4
  .option rvc
  c.mv  s5, a2
  c.slli t1, 4
  .option norvc
  mul   t2, a2, a5
  .option rvc
  c.mv  t3, t0
  c.addi t1, -14
  c.addi s5, 11
  .option norvc
  .4byte 0xffffffff
  sub   a2, t2, s5
  srli  a0, s2, 54
  andi  a0, a0, 1
  .option rvc
  c.add t3, t1
  c.and a2, a5
  .option norvc
  beqz  a0, .Lshape4
  srli  s6, a5, 19
  sltu  a4, a5, t2
  .option rvc
  c.add a2, t2
  .option norvc
  srli  s7, t2, 37
  .option rvc
  c.nop
  .option norvc
  sltu  t0, a4, a7
  slli  a5, t1, 45
  slli  s5, a6, 47
  .option rvc
  c.nop
.Lshape4:
  .option norvc
  mul   t0, a4, a3
  .option rvc
  c.and a2, a1
  c.addi a6, -25
  .option norvc
  sub   a4, t4, s2
  xor   s6, t0, t2
  add   a2, a2, s6
  .option rvc
  c.li  s4, 28
  .option norvc
  bnez  s0, block3_head
block3_out:
  .option rvc
  c.li  s7, 3
  /* block 4 */
  .option norvc
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a4, a3
  .option norvc
  mul   t3, s5, s5
  .option rvc
  c.li  t2, 11
  .option norvc
  add   s6, a5, a7
  .option rvc
  c.add s5, a2
  .option norvc
  add   t3, t1, t1
  mul   s6, s4, s6
  .globl block4_head
block4_head:
  .option rvc
  c.nop
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.nop
  c.xor a4, a1
  c.xor a3, a2
  .option norvc
  xor   s7, a7, t0
  .option rvc
  c.addi a5, 29
  .option norvc
  xor   a4, t0, a1
  sltu  t4, s7, a4
  add   a4, a1, a5
  xori  a3, a4, 32
  xori  a7, a2, 19
  .option rvc
  c.nop
  .option norvc
  .4byte 0x0000000b
  xor   s6, t3, t4
  srli  a0, s2, 58
  andi  a0, a0, 1
  .option rvc
  c.and a3, a1
  .option norvc
  beqz  a0, block4_out
  .option rvc
  c.nop
  c.mv  s5, a7
  .option norvc
  sub   s6, a3, t1
  .option rvc
  c.addi t1, -32
  c.slli s7, 19
.Lshape5:
  .option norvc
  mul   t0, a7, a4
  mul   a7, t3, t3
  xor   t0, a4, a1
  .option rvc
  c.li  t3, -11
  c.slli s4, 2
  .option norvc
  bnez  s0, block4_head
block4_out:
  mul   a3, t0, a3
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  t0, a4
  .option norvc
  mul   a6, t3, s4
  mul   t3, a1, s6
  mul   t1, a3, a5
  sltu  t0, s7, a3
  .globl block5_head
block5_head:
  or    a4, a3, t0
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   a1, a1, s5
  xori  s6, s7, -36
  sub   t0, t4, a2
  .option rvc
  c.mv  t4, a7
  .option norvc
  or    a7, a1, t0
  add   s4, a4, a5
  or    a2, a2, t3
  .option rvc
  c.xor a1, a4
  .option norvc
  .4byte 0x04000033
  srli  a2, s2, 47
  srli  a0, s2, 52
  andi  a0, a0, 1
  .option rvc
  c.li  t1, -16
  c.beqz a0, .Lshape6
  c.li  t0, -15
  .option norvc
  srli  s5, s6, 12
  .option rvc
  c.xor a2, a4
  .option norvc
  xori  s5, s7, 57
  .option rvc
  c.slli t0, 7
  .option norvc
  or    a4, s7, s7
  .option rvc
  c.add a4, t3
  c.slli a3, 30
  .option norvc
  xori  s6, s4, 17
  .option rvc
  c.slli s6, 5
  .option norvc
  addi  s5, s4, 21
  xor   a3, t3, a3
  .option rvc
  c.add s6, a6
  c.xor a5, a1
  c.slli a3, 25
  c.nop
.Lshape6:
  c.li  a4, -15
  .option norvc
  add   t4, a5, a5
  addiw t0, a1, 39
  addiw s7, s5, -52
  sltu  t0, t2, a3
  .option rvc
  c.bnez s0, block5_head
block5_out:
  .option norvc
  addiw s4, a3, 11
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   s7, a3, t1
  xor   t0, a5, a3
  add   t1, t4, t2
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  addiw a5, s7, 4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   t2, t2, a2
  .4byte 0x0000007f
  srli  a1, s2, 43
  srli  a0, s2, 38
  andi  a0, a0, 1
  or    s5, t1, a5
  .option rvc
  c.add a2, s7
  c.and a1, a3
  c.addi a2, -13
  .option norvc
  or    s7, t3, t3
  sltu  s6, a3, s2
  xor   t0, a3, t2
  addi  s6, t2, 46
  slli  s5, t2, 15
  beqz  a0, .Lshape7
  xori  t4, s7, 60
  .option rvc
  c.and a2, a4
  c.mv  a6, t3
  .option norvc
  mul   a1, a5, a5
  addiw a2, t4, -49
  .option rvc
  c.add a6, s7
  c.xor a5, a5
  .option norvc
  slli  a4, a2, 31
  xori  s7, s6, 59
  .option rvc
  c.and a2, a5
.Lshape7:
  c.li  s7, 22
  .option norvc
  xori  a2, t3, -35
  .option rvc
  c.nop
  .option norvc
  srli  s7, t0, 38
  sltu  s6, s5, s6
  .option rvc
  c.li  a5, -26
  .option norvc
  xori  t1, t2, -20
  srli  a1, a6, 55
  .option rvc
  c.mv  t1, a5
  c.and a2, a4
  .option norvc
  bnez  s0, block6_head
block6_out:
  mul   a3, a7, t4
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   t3, a2, t2
  xor   a2, s4, s7
  slli  t0, s4, 46
  xor   t2, s7, a4
  .option rvc
  c.add t0, a2
  .option norvc
  sub   s4, t3, s5
  srli  t0, s2, 43
  .option rvc
  c.and a2, a4
  .globl block7_head
block7_head:
  .option norvc
  add   a3, a6, a2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  t2, t3, -17
  .option rvc
  c.mv  a2, a5
  .option norvc
  or    a1, a4, a4
  or    a3, t3, t1
  addi  t3, t1, 47
  xori  a5, t1, 41
  slli  a3, s6, 0
  sub   s4, a1, t2
  slli  t2, s4, 36
  mul   a2, a6, a2
  .option rvc
  c.xor a3, a2
  .option norvc
  or    t3, t4, a1
  sub   s7, t1, a6
  xor   s6, a6, t3
  .option rvc
  c.add a6, a6
  .option norvc
  .4byte 0x04000033
  addiw a6, t2, 7
  srli  a0, s2, 58
  andi  a0, a0, 1
  .option rvc
  c.slli s6, 57
  .option norvc
  beqz  a0, .Lshape8
  srli  t2, t2, 47
  .option rvc
  c.slli a3, 4
  c.slli s6, 59
  .option norvc
  xor   a5, a4, a5
  srli  t1, t4, 60
  or    a6, a4, t4
  xor   a2, t2, s7
  .option rvc
  c.slli a1, 39
  c.li  t2, -23
.Lshape8:
  .option norvc
  srli  s7, t3, 6
  .option rvc
  c.addi t4, -5
  .option norvc
  sltu  a2, t0, a2
  slli  a4, a3, 24
  sub   s6, t4, a4
  srli  t4, s7, 52
  .option rvc
  c.nop
  c.mv  a4, s4
  .option norvc
  bnez  s0, block7_head
block7_out:
  .option rvc
  c.nop
  /* block 8 */
  .option norvc
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   a3, a5, t0
  xor   a5, s6, t4
  .option rvc
  c.addi a2, 11
  .option norvc
  addiw t3, s4, -37
  slli  a4, s6, 51
  mul   s5, a3, a6
  .globl block8_head
block8_head:
  .option rvc
  c.add s6, t3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   t0, s5, s7
  .option rvc
  c.xor a2, a1
  .option norvc
  srli  a6, s7, 48
  .option rvc
  c.li  a5, 16
  .option norvc
  add   t1, a2, s6
  xor   a6, t0, s5
  slli  s7, s2, 45
  xori  t4, s7, 20
  xori  t4, t2, 23
  srli  a2, s5, 5
  sltu  a1, t1, t2
  sub   t4, t0, a6
  xori  a2, a7, 9
  mul   t3, t1, t3
  or    t4, t1, a4
  addiw t1, a2, -1
  or    s7, a2, s5
  .option rvc
  c.xor a1, a2
  .option norvc
  .4byte 0x0000000b
  mul   s4, a7, a1
  srli  a0, s2, 49
  andi  a0, a0, 1
  .option rvc
  c.addi t1, 22
  .option norvc
  slli  a1, s6, 44
  mul   s4, s2, t3
  or    s6, a2, s5
  srli  a4, s6, 43
  sub   s6, t4, t3
  .option rvc
  c.and a5, a4
  c.mv  t0, a1
  c.beqz a0, block8_out
  .option norvc
  add   s6, a4, a1
  addiw a5, t4, -23
  .option rvc
  c.slli t3, 5
  c.mv  t4, s5
  .option norvc
  mul   a3, t2, t1
  xor   a6, s6, a5
  slli  a4, a4, 34
.Lshape9:
  addi  t2, s7, -44
  .option rvc
  c.add t3, t0
  c.bnez s0, block8_head
block8_out:
  .option norvc
  xor   s6, t3, a6
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   a5, s2, a3
  mul   s6, a6, a5
  .option rvc
  c.xor a1, a4
  .option norvc
  srli  a7, t2, 2
  .option rvc
  c.add s7, a3
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  slli  s5, s5, 35
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   a2, a6, t2
  addi  t3, a6, -1
  .option rvc
  c.li  a7, -27
  c.slli a4, 32
  .option norvc
  addi  s4, a4, -23
  srli  t4, t3, 45
  srli  a3, t1, 48
  xori  t3, t3, 17
  or    t1, s7, a2
  add   t2, a6, s5
  xor   a5, t0, t1
  add   a1, t3, a5
  sltu  s6, a5, s5
  addi  a6, a3, -62
  xor   t1, s4, s5
  srli  a7, a4, 35
  sub   t2, s6, t4
  xor   a6, t1, t1
  mul   a3, s5, a3
  .4byte 0x0000000b
  add   s7, a6, t2
  srli  a0, s2, 58
  andi  a0, a0, 1
  .option rvc
  c.li  a3, 18
  .option norvc
  mul   t0, t4, t4
  .option rvc
  c.xor a1, a2
  .option norvc
  sub   t0, a6, t1
  .option rvc
  c.nop
  .option norvc
  addiw a4, t3, 59
  xor   a6, t2, t3
  beqz  a0, .Lshape10
  .option rvc
  c.li  s7, 29
  c.add s6, a4
  c.li  s7, 12
  .option norvc
  addiw t1, a5, -49
  slli  t1, a1, 48
  or    t3, a6, t4
  .option rvc
  c.xor a1, a1
.Lshape10:
  .option norvc
  sub   a3, t0, a2
  .option rvc
  c.nop
  c.xor a1, a2
  c.add s7, s7
  .option norvc
  bnez  s0, block9_head
block9_out:
  .option rvc
  c.add a5, s6
  /* block 10 */
  .option norvc
  srli  s0, s2, 54
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.li  a4, -12
  .option norvc
  addi  s7, a4, 63
  addiw a5, s7, -11
  srli  s7, a7, 11
  xor   a3, s7, t0
  .option rvc
  c.addi t3, 11
  .globl block10_head
block10_head:
  .option norvc
  xor   a7, a1, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a5, s5, 12
  .option rvc
  c.and a1, a4
  .option norvc
  .4byte 0x0000001f
  addiw t0, a6, 27
  srli  a0, s2, 59
  andi  a0, a0, 1
  or    a1, a4, s6
  addiw t3, a4, 0
  xor   a3, s6, t0
  xor   a2, t2, a5
  addi  s7, s5, -10
  .option rvc
  c.slli s7, 16
  .option norvc
  beqz  a0, block10_out
  sub   s7, t1, t2
  or    s7, a5, a4
  .option rvc
  c.slli s5, 13
  .option norvc
  mul   s6, t1, s4
  or    t1, a2, a2
  addiw s7, t0, -50
.Lshape11:
  xor   a2, a2, a6
  .option rvc
  c.add s5, a7
  .option norvc
  bnez  s0, block10_head
block10_out:
  sub   a3, a5, s5
  /* block 11 */
  srli  s0, s2, 25
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.li  t3, 0
  .option norvc
  mul   s4, a4, a5
  addiw s4, s6, 5
  .option rvc
  c.add s7, t1
  c.and a1, a1
  .option norvc
  slli  t3, t2, 35
  .option rvc
  c.addi t0, 11
  .globl block11_head
block11_head:
  .option norvc
  sltu  a5, t4, t3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw t2, s4, 24
  sub   a3, t0, a5
  xori  s7, t3, -45
  addiw a6, s7, -47
  srli  a2, a3, 44
  slli  a4, s5, 18
  .option rvc
  c.slli a7, 51
  c.and a2, a3
  .option norvc
  srli  s7, a1, 58
  .option rvc
  c.nop
  c.and a5, a4
  .option norvc
  slli  t0, s5, 44
  .option rvc
  c.xor a5, a2
  .option norvc
  or    a4, t2, s5
  xori  t2, s5, 3
  srli  s5, a5, 41
  addiw t4, t0, -25
  addi  t3, a3, 18
  xori  t1, a3, -22
  addiw a1, t0, -37
  sltu  a1, s2, t1
  xori  s7, t3, -44
  srli  a3, s2, 22
  add   s4, a5, a7
  add   t2, a4, a4
  sub   t2, t0, a5
  srli  a2, t1, 49
  addiw a2, t4, 5
  .4byte 0xffffffff
  or    s7, s4, t0
  srli  a0, s2, 37
  andi  a0, a0, 1
  sub   t4, a6, a1
  .option rvc
  c.slli a2, 51
  .option norvc
  add   a1, t1, t2
  slli  a4, s7, 1
  .option rvc
  c.add a4, a6
  c.nop
  .option norvc
  beqz  a0, .Lshape12
  .option rvc
  c.li  s5, -28
  .option norvc
  or    t2, s5, a4
  .option rvc
  c.and a1, a4
  .option norvc
  sltu  a7, s2, t0
  add   a3, t0, s7
  xor   a5, t0, s7
  .option rvc
  c.add s6, s7
  c.li  a2, 28
  .option norvc
  xori  t4, t2, 13
  sltu  s6, t3, t0
  .option rvc
  c.li  t4, 23
.Lshape12:
  c.add a1, t3
  .option norvc
  addi  a4, s7, 50
  xor   a2, a2, s2
  add   a3, s7, a3
  slli  t4, s2, 5
  .option rvc
  c.li  s6, -3
  .option norvc
  addi  a5, a4, 57
  srli  a5, a7, 33
  .option rvc
  c.nop
  c.bnez s0, block11_head
block11_out:
  .option norvc
  sub   a4, t3, a1
  /* block 12 */
  srli  s0, s2, 32
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.and a3, a2
  .option norvc
  srli  s7, a3, 7
  .option rvc
  c.li  a5, 19
  .option norvc
  sltu  a5, t3, t0
  .option rvc
  c.li  a1, -9
  c.and a5, a2
  c.li  t0, 20
  .globl block12_head
block12_head:
  .globl trap_site_4
trap_site_4:
  .option norvc
  addiw t1, a2, 44
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   s7, a2, t3
  .option rvc
  c.and a5, a4
  .option norvc
  sltu  a7, s7, a7
  .option rvc
  c.addi s6, 15
  .option norvc
  mul   a7, t4, a2
  add   a6, s5, a7
  addiw t0, a5, -61
  slli  t4, a5, 26
  srli  t3, a1, 30
  sltu  t2, a5, a4
  or    t0, s4, a6
  add   a2, a1, s2
  add   a5, a5, s6
  xori  s4, t4, 24
  add   a6, t1, s2
  sltu  a5, s6, a1
  sub   t2, a1, t4
  mul   s5, a4, a7
  .option rvc
  c.nop
  .option norvc
  add   t3, t2, t4
  .4byte 0x0000007f
  srli  a1, s4, 13
  srli  a0, s2, 59
  andi  a0, a0, 1
  or    a7, t4, a2
  mul   a1, t3, s4
  addiw s5, s5, 29
  slli  a7, t4, 10
  beqz  a0, .Lshape13
  xori  t3, a3, 30
  srli  t3, t4, 20
  sub   a2, t3, t1
  sltu  t2, s4, a3
  xor   a6, s4, a7
  mul   a3, a3, a1
  addi  t1, a3, 5
  xori  t1, a1, 23
  .option rvc
  c.slli s4, 27
  c.mv  a1, a7
.Lshape13:
  c.mv  a5, t0
  .option norvc
  xor   a3, s2, t0
  mul   s4, a6, s4
  add   a6, s2, t2
  srli  s4, s7, 13
  .option rvc
  c.slli a6, 10
  .option norvc
  add   a3, a2, s7
  bnez  s0, block12_head
block12_out:
  .option rvc
  c.slli t0, 39
  /* block 13 */
  .option norvc
  srli  s0, s2, 39
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.li  s4, 18
  .option norvc
  srli  s7, t2, 35
  add   a6, a6, t1
  addiw a7, a3, 11
  xor   s5, t1, s5
  .option rvc
  c.li  s7, -32
  .globl block13_head
block13_head:
  c.li  a1, 17
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  t2, a3, a1
  mul   a3, t1, s7
  srli  a1, a4, 4
  srli  t1, s5, 34
  .4byte 0x0000007f
  add   t1, s5, t2
  srli  a0, s2, 43
  andi  a0, a0, 1
  addiw t3, s5, 16
  xori  t1, t1, 27
  sltu  s4, t0, t4
  slli  t3, t4, 35
  beqz  a0, block13_out
  sltu  a7, a7, a2
  srli  a6, a6, 60
  xori  a7, a1, 31
  srli  t3, t0, 55
  xori  s6, a7, -19
.Lshape14:
  mul   t1, t1, t1
  .option rvc
  c.addi s7, -15
  .option norvc
  xor   t4, t3, a1
  bnez  s0, block13_head
block13_out:
  .option rvc
  c.li  t3, -18
  /* block 14 */
  .option norvc
  srli  s0, s2, 46
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   t2, t1, a7
  or    a7, a2, t2
  .option rvc
  c.li  a7, -9
  c.xor a2, a4
  .option norvc
  xor   t3, a5, t4
  .globl block14_head
block14_head:
  .option rvc
  c.add t3, s6
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a2, a7, -18
  addiw s7, s6, -10
  .option rvc
  c.li  a7, -5
  .option norvc
  addiw t0, s6, -34
  mul   s7, s6, s4
  .4byte 0x04000033
  addiw t2, a6, -26
  srli  a0, s2, 44
  andi  a0, a0, 1
  sltu  s7, s7, s6
  or    s7, s6, s7
  sub   a5, t2, t4
  or    a7, s2, t4
  beqz  a0, block14_out
  sltu  a1, s5, a1
  or    s4, t4, a7
  .option rvc
  c.mv  t1, t3
  .option norvc
  addi  a5, a7, 59
.Lshape15:
  .option rvc
  c.add a2, t4
  c.add a4, t1
  c.li  a3, 20
  .option norvc
  xori  s7, s7, 27
  slli  t1, t2, 3
  addi  a2, s5, -1
  sltu  t3, s4, t0
  .option rvc
  c.xor a3, a5
  c.and a5, a2
  .option norvc
  sub   s5, a1, s4
  bnez  s0, block14_head
block14_out:
  xori  t3, a5, -2
  /* block 15 */
  srli  s0, s2, 53
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   s5, s4, s2
  add   a2, t4, t4
  xor   s7, s2, a2
  .option rvc
  c.li  s7, 14
  .option norvc
  sub   t1, t2, t3
  .option rvc
  c.and a2, a1
  .option norvc
  xor   a2, t2, a5
  .option rvc
  c.and a2, a4
  .globl block15_head
block15_head:
  .globl trap_site_5
trap_site_5:
  .option norvc
  addi  a6, s5, -23
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi t2, 26
  c.addi t0, -8
  .option norvc
  addi  a3, t4, 38
  addi  a6, t0, 9
  .option rvc
  c.mv  s6, a4
  .option norvc
  add   t0, a1, s2
  mul   s6, s7, a5
  or    a6, a4, a6
  sub   t0, s6, s5
  addiw s7, t4, -4
  sltu  s6, t4, a2
  srli  s5, a5, 30
  addiw t1, t3, 46
  or    a7, t1, s4
  or    a1, a2, s5
  addiw a6, a4, -10
  mul   a7, a3, a1
  xori  t4, s7, -57
  .option rvc
  c.slli a1, 1
  c.slli s4, 25
  .option norvc
  slli  t4, a2, 29
  .option rvc
  c.add a1, s4
  c.li  a5, -16
  .option norvc
  or    a3, t1, a6
  or    s4, a5, t0
  .4byte 0x04000033
  .option rvc
  c.add a1, a4
  .option norvc
  srli  a0, s2, 42
  andi  a0, a0, 1
  .option rvc
  c.and a4, a2
  c.li  s6, -31
  .option norvc
  slli  a2, t4, 19
  .option rvc
  c.addi s7, 20
  .option norvc
  addiw a2, t3, -29
  beqz  a0, .Lshape16
  .option rvc
  c.slli a6, 23
  c.mv  s7, t4
  .option norvc
  sub   a3, t4, t3
  .option rvc
  c.add s4, t2
  c.addi t0, -23
  .option norvc
  mul   a2, a2, t2
  .option rvc
  c.slli t1, 54
  .option norvc
  xor   s6, a7, s5
  or    a4, t3, t2
  .option rvc
  c.mv  a3, s5
  .option norvc
  addiw s4, s4, -44
  slli  s6, t1, 54
  xori  t1, a6, 22
.Lshape16:
  addiw a4, t1, -15
  addi  s4, s7, 33
  xor   a1, a5, a7
  or    a3, a2, s4
  .option rvc
  c.and a1, a2
  .option norvc
  bnez  s0, block15_head
block15_out:
  .option rvc
  c.li  t1, 2
  /* block 16 */
  .option norvc
  srli  s0, s2, 24
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  a7, t2, 9
  slli  s6, t1, 39
  sub   a6, a2, s2
  or    t2, a6, a4
  .option rvc
  c.add s4, a3
  c.add a2, a3
  .globl block16_head
block16_head:
  .option norvc
  xor   t2, t1, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  s5, s7, -26
  sub   a7, a1, t4
  add   a5, a4, t4
  .option rvc
  c.slli a1, 25
  .option norvc
  sltu  a3, t2, a1
  .option rvc
  c.add s6, a7
  .2byte 0x9c41
  .option norvc
  xor   t4, t4, s7
  srli  a0, s2, 58
  andi  a0, a0, 1
  add   a3, a4, a1
  .option rvc
  c.li  t2, -9
  .option norvc
  beqz  a0, .Lshape17
  .option rvc
  c.slli t2, 52
  .option norvc
  xor   s5, s2, t2
  .option rvc
  c.and a4, a3
.Lshape17:
  .option norvc
  sub   a2, s2, t0
  slli  t1, s6, 26
  sltu  s5, a1, a4
  .option rvc
  c.xor a2, a4
  .option norvc
  or    t2, t2, s5
  addi  a3, t3, 9
  .option rvc
  c.and a3, a3
  .option norvc
  bnez  s0, block16_head
block16_out:
  .option rvc
  c.add s6, t4
  /* block 17 */
  .option norvc
  srli  s0, s2, 31
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  a3, a3, -27
  .option rvc
  c.and a4, a2
  .option norvc
  addi  s6, t2, 40
  xori  t4, s7, 28
  slli  t3, s2, 1
  .option rvc
  c.nop
  c.addi s7, 13
  c.li  a7, -15
  .globl block17_head
block17_head:
  .option norvc
  mul   a2, s2, s5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.and a2, a2
  .option norvc
  sub   t4, s2, a4
  xori  s4, a1, -10
  srli  t3, s5, 50
  xori  s6, a6, 33
  .option rvc
  .2byte 0x2001
  .option norvc
  addiw a6, a2, -51
  srli  a0, s2, 49
  andi  a0, a0, 1
  add   a5, a2, s2
  srli  a7, a2, 18
  .option rvc
  c.xor a4, a3
  .option norvc
  beqz  a0, block17_out
  addi  t3, a4, -26
  addiw a3, a4, 30
  addiw a5, t2, -43
  slli  t1, t1, 45
.Lshape18:
  srli  a5, t1, 21
  slli  t1, t3, 0
  .option rvc
  c.add t3, a6
  c.bnez s0, block17_head
block17_out:
  .option norvc
  addiw s6, s5, 52
  /* block 18 */
  srli  s0, s2, 38
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  a7, a1, -63
  xori  s5, s2, -7
  or    t0, a5, a2
  or    a7, s6, a1
  or    a1, t1, t4
  .globl block18_head
block18_head:
  .globl trap_site_6
trap_site_6:
  xori  s4, s7, 46
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   a2, s5, t4
  sub   t1, s4, t1
  .option rvc
  c.li  t4, -17
  .option norvc
  mul   t4, s5, t2
  slli  s4, t4, 14
  slli  a3, a5, 17
  mul   s7, s4, a2
  slli  a3, t0, 30
  sltu  a5, s2, a2
  mul   s6, s6, s2
  mul   a2, a1, s5
  add   t2, s2, t0
  xor   a6, t4, t1
  sltu  t2, t3, s4
  sub   a7, a3, s4
  srli  a4, t1, 11
  sltu  t2, a3, t2
  sub   t3, a7, t3
  slli  a4, s7, 52
  addi  a5, t2, -19
  .option rvc
  c.mv  s4, a6
  c.addi t0, 21
  .option norvc
  or    s4, t3, t4
  .option rvc
  c.xor a2, a4
  .2byte 0x2001
  .option norvc
  addi  s7, t2, -39
  srli  a0, s2, 38
  andi  a0, a0, 1
  .option rvc
  c.mv  s5, a1
  .option norvc
  mul   t1, a1, s4
  .option rvc
  c.nop
  .option norvc
  beqz  a0, .Lshape19
  .option rvc
  c.slli s4, 3
  c.add a3, t2
  .option norvc
  mul   s6, a4, t0
  xor   s5, t2, a6
  addiw a6, a2, -12
  xor   a7, a5, a1
  .option rvc
  c.and a5, a5
  .option norvc
  srli  a4, a1, 47
  .option rvc
  c.mv  a2, a6
  .option norvc
  srli  t1, a1, 5
.Lshape19:
  mul   a2, s4, s5
  .option rvc
  c.and a2, a2
  .option norvc
  mul   s5, a2, s2
  sltu  a7, a3, a5
  sub   t1, a3, t0
  addiw a7, a3, -7
  sub   s5, t1, a5
  .option rvc
  c.and a2, a3
  c.bnez s0, block18_head
block18_out:
  .option norvc
  add   t1, t0, t4
  /* block 19 */
  srli  s0, s2, 45
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a5, a2
  .option norvc
  addiw a5, a7, 15
  addiw s7, s6, 3
  or    t0, s7, t0
  xori  t1, a6, 27
  .globl block19_head
block19_head:
  slli  s4, s4, 54
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.mv  t2, a7
  .option norvc
  addiw t3, a1, -48
  srli  a7, t1, 52
  .option rvc
  c.xor a4, a2
  .option norvc
  or    t1, s2, s5
  addiw a3, a7, 40
  slli  t4, s6, 36
  .option rvc
  c.add t2, a5
  .2byte 0x8000
  .option norvc
  mul   a3, a2, t3
  srli  a0, s2, 40
  andi  a0, a0, 1
  add   t2, a7, t3
  .option rvc
  c.xor a3, a3
  .option norvc
  addi  a1, a1, -12
  add   t4, a5, t4
  .option rvc
  c.addi a4, -10
  c.mv  s4, a4
  .option norvc
  add   s4, t3, a5
  xori  s4, s2, -16
  beqz  a0, .Lshape20
  or    s4, a4, t2
  mul   t4, t4, s4
  .option rvc
  c.slli a6, 46
  c.xor a1, a3
  .option norvc
  xor   t0, t4, t4
  .option rvc
  c.xor a3, a5
  .option norvc
  srli  s6, s6, 48
  sltu  a2, t2, a2
  xor   s6, a4, t2
  xori  a3, s7, 6
  .option rvc
  c.and a4, a5
  .option norvc
  add   s6, s2, t1
  addiw t1, t4, 41
.Lshape20:
  .option rvc
  c.li  t3, 13
  c.nop
  .option norvc
  sltu  s5, t4, a6
  add   s6, s6, t2
  .option rvc
  c.xor a1, a1
  .option norvc
  sltu  s6, a1, a5
  xori  s4, s5, -2
  xori  a6, t1, -33
  bnez  s0, block19_head
block19_out:
  .option rvc
  c.nop
  /* block 20 */
  .option norvc
  srli  s0, s2, 52
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw t0, s4, -49
  .globl block20_head
block20_head:
  .option rvc
  c.slli s6, 5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  s7, a2, 17
  add   t4, t1, s7
  .option rvc
  c.nop
  .option norvc
  slli  a3, s6, 42
  .option rvc
  .2byte 0x0000
  .option norvc
  addiw t0, t0, -60
  srli  a0, s2, 37
  andi  a0, a0, 1
  .option rvc
  c.add t1, a3
  c.xor a3, a2
  .option norvc
  beqz  a0, block20_out
  .option rvc
  c.slli t1, 43
  .option norvc
  add   s5, t3, t0
.Lshape21:
  addiw s5, a1, -25
  addi  a4, s2, 62
  .option rvc
  c.add s5, s6
  c.and a3, a3
  .option norvc
  slli  s5, s4, 29
  .option rvc
  c.addi s5, 29
  c.nop
  c.add a2, a5
  .option norvc
  xori  s5, t4, -2
  .option rvc
  c.bnez s0, block20_head
block20_out:
  .option norvc
  mul   t2, a4, t4
  /* block 21 */
  srli  s0, s2, 23
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.addi a7, -16
  c.nop
  .option norvc
  sltu  s7, t1, s5
  srli  t4, s7, 12
  .option rvc
  c.and a1, a5
  .globl block21_head
block21_head:
  .globl trap_site_7
trap_site_7:
  .option norvc
  addiw a1, a4, 58
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    s7, t4, s5
  or    s5, s2, a1
  xor   t0, s6, t4
  .option rvc
  c.and a4, a2
  .option norvc
  xor   t4, a1, a5
  or    a1, a2, t3
  addi  a5, a2, 39
  mul   a4, a2, a6
  .option rvc
  .2byte 0x9c41
  .option norvc
  addi  s7, a2, -3
  srli  a0, s2, 55
  andi  a0, a0, 1
  beqz  a0, .Lshape22
  or    a1, a5, a3
  add   a1, s4, a6
  .option rvc
  c.addi a1, 18
  .option norvc
  xor   a6, t3, a2
  mul   t0, t2, t3
  sltu  t4, t2, t1
  .option rvc
  c.nop
  c.addi t3, -9
  c.li  a6, -1
  c.add a7, t4
  .option norvc
  srli  s5, t4, 2
  .option rvc
  c.slli a7, 42
.Lshape22:
  .option norvc
  sltu  a6, t1, a5
  add   t1, t3, s6
  srli  a4, t1, 23
  sub   s6, s6, t0
  sltu  t4, a1, a5
  .option rvc
  c.slli t1, 42
  c.li  t2, 4
  .option norvc
  bnez  s0, block21_head
block21_out:
  addi  s4, a5, 34
  /* block 22 */
  srli  s0, s2, 30
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  a2, t2, 14
  addi  a6, a5, 21
  .option rvc
  c.mv  a5, t0
  .option norvc
  srli  a2, a7, 62
  .option rvc
  c.addi t1, -14
  c.mv  a5, a6
  .globl block22_head
block22_head:
  c.li  a1, 8
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   s4, a4, s6
  addiw t3, a7, 61
  add   t4, t4, t4
  xori  t0, t1, 8
  xor   s6, a2, t1
  .option rvc
  c.xor a5, a3
  c.li  s6, 3
  .option norvc
  sub   t4, a4, a4
  addi  a4, t2, -53
  .option rvc
  c.addi a2, 29
  .2byte 0x9c41
  .option norvc
  xor   t0, s5, a4
  srli  a0, s2, 34
  andi  a0, a0, 1
  beqz  a0, .Lshape23
  addi  t3, t0, -64
  slli  t3, a4, 38
  xor   t0, s4, t2
  srli  a4, t0, 60
  .option rvc
  c.li  a1, 13
  .option norvc
  mul   a1, a6, t1
  addi  a3, s2, 29
  .option rvc
  c.add t2, a1
  c.and a5, a3
.Lshape23:
  .option norvc
  sub   t2, s6, s5
  add   a6, a3, a4
  slli  s5, t0, 11
  add   a6, a1, a6
  or    t1, a3, s5
  addiw a4, a7, -22
  .option rvc
  c.addi t2, -4
  c.xor a5, a5
  .option norvc
  or    t1, t2, t0
  bnez  s0, block22_head
block22_out:
  slli  a3, t3, 61
  /* block 23 */
  srli  s0, s2, 37
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.mv  t4, a6
  .option norvc
  srli  s6, a5, 13
  .option rvc
  c.li  a3, 19
  c.mv  a4, a4
  .globl block23_head
block23_head:
  .option norvc
  mul   a3, s6, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli t4, 26
  .option norvc
  add   t2, s6, t3
  .option rvc
  .2byte 0x0004
  c.and a5, a5
  .option norvc
  srli  a0, s2, 47
  andi  a0, a0, 1
  .option rvc
  c.beqz a0, .Lshape24
  .option norvc
  add   t2, t2, a3
  .option rvc
  c.addi t4, 22
  .option norvc
  add   a4, s4, s4
  mul   a5, a4, t1
  add   t0, s2, a2
  add   a7, t2, a5
  .option rvc
  c.xor a4, a3
  c.nop
  .option norvc
  addiw t4, t1, -33
  sltu  s6, t1, t2
  .option rvc
  c.slli a6, 20
.Lshape24:
  .option norvc
  add   a7, a3, a4
  .option rvc
  c.nop
  c.and a3, a2
  .option norvc
  addiw a5, s6, 37
  xori  a2, a4, -36
  xor   t3, a1, s6
  xori  t2, s2, 42
  .option rvc
  c.slli a2, 57
  c.bnez s0, block23_head
block23_out:
  .option norvc
  sltu  a1, t2, s2
  /* block 24 */
  srli  s0, s2, 44
  andi  s0, s0, 3
  addi  s0, s0, 1
  sub   a2, s7, s2
  sltu  s5, t0, t0
  addi  t2, a2, 16
  .option rvc
  c.li  a5, -6
  .globl block24_head
block24_head:
  .globl trap_site_8
trap_site_8:
  c.addi a7, -31
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a7, s4, 10
  xori  s7, t2, 17
  .option rvc
  c.addi t3, 31
  .2byte 0x0000
  .option norvc
  sub   s6, s6, s2
  srli  a0, s2, 47
  andi  a0, a0, 1
  .option rvc
  c.addi s7, 21
  .option norvc
  srli  s5, a2, 45
  .option rvc
  c.addi a7, -24
  c.add s6, a6
  .option norvc
  srli  a3, a5, 55
  .option rvc
  c.add a1, a6
  .option norvc
  slli  s4, t1, 53
  .option rvc
  c.xor a1, a1
  .option norvc
  addiw s6, t3, 10
  .option rvc
  c.xor a5, a3
  .option norvc
  beqz  a0, .Lshape25
  srli  s7, a4, 15
  xori  t3, t4, 48
  slli  a4, t2, 3
  .option rvc
  c.li  s6, 17
  .option norvc
  xori  s6, t1, -39
  addi  a4, s4, 62
  .option rvc
  c.li  a7, 21
  .option norvc
  srli  a3, t0, 53
  slli  s5, t4, 37
.Lshape25:
  xori  s5, a2, 27
  slli  s6, a1, 38
  .option rvc
  c.li  a3, 27
  .option norvc
  xor   t4, a2, t0
  addi  t3, a6, 42
  addi  t4, t3, -3
  srli  s7, a5, 15
  bnez  s0, block24_head
block24_out:
  .option rvc
  c.add a1, s4
  /* block 25 */
  .option norvc
  srli  s0, s2, 51
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  a2, a6, 3
  xor   s7, t1, t1
  sub   t1, a7, s6
  add   a4, t1, s2
  mul   t1, s5, s4
  .option rvc
  c.nop
  .globl block25_head
block25_head:
  .option norvc
  xor   a5, s5, a1
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   t3, s4, a4
  srli  t2, a1, 39
  sltu  a2, s5, s6
  xori  t4, a7, 42
  .option rvc
  c.add s6, t3
  .option norvc
  or    t2, t3, a4
  mul   a5, a1, s4
  srli  a7, t2, 5
  .option rvc
  c.slli s4, 27
  .option norvc
  sub   t1, s4, a3
  .option rvc
  .2byte 0x0000
  c.nop
  .option norvc
  srli  a0, s2, 60
  andi  a0, a0, 1
  .option rvc
  c.add t3, a5
  .option norvc
  mul   s4, s4, a5
  sltu  a5, a3, a3
  or    s5, a7, t0
  .option rvc
  c.li  t2, 14
  c.nop
  .option norvc
  add   a4, s4, s4
  addi  a5, t4, -43
  .option rvc
  c.addi a4, 9
  .option norvc
  beqz  a0, block25_out
  sub   a2, t4, a5
  addi  a5, s6, 52
.Lshape26:
  .option rvc
  c.xor a3, a3
  c.li  s4, 31
  .option norvc
  or    t2, a6, a2
  or    t1, s4, a6
  .option rvc
  c.addi t4, -23
  .option norvc
  sltu  a7, s5, t2
  srli  s4, t2, 63
  bnez  s0, block25_head
block25_out:
  srli  s6, t1, 20
  /* block 26 */
  srli  s0, s2, 22
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    a7, a2, s7
  or    s7, t1, a1
  sltu  a1, a4, t2
  .option rvc
  c.li  t2, -20
  .globl block26_head
block26_head:
  .option norvc
  sltu  a3, a5, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a7, a3, 47
  .option rvc
  c.addi a4, 4
  .option norvc
  xori  a1, a7, 56
  .option rvc
  c.xor a4, a3
  c.xor a2, a3
  .option norvc
  sub   t4, a4, t0
  mul   a3, s7, a5
  xori  s5, s5, -46
  sub   a7, t0, a5
  add   a5, a1, a4
  sltu  a6, t0, s2
  addi  a3, t3, -52
  xor   a6, s6, a6
  xor   a2, t3, a1
  sltu  t0, s6, a5
  or    a3, s5, a4
  xor   t3, a7, a2
  srli  a4, t3, 33
  sltu  s5, a2, t0
  mul   a5, a3, a3
  or    t4, a6, s4
  .option rvc
  c.and a4, a3
  .option norvc
  srli  s4, s2, 9
  .option rvc
  c.and a3, a3
  .option norvc
  mul   a5, t2, a3
  sub   a5, t4, a3
  xor   s7, s4, t0
  add   t4, t1, t4
  .option rvc
  c.xor a1, a5
  .2byte 0x9c41
  .option norvc
  sub   a4, t4, s5
  srli  a0, s2, 33
  andi  a0, a0, 1
  .option rvc
  c.li  t0, 20
  c.slli s5, 40
  .option norvc
  sltu  a2, a6, t4
  .option rvc
  c.add a7, t2
  .option norvc
  beqz  a0, .Lshape27
  .option rvc
  c.and a4, a3
  .option norvc
  xor   s5, a6, s7
  .option rvc
  c.li  t4, 24
  .option norvc
  srli  s5, s2, 14
  .option rvc
  c.and a2, a2
.Lshape27:
  c.nop
  .option norvc
  or    t4, t2, s5
  .option rvc
  c.xor a3, a5
  c.and a4, a1
  c.xor a4, a5
  c.add s4, s7
  .option norvc
  sub   s5, s6, t0
  .option rvc
  c.mv  s5, a5
  .option norvc
  add   s4, a1, a5
  slli  s4, a4, 5
  .option rvc
  c.slli a1, 61
  c.bnez s0, block26_head
block26_out:
  c.mv  a6, s6
  /* block 27 */
  .option norvc
  srli  s0, s2, 29
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  s7, a1, -40
  sltu  t2, a2, a6
  add   t4, s5, a2
  .option rvc
  c.addi s4, -13
  c.xor a3, a4
  c.and a3, a2
  .globl block27_head
block27_head:
  .globl trap_site_9
trap_site_9:
  c.nop
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t4, s5, t2
  addi  s7, t4, -49
  srli  a1, s7, 63
  mul   t4, s5, a5
  sub   a1, t2, s7
  sub   t3, t1, s2
  addiw s6, s5, 29
  addiw a2, t2, -8
  addi  a3, a5, -10
  sub   a3, t0, a2
  sub   t3, s6, a4
  sltu  a7, s4, s4
  slli  s4, t3, 11
  addi  a4, t1, -17
  xori  t2, t1, 14
  or    t0, a1, s2
  addiw t3, a1, 17
  addi  s5, s6, -4
  .option rvc
  c.slli s7, 5
  c.add a3, a5
  .2byte 0x0004
  .option norvc
  slli  a1, a1, 3
  srli  a0, s2, 36
  andi  a0, a0, 1
  srli  s7, t2, 45
  .option rvc
  c.addi a7, -5
  c.li  s5, 14
  .option norvc
  addi  t3, t4, -19
  mul   t1, a3, a1
  .option rvc
  c.slli t4, 40
  c.mv  a3, s4
  c.addi s4, -13
  .option norvc
  beqz  a0, .Lshape28
  .option rvc
  c.nop
  .option norvc
  slli  a7, t1, 26
  xori  a7, a3, 6
  addi  a1, t0, 57
  srli  a1, a3, 5
  or    t0, t2, s7
  addi  a2, t4, 9
  .option rvc
  c.mv  s5, a5
  .option norvc
  addiw t2, t4, 16
.Lshape28:
  .option rvc
  c.mv  a4, s4
  .option norvc
  sub   s5, s4, s2
  .option rvc
  c.addi t3, 4
  .option norvc
  sltu  t4, s7, t0
  .option rvc
  c.xor a3, a5
  .option norvc
  slli  t1, a1, 39
  .option rvc
  c.li  s4, -6
  .option norvc
  addi  a7, a6, -16
  bnez  s0, block27_head
block27_out:
  mul   a2, a1, a4
  /* block 28 */
  srli  s0, s2, 36
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    a1, t1, s4
  .option rvc
  c.xor a5, a4
  .option norvc
  addiw t4, a4, -49
  .option rvc
  c.slli t1, 13
  .option norvc
  add   s7, t0, a3
  addiw t4, s4, 24
  .globl block28_head
block28_head:
  add   t3, a1, t0
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi t1, -26
  c.slli s5, 3
  .option norvc
  sltu  a6, a5, s7
  .option rvc
  c.nop
  c.mv  t4, s7
  .option norvc
  add   t3, s2, a2
  or    s7, t1, a6
  .option rvc
  c.slli a2, 46
  .option norvc
  mul   s4, a2, a7
  sltu  a2, a7, s6
  xori  a7, a1, -17
  addi  a4, s5, 53
  xori  a4, t4, -32
  or    a4, s6, t1
  slli  a2, t4, 42
  slli  a3, t4, 23
  xor   a5, t1, s7
  addi  a2, a1, 35
  addiw t3, a4, -31
  xori  a6, a5, -26
  xori  t2, s6, -52
  add   s6, a5, a3
  xori  t4, a5, 28
  .option rvc
  c.and a2, a4
  .option norvc
  srli  a3, a5, 50
  xor   a3, a4, s6
  .option rvc
  c.mv  a1, a7
  .option norvc
  addiw a7, t2, -61
  addiw t2, t1, 22
  mul   a3, a1, t0
  .option rvc
  c.and a2, a1
  .2byte 0x8000
  .option norvc
  add   a5, a6, s7
  srli  a0, s2, 56
  andi  a0, a0, 1
  mul   s7, t1, s4
  .option rvc
  c.slli t4, 33
  c.nop
  .option norvc
  addi  a1, t4, 54
  xor   a4, a2, s7
  .option rvc
  c.mv  s4, t2
  .option norvc
  beqz  a0, .Lshape29
  slli  s5, t1, 28
  mul   a2, a4, s7
  .option rvc
  c.mv  a2, t3
  .option norvc
  addi  t0, a1, 51
  add   a6, a2, t2
  sub   t4, a4, t2
  sub   t4, a3, t0
  sltu  t0, a5, s7
  addiw t3, s2, -24
  .option rvc
  c.slli t4, 33
.Lshape29:
  .option norvc
  or    a7, s7, a4
  xor   a2, a6, a5
  addiw a2, a7, 22
  addiw a3, s5, -47
  .option rvc
  c.addi t0, 5
  .option norvc
  mul   a3, a7, t2
  srli  s7, a4, 18
  bnez  s0, block28_head
block28_out:
  sltu  t4, a2, s6
  /* block 29 */
  srli  s0, s2, 43
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli a4, 37
  .option norvc
  slli  t1, s7, 53
  sltu  s7, t1, a4
  addi  s6, t0, -29
  .option rvc
  c.add a2, s4
  c.and a3, a5
  .globl block29_head
block29_head:
  c.li  a6, 5
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.nop
  .option norvc
  addiw a5, a7, 39
  xori  t4, t2, 45
  add   a2, a5, a5
  sltu  a4, t2, a6
  or    s4, t0, s5
  mul   a6, t1, s5
  or    s7, t2, a7
  sub   a1, t3, a6
  slli  a2, t1, 56
  addiw s5, t1, -32
  add   a2, t2, s2
  addi  a7, s2, -15
  sub   t3, a4, a6
  xor   a7, a4, a4
  or    t4, s6, t1
  .option rvc
  c.xor a5, a5
  .option norvc
  or    a6, a3, s7
  mul   a3, a7, a1
  .option rvc
  c.and a5, a1
  c.addi a7, -8
  c.addi a1, 19
  .2byte 0x0004
  .option norvc
  addi  a6, s7, -13
  srli  a0, s2, 47
  andi  a0, a0, 1
  .option rvc
  c.mv  a7, a3
  c.add s5, s7
  .option norvc
  mul   s4, t3, t2
  .option rvc
  c.nop
  .option norvc
  srli  s4, s4, 42
  addi  a3, s7, 33
  sub   t3, s2, a7
  xori  s4, t3, 21
  .option rvc
  c.addi s4, -1
  .option norvc
  beqz  a0, .Lshape30
  sltu  t0, a7, t3
  addiw s5, a1, -37
  or    a3, t4, s7
  addi  s6, t3, -32
  .option rvc
  c.and a4, a4
  .option norvc
  sub   t3, a7, t4
  addiw t4, a1, 42
  sltu  a1, s5, s2
  sub   t2, a3, t1
  .option rvc
  c.and a5, a1
.Lshape30:
  .option norvc
  mul   a2, a1, a1
  srli  a4, a3, 25
  .option rvc
  c.mv  t0, t1
  .option norvc
  bnez  s0, block29_head
block29_out:
  xori  t0, a3, -46
  /* block 30 */
  srli  s0, s2, 50
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    a5, a3, a5
  .option rvc
  c.nop
  .option norvc
  add   a3, s6, s6
  sub   a1, t1, s7
  xori  t3, s5, -55
  .option rvc
  c.li  a2, -15
  c.slli a7, 58
  c.nop
  .globl block30_head
block30_head:
  .globl trap_site_10
trap_site_10:
  .option norvc
  addi  t2, s7, -24
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    a2, t2, s5
  addi  a3, a7, -47
  sltu  t0, t1, s4
  .option rvc
  .2byte 0x2001
  .option norvc
  sltu  a6, a7, s2
  srli  a0, s2, 58
  andi  a0, a0, 1
  or    a2, s2, t3
  .option rvc
  c.li  s4, 4
  .option norvc
  srli  a4, a5, 44
  or    t0, t1, s7
  .option rvc
  c.addi t4, -6
  .option norvc
  beqz  a0, block30_out
  xori  s6, t4, 53
  or    t0, a2, a7
  srli  a7, s6, 14
  slli  s4, s6, 41
.Lshape31:
  .option rvc
  c.add a1, t0
  c.addi s4, 5
  c.slli t2, 13
  .option norvc
  xori  t2, s6, 3
  .option rvc
  c.addi a5, -17
  .option norvc
  bnez  s0, block30_head
block30_out:
  sub   t1, t0, a3
  /* block 31 */
  srli  s0, s2, 21
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  a5, a1, 26
  .option rvc
  c.nop
  .option norvc
  xor   a6, a5, a3
  .globl block31_head
block31_head:
  addiw t1, t2, -37
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.mv  t4, s6
  .option norvc
  xori  t2, a2, 55
  .option rvc
  c.slli a6, 11
  c.li  a5, 12
  .option norvc
  sub   s7, a1, t3
  xor   a4, a1, a2
  addi  a4, s5, 20
  .option rvc
  c.addi t4, -1
  .2byte 0x0004
  .option norvc
  xori  a6, t1, 46
  srli  a0, s2, 44
  andi  a0, a0, 1
  .option rvc
  c.addi a1, 7
  .option norvc
  mul   a2, a1, s7
  .option rvc
  c.slli a3, 28
  c.xor a4, a4
  c.and a1, a1
  .option norvc
  beqz  a0, .Lshape32
  addiw a5, s7, 61
  .option rvc
  c.add t3, t3
  .option norvc
  xori  a4, a5, -62
  xori  s5, a1, -6
  xor   a3, s2, s2
  or    t3, a3, s6
  slli  a4, a2, 53
  xor   s7, t1, s6
  .option rvc
  c.and a1, a4
.Lshape32:
  .option norvc
  add   a5, s6, s6
  xori  a6, a4, -18
  .option rvc
  c.mv  a3, a2
  .option norvc
  mul   a7, s2, a3
  .option rvc
  c.slli a1, 34
  .option norvc
  sub   t1, s2, s4
  sub   a5, a2, s4
  .option rvc
  c.li  a2, 2
  .option norvc
  addiw s6, a7, -60
  .option rvc
  c.add s5, s6
  c.bnez s0, block31_head
block31_out:
  .option norvc
  sub   t0, a5, a5
  /* pass loop */
  addi  s1, s1, -1
  .option rvc
  c.and a1, a3
  .option norvc
  mul   a2, a7, t4
  sltu  a7, a4, s6
  sltu  a7, t4, t0
  or    a2, t2, a6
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
