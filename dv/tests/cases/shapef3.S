/* ============================================================================
 * shapef3.S
 * Random-shape stress with illegal words, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 44
  li    s2, 695255021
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
  c.mv  a7, t1
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  .option norvc
  add   a2, a7, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sub   s6, a5, t4
  sub   t4, a1, s4
  addiw a5, t3, -40
  .option rvc
  c.addi t0, 7
  c.xor a5, a1
  .option norvc
  xor   a7, s4, a1
  srli  a4, t2, 61
  addi  t4, t2, 13
  mul   a6, s6, s7
  add   a4, t1, a1
  .option rvc
  c.add s7, t3
  c.slli t0, 18
  c.mv  a2, s7
  .option norvc
  sltu  s6, t0, a5
  xori  a3, a7, 55
  srli  s5, t1, 40
  srli  s7, s7, 27
  sub   s6, t2, s2
  srli  t2, a1, 54
  slli  a3, t3, 19
  add   s6, t4, s7
  sltu  t2, s4, a4
  xori  t2, t2, -59
  srli  t1, s4, 32
  sltu  t4, a4, s6
  addiw s7, a3, -23
  or    s7, s5, s4
  or    s6, s7, s6
  mul   a5, a2, a3
  srli  a0, s2, 47
  andi  a0, a0, 1
  or    s6, a1, t4
  sub   a5, a5, a5
  .option rvc
  c.addi s7, 1
  c.addi a1, -29
  c.beqz a0, .Lshape1
  .option norvc
  add   t1, t1, t3
  xori  t1, a7, -48
  sltu  t2, s4, t2
  xori  t1, t0, 46
  sub   a7, t3, s7
  addi  t0, s2, 37
  sltu  a4, t2, s6
  sub   s5, t1, t1
  .option rvc
  c.mv  t1, s4
  .option norvc
  addi  a1, a7, -36
  mul   a3, a5, a6
  .option rvc
  c.mv  t0, a3
  .option norvc
  sub   s7, t4, a7
  srli  a6, s4, 49
  .option rvc
  c.add t1, t0
.Lshape1:
  c.nop
  c.mv  t0, a6
  c.slli a6, 58
  .option norvc
  bnez  s0, block0_head
block0_out:
  sub   s6, s5, t4
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  a6, a6, 43
  xori  t2, a6, -55
  .option rvc
  c.addi t1, 13
  c.li  s5, 24
  .option norvc
  addi  a1, a1, -50
  mul   s6, s7, a1
  .globl block1_head
block1_head:
  addiw s5, t0, 30
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a1, a3, 13
  xor   a5, t0, t4
  or    t0, a1, a5
  xori  t0, a3, -12
  xor   a3, a4, a6
  slli  a6, t4, 14
  sub   s6, a6, t3
  mul   s7, a3, a2
  srli  a3, a2, 3
  addi  a5, a2, -7
  sub   t4, a6, t4
  xori  t1, s4, -15
  or    s4, s5, a6
  or    s6, s5, s2
  mul   t2, t3, a1
  srli  s6, t4, 8
  xori  a2, s4, -7
  srli  t1, t4, 29
  addi  a1, a5, 40
  .option rvc
  c.mv  a4, a3
  c.nop
  c.add s6, a5
  .option norvc
  .4byte 0x0000007f
  .option rvc
  c.and a4, a3
  .option norvc
  srli  a0, s2, 56
  andi  a0, a0, 1
  addi  s6, a6, 9
  xor   t4, t4, a3
  srli  s4, t2, 45
  beqz  a0, .Lshape2
  sltu  s7, t2, t2
  srli  a5, a3, 46
  srli  a4, t0, 42
  mul   s6, a7, a3
  .option rvc
  c.add a2, t0
  .option norvc
  xor   a5, s5, a3
  sltu  t0, a1, t4
  addiw t4, a4, 34
.Lshape2:
  .option rvc
  c.and a3, a3
  .option norvc
  srli  a2, a6, 14
  mul   a5, a4, a1
  .option rvc
  c.and a2, a5
  .option norvc
  or    t4, a7, t1
  .option rvc
  c.li  t0, -25
  .option norvc
  sltu  a7, t1, a4
  .option rvc
  c.and a2, a1
  c.mv  a2, s5
  .option norvc
  sltu  a3, t4, s2
  .option rvc
  c.add s7, a6
  c.bnez s0, block1_head
block1_out:
  c.nop
  /* block 2 */
  .option norvc
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.li  t1, 31
  .globl block2_head
