/* ============================================================================
 * shapef1.S
 * Random-shape stress with illegal words, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 40
  li    s2, 1325301227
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
  c.xor a1, a1
  c.xor a3, a1
  .option norvc
  addi  t4, t0, -6
  mul   t4, s2, t3
  or    a2, t3, t1
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  addi  s5, s4, -25
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 40
  andi  a0, a0, 1
  .option rvc
  c.li  a2, -20
  c.addi s7, 27
  .option norvc
  add   t3, t1, t0
  .option rvc
  c.and a2, a2
  c.beqz a0, block0_out
  .option norvc
  addi  t4, a7, 58
  sub   a7, t2, a4
  xori  s4, s4, -32
  .option rvc
  c.and a4, a5
.Lshape1:
  .option norvc
  sltu  t2, t0, a7
  .option rvc
  c.xor a2, a3
  c.xor a1, a1
  .option norvc
  xori  a3, s4, -16
  .option rvc
  c.slli s7, 62
  .option norvc
  bnez  s0, block0_head
block0_out:
  .option rvc
  c.xor a2, a5
  /* block 1 */
  .option norvc
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  sub   s4, s5, a1
  sub   s6, s7, a5
  add   s4, a7, t4
  sltu  s5, a1, s2
  .option rvc
  c.addi t3, -16
  c.li  s4, -26
  .globl block1_head
block1_head:
  .option norvc
  srli  a2, a2, 4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.mv  t4, a4
  .option norvc
  srli  s5, a1, 53
  xori  a2, s4, -15
  sltu  a7, s7, a4
  .option rvc
  c.nop
  .option norvc
  xori  a2, s2, -32
  addiw a7, s4, 27
  or    t0, s6, s5
  mul   t0, s7, a6
  addiw a4, t4, -8
  slli  a5, a6, 9
  xori  t3, a6, 39
  add   s4, a3, a4
  add   a4, s2, t4
  srli  t4, s5, 16
  sub   a7, a4, a3
  or    s6, s4, t1
  add   t4, t2, a6
  slli  a5, a4, 38
  addiw a5, s4, 38
  slli  s6, s4, 4
  .option rvc
  c.li  t0, -8
  .2byte 0x8000
  c.mv  a3, t4
  .option norvc
  srli  a0, s2, 44
  andi  a0, a0, 1
  addiw s4, a2, 46
  xor   t0, a6, a2
  .option rvc
  c.and a3, a2
  c.mv  t3, a4
  c.mv  t3, a2
  .option norvc
  beqz  a0, .Lshape2
  .option rvc
  c.li  t0, 9
  c.addi t2, 27
  .option norvc
  sub   a5, t4, s6
  xori  a6, t4, 16
  sltu  s6, a1, a6
  .option rvc
  c.mv  a4, a6
  c.mv  t2, a5
  c.and a1, a2
  .option norvc
  srli  a4, a5, 57
  mul   t0, a2, t4
.Lshape2:
  sltu  t4, s2, a5
  xori  t2, s7, 46
  addi  a3, s7, 17
  .option rvc
  c.addi s5, 21
  .option norvc
  sltu  t1, a5, t2
  xor   s7, t0, s7
  mul   a1, t2, s6
  or    a4, s6, a6
  bnez  s0, block1_head
block1_out:
  or    t0, s5, s7
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.addi t4, 8
  .option norvc
  mul   a5, a5, a4
  srli  a7, a4, 29
  addi  t1, a4, -5
  sub   a4, t4, a1
  .option rvc
  c.nop
  .option norvc
  sub   a6, a7, t3
  .globl block2_head
block2_head:
  or    s6, t4, s4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  t3, a3, 5
  sub   t2, t0, t4
  add   t1, a4, s7
  mul   a6, s7, s4
  .4byte 0x0000000b
  .option rvc
  c.slli a1, 16
  .option norvc
  srli  a0, s2, 59
  andi  a0, a0, 1
  xori  t0, a3, -61
  addiw t3, t1, -45
  beqz  a0, .Lshape3
  xor   a7, t0, a2
  addiw t3, a2, 52
  .option rvc
  c.li  a7, 30
  c.add a4, t2
  .option norvc
  sub   s6, a2, a1
  slli  a1, s7, 24
  addiw a4, a1, 37
  sltu  t1, a3, t2
  .option rvc
  c.mv  a2, t0
