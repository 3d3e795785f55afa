/* ============================================================================
 * shape3.S
 * Random-shape stress of loops, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

  program_start

  li    s1, 140
  li    s2, 1464593646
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
  mul   a2, t4, s6
  .option rvc
  c.nop
  c.and a2, a1
  .option norvc
  sub   a3, t2, t4
  .option rvc
  c.xor a5, a5
  .option norvc
  add   s5, a3, a1
  add   t4, a3, t0
  .option rvc
  c.xor a5, a2
  .globl block0_head
block0_head:
  .globl trap_site_0
trap_site_0:
  c.addi a1, 26
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.slli t0, 33
  .option norvc
  srli  a0, s2, 42
  andi  a0, a0, 1
  .option rvc
  c.beqz a0, .Lshape1
  .option norvc
  xor   a2, s6, s6
  addiw t1, t0, -31
  xor   a1, a4, a5
  addiw t0, s2, -58
  xor   t2, a5, a7
  slli  s5, s2, 35
  slli  a6, s4, 8
  addi  t2, a2, 48
  .option rvc
  c.nop
  c.slli a2, 55
.Lshape1:
  c.add t2, a1
  .option norvc
  sltu  s6, t0, t3
  slli  a7, t4, 62
  .option rvc
  c.nop
  .option norvc
  add   a3, t2, t3
  sltu  a2, t3, s6
  slli  s7, a6, 25
  or    t0, t3, a3
  .option rvc
  c.bnez s0, block0_head
block0_out:
  c.li  t1, 29
  /* block 1 */
  .option norvc
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a2, a3
  c.nop
  .option norvc
  srli  a3, t2, 31
  xori  a2, s5, -22
  .option rvc
  c.addi s6, 21
  .option norvc
  addi  a7, a3, 62
  .option rvc
  c.nop
  .globl block1_head
block1_head:
  .option norvc
  sltu  a6, a4, a5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   a5, a5, s7
  sub   a5, a2, s2
  addi  t1, t1, 61
  sltu  t4, s4, s7
  sltu  s7, s4, s2
  slli  a3, s2, 63
  srli  t4, a4, 8
  sub   a6, s7, s5
  or    s4, t4, t2
  srli  s6, t0, 56
  srli  a5, t2, 7
  xori  t0, a4, -51
  add   a2, t1, t0
  slli  s7, t1, 7
  or    a5, a3, s4
  srli  a0, s2, 58
  andi  a0, a0, 1
  .option rvc
  c.slli a7, 51
  .option norvc
  mul   s7, s5, t4
  .option rvc
  c.xor a2, a4
  .option norvc
  beqz  a0, .Lshape2
  .option rvc
  c.nop
  .option norvc
  or    a1, a6, s2
  .option rvc
  c.addi t0, -19
  .option norvc
  add   s6, s7, a6
  addiw s6, s2, 13
  mul   a4, s2, a5
  or    a5, s4, s4
  xor   t0, t0, a2
  xor   t3, a4, t0
  .option rvc
  c.slli t0, 21
.Lshape2:
  .option norvc
  mul   s7, t3, a6
  .option rvc
  c.li  s5, 4
  .option norvc
  sltu  a2, t4, t2
  mul   s6, t1, s5
  .option rvc
  c.xor a4, a4
  .option norvc
  or    s5, a4, s6
  .option rvc
  c.add s6, s6
  .option norvc
  xor   t2, a6, s7
  bnez  s0, block1_head
block1_out:
  .option rvc
  c.slli a1, 21
  /* block 2 */
  .option norvc
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a5, a1
  .option norvc
  addiw s4, t2, 42
  srli  s4, t4, 6
  xori  s5, t2, 11
  .option rvc
  c.xor a5, a4
  c.addi a5, 19
  .globl block2_head