block2_head:
  .option norvc
  sub   t0, t3, s4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    s7, a2, s4
  .option rvc
  c.mv  a1, a7
  .option norvc
  srli  s4, s6, 34
  .option rvc
  c.add a4, t0
  .option norvc
  or    a4, a6, a1
  or    a2, a5, t3
  addi  t4, a5, -55
  .option rvc
  c.and a5, a4
  .2byte 0x2001
  .option norvc
  xor   s6, a6, s5
  srli  a0, s2, 50
  andi  a0, a0, 1
  xor   t2, t0, t1
  or    a2, t0, t0
  add   a2, a6, a5
  addi  s6, s6, 6
  xori  a7, a6, 28
  addiw a6, a3, -42
  .option rvc
  c.beqz a0, .Lshape3
  .option norvc
  slli  t1, a1, 5
  .option rvc
  c.add t3, t3
  c.mv  t2, a4
  c.mv  s5, a3
  .option norvc
  sub   a6, a2, t1
  xori  t2, s5, 18
  .option rvc
  c.nop
  .option norvc
  xori  a2, a3, -56
  xori  a2, s5, -5
  sub   t0, s4, a7
.Lshape3:
  sltu  s4, s5, t4
  xor   a2, a5, t3
  slli  a3, t4, 56
  xor   s7, t4, a2
  slli  s5, t1, 20
  srli  a3, t0, 48
  sub   t3, s6, s6
  .option rvc
  c.bnez s0, block2_head
block2_out:
  .option norvc
  xor   a6, a5, a2
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.nop
  .option norvc
  mul   t2, s4, a4
  .option rvc
  c.and a1, a4
  .option norvc
  addi  s4, t4, 44
  or    a4, a7, s7
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  addiw a5, a2, -32
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    t0, t4, t0
  addi  t3, s6, -47
  .option rvc
  c.li  a5, 12
  c.xor a5, a4
  .option norvc
  srli  a0, s2, 37
  andi  a0, a0, 1
  addi  t0, a5, -52
  xori  s4, a1, -16
  .option rvc
  c.and a5, a4
  c.add a3, s7
  .option norvc
  or    a5, t0, s4
  addiw t3, a4, 52
  sub   s7, t3, a6
  srli  s5, s5, 2
  beqz  a0, block3_out
  xor   a1, s7, s7
  addiw a2, a6, -58
  addi  a6, s5, 23
  .option rvc
  c.li  a7, 9
  c.slli a5, 11
.Lshape4:
  c.slli t3, 52
  .option norvc
  addi  a3, a2, -4
  slli  t3, s7, 50
  add   a6, a6, s4
  .option rvc
  c.nop
  c.bnez s0, block3_head
block3_out:
  .option norvc
  sltu  t0, s2, a6
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   t3, t2, t3
  or    s7, t2, t4
  or    t4, s2, a3
  sltu  t3, a7, a6
  .globl block4_head
block4_head:
  add   s7, t1, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    a7, t4, s2
  slli  t3, t0, 55
  sub   a1, a6, a2
  xor   s5, a5, s2
  .4byte 0x0000a063
  .option rvc
  c.add t3, s5
  .option norvc
  srli  a0, s2, 33
  andi  a0, a0, 1
  .option rvc
  c.addi t1, -8
  .option norvc
  beqz  a0, block4_out
  .option rvc
  c.nop
  c.slli s7, 9
  .option norvc
  xori  s4, s2, 57
  xor   s4, s5, s7
  xor   t4, s4, a3
  .option rvc
  c.nop
.Lshape5:
  .option norvc
  add   t1, a2, t2
  srli  a7, t4, 48
  addi  a1, s5, -9
  .option rvc
  c.mv  t3, a5
  .option norvc
  addiw a1, a5, -11
  .option rvc
  c.nop
  .option norvc
  bnez  s0, block4_head
block4_out:
  mul   a4, t3, t4
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   a4, s2, a7
  sub   a6, s6, a4
  or    a5, t4, s4
  addiw s7, s5, -38
  .globl block5_head
block5_head:
  add   t2, t0, a4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  s4, t1, 19
  xori  a3, s4, -38
  xor   a7, a4, a2
  .option rvc
  c.li  a7, -18
  c.nop
  .option norvc
  sub   a3, s6, s2
  sub   a2, t0, t2
  add   s7, s5, t0
  slli  t3, s5, 27
  addiw a5, t4, -33
  xor   a5, a2, s5
  add   s5, s4, t2
  xori  a1, t4, 43
  srli  a0, s2, 42
  andi  a0, a0, 1
  add   a6, s7, a4
  addiw t2, a3, -35
  .option rvc
  c.mv  a6, s7
  .option norvc
  addi  s4, s5, -17
  .option rvc
  c.xor a2, a3
  .option norvc
  mul   s6, s2, t2
  .option rvc
  c.xor a5, a2
  .option norvc
  beqz  a0, .Lshape6
  mul   s4, s6, t1
  .option rvc
  c.xor a3, a1
  .option norvc
  slli  s4, a1, 44
  mul   a4, s5, a1
  srli  s4, a7, 45
  .option rvc
  c.xor a2, a4
  c.li  s6, -20
  .option norvc
  slli  s5, a7, 30
  .option rvc
  c.add s7, a6
  c.xor a4, a2
  c.li  a1, 31
.Lshape6:
  .option norvc
  addi  a1, t3, -3
  mul   s7, t1, t2
  .option rvc
  c.add s7, a2
  .option norvc
  sltu  a6, s5, a5
  addi  a6, a5, -7
  addiw t3, s7, -57
  slli  t2, t0, 24
  .option rvc
  c.add s6, a5
  c.xor a3, a4
  .option norvc
  bnez  s0, block5_head