.Lshape3:
  c.and a1, a4
  .option norvc
  addi  a7, s4, -49
  sub   a5, a6, a3
  addi  t2, s2, 8
  sub   a3, a3, t1
  srli  a5, a3, 14
  .option rvc
  c.mv  a4, a2
  .option norvc
  add   a5, t4, s2
  bnez  s0, block2_head
block2_out:
  xor   t2, t0, a5
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add a4, a4
  c.xor a2, a3
  .option norvc
  sub   a6, t1, s7
  .option rvc
  c.add s4, a6
  c.mv  s7, a4
  c.xor a4, a4
  .option norvc
  xori  a3, a2, 16
  .option rvc
  c.mv  a3, s6
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  .option norvc
  mul   a1, t2, a7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    a4, s4, t3
  or    s6, a3, a3
  .option rvc
  c.mv  s5, s6
  c.mv  a2, a6
  .option norvc
  or    s7, a1, a2
  sltu  a1, s6, a3
  mul   s4, a4, s2
  srli  s4, s2, 37
  srli  a3, a2, 12
  addiw s4, a7, 27
  or    a4, a7, a4
  mul   s5, t3, a4
  addi  s5, t1, 55
  add   s5, a5, a4
  sltu  a1, s5, t2
  sltu  a7, a1, s2
  sub   s7, s2, a5
  addiw s7, s7, 46
  add   a1, a4, s4
  .option rvc
  c.li  t2, -16
  .option norvc
  addiw s6, s2, -10
  addi  s5, a2, -59
  .option rvc
  c.nop
  .option norvc
  .4byte 0x0000a063
  sub   t3, s7, a3
  srli  a0, s2, 56
  andi  a0, a0, 1
  .option rvc
  c.mv  t0, t0
  .option norvc
  xor   a5, a6, s4
  xori  t4, t0, -43
  mul   s4, a1, a6
  sltu  s6, t1, a4
  addiw s7, t3, -58
  addiw a1, a2, -29
  beqz  a0, block3_out
  .option rvc
  c.add t4, s4
  c.and a1, a2
  .option norvc
  add   a3, s2, a6
  srli  s6, s7, 38
  xor   a7, s6, a4
.Lshape4:
  sltu  t1, t1, a1
  sub   a2, a3, a4
  addiw a5, s4, -38
  .option rvc
  c.slli s6, 57
  .option norvc
  add   t2, s7, a4
  .option rvc
  c.mv  a2, a3
  .option norvc
  or    s7, t2, a4
  xori  a3, t2, 13
  .option rvc
  c.bnez s0, block3_head
block3_out:
  c.nop
  /* block 4 */
  .option norvc
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   s7, t2, a3
  slli  s7, a1, 57
  .option rvc
  c.nop
  .globl block4_head
block4_head:
  c.li  a3, -11
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.li  a2, -9
  .option norvc
  addiw a6, t0, 39
  xor   s5, s2, a4
  .option rvc
  c.xor a3, a1
  .option norvc
  xor   a7, a4, a4
  add   a1, s5, s5
  mul   a4, a1, t1
  slli  s7, a6, 29
  .4byte 0x0000007f
  .option rvc
  c.nop
  .option norvc
  srli  a0, s2, 45
  andi  a0, a0, 1
  .option rvc
  c.and a2, a1
  c.beqz a0, block4_out
  c.add t2, a3
  .option norvc
  xor   t3, a6, s2
  addiw a1, t0, 8
  addi  a2, a3, 6
  xor   t4, s7, s6
.Lshape5:
  add   s6, a2, s7
  sub   s5, a4, t3
  xor   t0, a1, t0
  addiw s5, t1, 23
  addi  a2, t2, -4
  mul   a2, t1, t3
  bnez  s0, block4_head
block4_out:
  .option rvc
  c.nop
  /* block 5 */
  .option norvc
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli a2, 24
  c.nop
  .option norvc
  addiw t1, t2, 38
  srli  t2, t1, 5
  sltu  t0, t0, s4
  .globl block5_head