block2_head:
  c.nop
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a7, a6, 34
  sltu  t3, a7, s5
  addi  s7, s5, -21
  or    t4, a7, t4
  srli  a0, s2, 55
  andi  a0, a0, 1
  sub   a4, s6, s5
  srli  t3, a2, 27
  slli  a3, t2, 6
  srli  a7, t3, 25
  .option rvc
  c.li  t1, 15
  .option norvc
  sltu  s7, a5, a1
  .option rvc
  c.addi t3, -1
  .option norvc
  beqz  a0, block2_out
  xori  s4, t4, -43
  .option rvc
  c.xor a5, a5
  c.add s4, t3
  .option norvc
  srli  a5, s7, 51
.Lshape3:
  .option rvc
  c.and a4, a3
  .option norvc
  slli  a4, a1, 44
  .option rvc
  c.li  a2, -19
  .option norvc
  add   t4, t2, s6
  bnez  s0, block2_head
block2_out:
  .option rvc
  c.li  t0, -24
  /* block 3 */
  .option norvc
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  a4, a6, 60
  .globl block3_head
block3_head:
  .globl trap_site_1
trap_site_1:
  mul   t1, t1, s5
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 38
  andi  a0, a0, 1
  sltu  t0, a4, s2
  sub   t3, s5, a3
  or    a6, s5, s6
  .option rvc
  c.li  a7, 26
  c.addi a7, -18
  .option norvc
  sub   s5, s7, s5
  .option rvc
  c.slli s7, 8
  .option norvc
  beqz  a0, .Lshape4
  addi  a4, t4, -39
  srli  t2, a6, 3
  srli  t4, t3, 5
  .option rvc
  c.mv  t0, a7
  .option norvc
  slli  a4, t2, 15
  .option rvc
  c.addi a2, -17
  .option norvc
  xor   s5, t0, a3
  xori  t1, s6, 45
  addi  t3, s4, 38
  .option rvc
  c.mv  s5, s5
.Lshape4:
  .option norvc
  xori  t1, s7, -59
  xori  t3, s7, -42
  addiw t0, s4, -62
  srli  a2, t3, 13
  xori  t3, a1, -40
  or    a2, a6, t2
  addiw t3, s7, -39
  .option rvc
  c.and a3, a3
  c.addi t2, 17
  c.bnez s0, block3_head
block3_out:
  .option norvc
  or    s5, s7, s2
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  addi  a2, a3, 11
  sub   t2, s2, t3
  addiw t4, t2, 48
  or    t0, a4, a4
  .option rvc
  c.xor a3, a5
  .globl block4_head
block4_head:
  c.slli t3, 21
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw s6, s5, 56
  slli  t2, t2, 26
  .option rvc
  c.add a2, s7
  .option norvc
  slli  t1, t1, 2
  srli  a6, t2, 1
  .option rvc
  c.xor a1, a3
  .option norvc
  or    a5, t0, a6
  or    t4, s6, a3
  srli  s5, t1, 44
  addi  t1, a3, -15
  sltu  a5, a2, a7
  addi  t3, a4, -55
  or    a3, a7, t0
  mul   a1, s4, s6
  srli  a1, a2, 0
  sub   a6, t4, a5
  xor   t1, a4, t4
  mul   a3, t0, t2
  srli  a1, s4, 23
  srli  t4, s2, 62
  sub   t3, a4, a2
  srli  a0, s2, 39
  andi  a0, a0, 1
  .option rvc
  c.slli t2, 13
  c.addi a6, -11
  .option norvc
  sltu  a3, a6, s4
  addi  s7, a6, -48
  or    t3, t1, a6
  addiw a7, a7, -23
  .option rvc
  c.li  a7, 19
  c.beqz a0, .Lshape5
  c.xor a1, a3
  .option norvc
  or    a7, s7, a6
  slli  s6, a1, 27
  .option rvc
  c.xor a5, a4
  .option norvc
  sub   a6, s6, s4
  mul   t3, t1, t2
  addi  t1, a5, -61
  .option rvc
  c.slli t2, 11