block5_out:
  slli  s5, a5, 59
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw a6, t1, 61
  srli  t4, s6, 4
  sub   t1, s4, a3
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  srli  t0, a3, 12
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi a5, 5
  .option norvc
  srli  s5, a1, 30
  srli  a0, s2, 36
  andi  a0, a0, 1
  .option rvc
  c.li  t0, 10
  .option norvc
  beqz  a0, .Lshape7
  sub   a4, s6, a4
  .option rvc
  c.and a2, a3
  c.nop
  .option norvc
  srli  s6, a7, 60
  or    s7, t2, a4
  .option rvc
  c.mv  a2, s7
  .option norvc
  slli  t3, a6, 42
  slli  s5, t0, 45
  .option rvc
  c.slli a1, 25
  c.li  s4, -24
  .option norvc
  or    s6, a4, t0
.Lshape7:
  .option rvc
  c.xor a4, a5
  c.add t2, a2
  .option norvc
  mul   s7, a3, s4
  slli  t2, s6, 60
  .option rvc
  c.nop
  c.li  s7, 11
  .option norvc
  add   a7, a6, a6
  sub   a5, a1, a6
  .option rvc
  c.li  a5, -13
  .option norvc
  or    a6, t4, t1
  bnez  s0, block6_head
block6_out:
  addiw t2, t2, 5
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  a4, t1, -7
  add   a6, a6, t1
  srli  t3, s6, 17
  .option rvc
  c.li  a7, -4
  .globl block7_head
block7_head:
  .option norvc
  slli  a3, s7, 39
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.li  s5, -15
  .option norvc
  mul   a5, a4, a2
  .option rvc
  c.add a4, a2
  c.li  s5, -8
  c.slli a6, 38
  c.and a1, a3
  c.li  a3, -5
  c.xor a2, a1
  .option norvc
  .4byte 0x0000a063
  sltu  t2, t2, t0
  srli  a0, s2, 36
  andi  a0, a0, 1
  mul   s7, t2, t3
  beqz  a0, .Lshape8
  xor   a5, t4, t2
  srli  a5, s7, 9
.Lshape8:
  or    a6, s4, a6
  add   t3, a5, t0
  .option rvc
  c.and a5, a3
  .option norvc
  slli  t0, t1, 54
  .option rvc
  c.add s5, a3
  .option norvc
  addiw t4, t3, -35
  or    t4, t3, a6
  or    s6, a3, a7
  .option rvc
  c.slli t2, 47
  .option norvc
  bnez  s0, block7_head
block7_out:
  srli  s5, a6, 55
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add t3, t1
  c.mv  a6, t1
  .option norvc
  slli  t0, t4, 37
  .option rvc
  c.slli t2, 7
  c.addi s6, -29
  .globl block8_head
block8_head:
  .option norvc
  xor   t3, t0, a5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   t4, a2, a1
  .option rvc
  c.add a2, a4
  .option norvc
  sltu  a1, t1, s5
  mul   t3, a6, a4
  addiw a1, a4, 17
  .option rvc
  c.nop
  .option norvc
  addiw a1, s5, -28
  sub   a2, a3, s7
  or    s6, s4, s7
  xori  t4, a6, -55
  sub   a5, s7, a3
  sub   t4, a6, s5
  add   a5, a2, s2
  srli  a2, s4, 8
  sub   s5, s4, t2
  sub   a7, t0, t3
  srli  t0, t2, 24
  xor   a7, t0, a5
  xori  t1, s6, 24
  srli  a5, a4, 29
  xori  t4, a2, -33
  srli  a0, s2, 47
  andi  a0, a0, 1
  sub   t3, a3, a2
  .option rvc
  c.slli t4, 53
  c.nop
  .option norvc
  xor   s7, t4, t2
  add   t1, a2, s5
  addiw s7, t2, 1
  or    s6, t2, a4
  .option rvc
  c.beqz a0, .Lshape9
  .option norvc
  addi  s7, t2, 32
  add   t4, s6, t1
  sltu  a3, a7, a3
  sub   s7, s2, a5
  mul   s6, t1, t0
  addi  t1, s4, -26
  mul   t2, s5, s2
  add   a7, s2, t2
  .option rvc
  c.add t0, a5
.Lshape9:
  .option norvc
  add   s4, s2, t4
  add   s5, a7, a3
  xori  a1, a7, 3
  xori  s7, s7, -10
  addi  t0, a1, -58
  .option rvc
  c.slli s6, 48
  .option norvc
  srli  t1, t2, 13
  bnez  s0, block8_head
block8_out:
  or    t3, s2, s5
  /* pass loop */
  addi  s1, s1, -1
  mul   t4, t0, t2
  xori  a1, s7, -2
  or    a7, a6, a7
  xori  a3, s6, -18
  addi  s7, a4, -64
  .option rvc
  c.nop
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