block5_head:
  .option rvc
  c.mv  t4, t3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  t2, s6, 40
  xor   t3, s7, a2
  xori  a5, a3, 47
  slli  s6, t2, 55
  .option rvc
  c.li  t1, 12
  c.addi a3, 18
  c.mv  t4, a6
  c.and a3, a3
  .option norvc
  .4byte 0x0000702b
  addiw a3, s4, -32
  srli  a0, s2, 51
  andi  a0, a0, 1
  .option rvc
  c.xor a1, a1
  c.nop
  .option norvc
  mul   s4, t1, s6
  .option rvc
  c.and a2, a3
  .option norvc
  beqz  a0, .Lshape6
  .option rvc
  c.xor a5, a1
  c.nop
  .option norvc
  sub   a4, s4, a2
  slli  t2, a2, 27
  add   a5, s5, t0
  .option rvc
  c.slli a6, 44
  .option norvc
  add   a1, s5, s6
  mul   a6, t2, a1
  or    t4, s2, s6
  .option rvc
  c.nop
.Lshape6:
  .option norvc
  slli  s7, s6, 5
  or    a4, a2, s2
  or    s4, a6, t4
  .option rvc
  c.li  a7, 1
  .option norvc
  xori  s5, a3, 24
  sub   a6, t3, t2
  .option rvc
  c.slli s4, 42
  .option norvc
  mul   a3, t4, t1
  .option rvc
  c.bnez s0, block5_head
block5_out:
  .option norvc
  sub   a6, t3, s6
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli t2, 10
  c.and a1, a5
  c.addi t3, -14
  .option norvc
  slli  a2, a1, 21
  sltu  t3, t0, s6
  .option rvc
  c.and a4, a4
  c.li  s4, -19
  .option norvc
  xori  t2, t1, 61
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  .option rvc
  c.addi t2, 6
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   s7, a5, a4
  addi  a4, s5, 3
  .option rvc
  c.slli t1, 16
  .option norvc
  addiw a5, s6, -4
  .option rvc
  c.li  t2, 15
  c.and a5, a2
  .2byte 0x0000
  .option norvc
  or    t4, a2, s7
  srli  a0, s2, 34
  andi  a0, a0, 1
  xori  t4, a2, -54
  .option rvc
  c.slli a5, 33
  c.nop
  .option norvc
  sltu  t1, s6, a7
  beqz  a0, .Lshape7
  mul   a2, a1, a5
  addiw a6, a6, 53
  addiw a4, s4, 34
  .option rvc
  c.xor a4, a2
  .option norvc
  addiw a4, a7, -16
  sub   a7, t0, s2
  .option rvc
  c.slli a4, 19
  .option norvc
  addiw a2, a1, 23
  .option rvc
  c.add t3, t0
.Lshape7:
  .option norvc
  xor   a5, s4, s7
  .option rvc
  c.xor a4, a3
  c.xor a5, a2
  c.nop
  .option norvc
  add   t0, t3, t3
  addi  s6, a4, 27
  addiw t3, s6, 47
  srli  t4, a3, 54
  or    s6, a2, a3
  bnez  s0, block6_head
block6_out:
  .option rvc
  c.add s4, a2
  /* block 7 */
  .option norvc
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   a7, t0, s2
  slli  a4, s6, 51
  .option rvc
  c.li  t4, 10
  .option norvc
  sltu  s7, t0, a4
  .option rvc
  c.nop
  c.mv  a4, s7
  .globl block7_head
block7_head:
  c.nop
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    a6, s4, t1
  or    t1, t1, a5
  or    t3, t0, a5
  srli  t0, a7, 56
  slli  a7, a6, 43
  addiw s6, t1, -20
  xor   a7, t2, s7
  add   t1, t0, t0
  mul   s4, s7, a4
  xori  s4, s6, -24
  .option rvc
  c.nop
  .option norvc
  addi  a3, s4, -13
  .option rvc
  c.add t4, a6
  c.mv  a3, s6
  .option norvc
  .4byte 0xffffffff
  .option rvc
  c.xor a5, a1
  .option norvc
  srli  a0, s2, 48
  andi  a0, a0, 1
  .option rvc
  c.xor a5, a4
  .option norvc
  addiw a3, t2, -62
  .option rvc
  c.nop
  c.and a5, a2
  .option norvc
  sub   a5, a7, a5
  .option rvc
  c.nop
  .option norvc
  beqz  a0, .Lshape8
  add   t3, t2, s4
  srli  s7, a5, 58
  sub   t1, t1, s6
  .option rvc
  c.and a5, a5
  c.add a6, a2
  c.slli a2, 10
  c.add a6, a1
  .option norvc
  addiw t2, t1, 27
  .option rvc
  c.and a1, a3
  .option norvc
  add   a6, t1, t4