.Lshape5:
  .option norvc
  xori  t0, a1, -3
  .option rvc
  c.xor a3, a1
  .option norvc
  srli  s5, s4, 58
  xori  t1, s5, 51
  xori  t4, s7, -11
  or    t1, a6, t2
  sub   a1, s5, s2
  or    a1, a2, a7
  bnez  s0, block4_head
block4_out:
  mul   a5, a4, a7
  /* block 5 */
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   s4, s5, a4
  srli  a4, a3, 40
  mul   a6, t3, t4
  .option rvc
  c.li  a4, -31
  c.and a4, a5
  .globl block5_head
block5_head:
  c.add a7, t4
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  t3, t1, 7
  or    s5, a1, t1
  sub   t1, s5, t2
  srli  s5, s7, 16
  sub   s6, s6, a6
  add   s5, t1, a3
  or    a2, t4, a5
  mul   a3, a3, a3
  xor   t4, s4, s4
  sltu  a2, t2, a1
  sub   t3, s4, a1
  sub   t1, a3, a5
  or    s6, t0, t0
  srli  a0, s2, 52
  andi  a0, a0, 1
  .option rvc
  c.slli t3, 42
  c.xor a4, a2
  c.nop
  .option norvc
  srli  s5, a5, 30
  xor   t1, s4, a1
  or    t2, t4, a6
  sub   t0, t3, a7
  beqz  a0, .Lshape6
  .option rvc
  c.and a3, a5
  .option norvc
  or    s4, t0, s4
  addiw t1, a7, 29
  sltu  t2, t0, a2
  .option rvc
  c.xor a1, a3
  .option norvc
  slli  a7, t2, 48
  .option rvc
  c.xor a3, a1
.Lshape6:
  .option norvc
  add   t3, a5, a7
  .option rvc
  c.nop
  .option norvc
  bnez  s0, block5_head
block5_out:
  xor   a2, a7, a7
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.xor a3, a1
  .option norvc
  xori  t1, s4, 63
  .option rvc
  c.xor a4, a2
  .option norvc
  add   t1, a1, a3
  xori  a6, a7, -9
  addi  t0, a5, -57
  .globl block6_head
block6_head:
  .globl trap_site_2
trap_site_2:
  .option rvc
  c.and a1, a4
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 52
  andi  a0, a0, 1
  addi  t3, a6, -63
  addi  a5, a5, -15
  .option rvc
  c.beqz a0, .Lshape7
  .option norvc
  xori  a2, a3, -18
  xori  a5, a3, 14
  or    a2, a1, a1
  slli  a1, s7, 40
  srli  a7, s7, 17
  addiw s7, t0, -18
  xori  a5, a2, 7
  or    a1, s4, s6
.Lshape7:
  addi  s5, a4, -9
  .option rvc
  c.nop
  .option norvc
  mul   s4, a5, a7
  .option rvc
  c.mv  a2, s6
  .option norvc
  add   a3, s2, s7
  or    t2, a5, a5
  sub   a7, a5, a7
  .option rvc
  c.mv  a3, a5
  c.slli a7, 29
  c.li  t3, -24
  c.bnez s0, block6_head
block6_out:
  c.slli s5, 37
  /* block 7 */
  .option norvc
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   s4, a1, a4
  .option rvc
  c.slli a6, 19
  .option norvc
  sltu  t0, a2, a2
  srli  a3, t3, 4
  .globl block7_head
block7_head:
  .option rvc
  c.mv  a5, a6
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    t3, a6, t0
  srli  a0, s2, 35
  andi  a0, a0, 1
  xori  t3, s7, 61
  addiw s5, s7, 10
  beqz  a0, block7_out
  .option rvc
  c.li  t4, 31
  c.mv  a2, s7
  .option norvc
  xori  a1, s6, -4
  or    t4, a7, a4
  addiw s7, a3, -51
.Lshape8:
  xori  a4, a5, -64
  mul   t4, t3, a7
  .option rvc
  c.li  s4, -1
  c.slli t1, 57
  .option norvc
  bnez  s0, block7_head