.Lshape8:
  sub   t0, a7, a3
  srli  s4, s4, 59
  slli  s7, t2, 7
  xori  a5, s5, -6
  srli  a7, s2, 41
  or    t2, a1, s6
  slli  t4, a5, 32
  .option rvc
  c.xor a1, a3
  .option norvc
  bnez  s0, block7_head
block7_out:
  addiw s5, t4, 8
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  a6, t4, 37
  .option rvc
  c.addi t3, 5
  .option norvc
  slli  t4, a5, 41
  xor   s7, a4, s5
  .option rvc
  c.addi s6, 11
  .globl block8_head
block8_head:
  .option norvc
  addi  t4, t0, 61
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  t0, t3, 14
  add   t1, s7, s7
  xori  a7, a2, -22
  or    t3, t2, t4
  slli  a2, s7, 62
  .option rvc
  c.addi s5, 7
  .option norvc
  xori  t0, a1, 52
  sltu  t3, a2, a7
  addiw s6, t4, 62
  addiw s7, a2, -33
  sub   s7, s5, a3
  add   t2, a2, t0
  slli  a6, a1, 1
  addi  s5, a1, -22
  sub   t2, t0, a1
  sub   s5, s2, s5
  add   t4, t0, s5
  slli  a4, s6, 0
  addi  t2, a4, -16
  slli  t0, s7, 8
  .option rvc
  c.mv  t4, t1
  c.slli a2, 12
  .option norvc
  .4byte 0x04000033
  .option rvc
  c.and a2, a5
  .option norvc
  srli  a0, s2, 36
  andi  a0, a0, 1
  mul   t1, s7, t2
  xor   a4, t0, s7
  add   s5, a5, s2
  .option rvc
  c.nop
  c.beqz a0, block8_out
  .option norvc
  xori  a2, t2, -61
  add   a4, s7, a3
  sltu  t0, t0, a2
  or    t2, s6, t0
  slli  s4, a4, 46
  xor   t2, t0, a7
.Lshape9:
  or    a1, t3, a3
  .option rvc
  c.nop
  .option norvc
  xor   t0, a2, s5
  srli  a7, t1, 49
  or    t2, s7, t1
  .option rvc
  c.slli a1, 42
  c.xor a5, a3
  c.bnez s0, block8_head
block8_out:
  c.mv  a3, a3
  /* block 9 */
  .option norvc
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  s6, t4, 12
  or    t4, a1, a4
  sltu  t4, s2, s5
  .option rvc
  c.li  a7, 5
  c.xor a4, a2
  c.and a1, a5
  c.add s5, a1
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  .option norvc
  xor   s5, a7, t4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   s5, a5, t0
  mul   t0, a7, a6
  .option rvc
  c.xor a1, a2
  .option norvc
  srli  a1, a7, 33
  sub   a2, s6, t1
  addi  t4, s6, 32
  xori  s6, a4, 0
  mul   a5, t4, a3
  addiw t2, t0, -31
  xor   t2, s4, a5
  .option rvc
  c.addi t1, 1
  .option norvc
  .4byte 0x0000001f
  .option rvc
  c.slli a6, 1
  .option norvc
  srli  a0, s2, 43
  andi  a0, a0, 1
  sub   a2, a4, a5
  slli  a5, s6, 45
  slli  s4, t0, 7
  srli  s4, a1, 47
  sltu  a5, t1, s6
  add   a1, t3, s5
  beqz  a0, .Lshape10
  addi  t2, t0, 11
  slli  a5, a5, 20
  .option rvc
  c.li  t0, -5
  c.nop
  .option norvc
  addiw s7, s6, 26
.Lshape10:
  mul   t0, s5, a3
  sltu  t4, a5, t1
  sltu  s5, s2, t4
  xori  a6, a7, 57
  .option rvc
  c.nop
  .option norvc
  addiw a3, a1, 13
  addi  a3, a4, -8
  sub   a6, s5, t1
  .option rvc
  c.bnez s0, block9_head
block9_out:
  c.addi a7, 7
  /* pass loop */
  .option norvc
  addi  s1, s1, -1
  addi  a6, s4, -57
  or    t3, s4, s5
  add   t4, a1, t2
  add   a2, a2, s4
  xor   s5, t2, a5
  .option rvc
  c.addi t3, 24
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