block7_out:
  sltu  a7, s5, a6
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  t2, s4, 28
  addiw s5, a5, -31
  sltu  s4, t4, a2
  addi  t1, a4, -54
  sltu  s5, s5, s4
  .globl block8_head
block8_head:
  add   t1, t4, s7
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.mv  t1, a5
  .option norvc
  addi  a7, t0, -48
  add   t4, a7, a5
  .option rvc
  c.and a4, a2
  .option norvc
  srli  a0, s2, 33
  andi  a0, a0, 1
  .option rvc
  c.xor a1, a5
  .option norvc
  xor   a3, a5, t4
  .option rvc
  c.and a5, a1
  c.slli a3, 46
  .option norvc
  xori  a4, t1, -38
  srli  t2, a1, 39
  add   s7, a4, s4
  beqz  a0, .Lshape9
  .option rvc
  c.addi s5, 10
  .option norvc
  sub   a4, a3, s2
  mul   a4, a7, t0
  .option rvc
  c.slli s7, 5
  .option norvc
  add   t0, t4, s4
  sltu  s7, s2, t3
  add   t1, t1, s5
  .option rvc
  c.xor a3, a2
  .option norvc
  xori  s7, t1, -7
.Lshape9:
  xor   s4, s2, a3
  slli  t1, t0, 51
  .option rvc
  c.li  a4, 27
  .option norvc
  addiw a5, a2, 21
  xor   t3, s6, a2
  addi  a2, a7, 2
  .option rvc
  c.xor a3, a3
  .option norvc
  slli  t3, a5, 32
  xor   t2, t3, t3
  bnez  s0, block8_head
block8_out:
  srli  t0, t1, 37
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   a7, a3, s6
  xori  s4, t2, -51
  add   s4, s7, t4
  .globl block9_head
block9_head:
  .globl trap_site_3
trap_site_3:
  srli  t1, s2, 18
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    t0, s2, a1
  xori  t3, s4, 36
  add   a1, t4, t1
  addiw a1, a7, -13
  mul   s5, t3, a3
  .option rvc
  c.slli t1, 17
  c.xor a2, a5
  .option norvc
  add   s6, a5, t3
  srli  t1, a3, 13
  slli  a7, a3, 58
  sub   a5, s2, a3
  xor   t4, a3, a3
  xori  a3, s4, 29
  addi  a6, s5, 5
  sub   a5, a3, s6
  sltu  s6, s7, t0
  mul   a5, t4, s4
  xor   s6, t0, s2
  srli  a0, s2, 40
  andi  a0, a0, 1
  .option rvc
  c.li  s7, 5
  .option norvc
  srli  t1, t2, 15
  xor   t3, t0, t1
  addi  s4, a2, -28
  sub   s5, s4, a6
  sltu  a5, a1, t3
  .option rvc
  c.mv  t3, a6
  .option norvc
  beqz  a0, block9_out
  add   t0, t3, s2
  sub   s7, t4, t1
  .option rvc
  c.li  t0, -18
  .option norvc
  or    t1, t0, a6
  sub   t2, s2, a1
.Lshape10:
  xori  s7, a7, 42
  .option rvc
  c.addi a3, -7
  .option norvc
  addi  t3, a6, -3
  sltu  a3, t3, a1
  .option rvc
  c.xor a3, a4
  .option norvc
  slli  a1, t0, 38
  .option rvc
  c.li  s6, 3
  .option norvc
  bnez  s0, block9_head
block9_out:
  xor   a6, t0, s7
  /* pass loop */
  addi  s1, s1, -1
  sltu  a4, a1, a2
  .option rvc
  c.slli a5, 63
  c.add a5, s5
  .option norvc
  srli  t1, s5, 43
  .option rvc
  c.add t2, t3
  c.li  a5, -24
  .option norvc
  xor   s5, t1, t0
  .option rvc
  c.addi a6, -7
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
