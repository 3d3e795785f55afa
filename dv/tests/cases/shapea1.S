/* ============================================================================
 * shapea1.S
 * Random-shape loops of two address spaces, written by shape_gen.py
 * ============================================================================ */

#include "common.h"

#define CODE_VA   0x40000000
#define CODE_A    0x80010000
#define CODE_B    0x80011000
#define ROOT_A    0x80020000
#define LEVEL1_A  0x80021000
#define LEVEL0_A  0x80022000
#define ROOT_B    0x80023000
#define LEVEL1_B  0x80024000
#define LEVEL0_B  0x80025000
#define SATP_A    (SATP_SV39 | (1 << 44) | (ROOT_A >> 12))
#define SATP_B    (SATP_SV39 | (2 << 44) | (ROOT_B >> 12))

  program_start

  li    s10, 16
  li    s2, 529315984
  li    s8, SATP_A
  li    s9, SATP_B
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0

enter:
  csrw  satp, s8
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, CODE_VA
  csrw  mepc, t0
  mret

  /* ecall from S: swap the address spaces and enter again */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, failed
  mv    t0, s8
  mv    s8, s9
  mv    s9, t0
  addi  s10, s10, -1
  bnez  s10, enter
  program_exit
failed:
  j     failed

  .section .text.page0, "ax", @progbits
  .option push
  .option norvc
  li    s1, 6
  li    s3, 0x5851f42d4c957f2d
  j     a_pass_head
  .balign 64
  .globl a_pass_head
a_pass_head:
  /* block 0 */
  srli  s0, s2, 20
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  a5, s5, 11
  or    t1, t3, a7
  .option rvc
  c.add a5, a5
  .option norvc
  xor   a4, a3, a6
  .option rvc
  c.nop
  .globl a_block0_head
a_block0_head:
  .globl a_trap_site_0
a_trap_site_0:
  .option norvc
  xori  t1, a3, 44
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.add a3, t2
  .option norvc
  srli  t2, t2, 38
  addi  t0, a4, -9
  srli  a0, s2, 58
  andi  a0, a0, 1
  .option rvc
  c.beqz a0, .La_shape1
  .option norvc
  sltu  t3, a1, s4
  slli  s4, a4, 32
  srli  s4, t2, 49
  srli  t4, s2, 55
  sltu  s5, s6, s5
  or    s5, a3, t2
  xori  a1, s4, 19
  .option rvc
  c.mv  s7, a3
  .option norvc
  xori  t3, t0, 21
.La_shape1:
  srli  a5, s6, 26
  add   a6, s6, s5
  .option rvc
  c.mv  a7, t4
  .option norvc
  addiw t2, a1, -30
  mul   a5, a6, t0
  sltu  a3, t4, a5
  .option rvc
  c.addi s6, 11
  c.xor a3, a2
  c.add a7, s4
  .option norvc
  sltu  a2, s4, s5
  bnez  s0, a_block0_head
a_block0_out:
  sltu  a2, a2, a4
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli a7, 42
  .option norvc
  xori  a2, s6, -37
  .option rvc
  c.nop
  .option norvc
  or    a7, t0, s4
  or    a2, t4, s6
  mul   t3, s5, t1
  srli  s5, a3, 59
  .option rvc
  c.nop
  .globl a_block1_head
a_block1_head:
  .option norvc
  addi  s4, t3, 13
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  mul   a2, a3, a4
  .option rvc
  c.addi t4, 15
  c.addi t0, -7
  .option norvc
  add   a6, s5, s2
  xori  t3, s5, -38
  mul   a2, s5, s5
  .option rvc
  c.mv  a7, s4
  .option norvc
  srli  t3, s6, 60
  or    a2, a3, a1
  xori  a6, a1, 9
  mul   t3, s5, s2
  xori  t2, s4, 56
  xor   t3, t4, s4
  or    s6, t1, t1
  srli  s7, t0, 16
  xor   a6, a1, t4
  or    a7, a2, t4
  srli  a0, s2, 59
  andi  a0, a0, 1
  slli  a1, t4, 43
  add   a1, t4, t4
  addi  t2, s4, -24
  add   s6, a5, t0
  or    t1, t0, a2
  or    t1, s5, t3
  .option rvc
  c.and a5, a4
  c.beqz a0, .La_shape2
  .option norvc
  xori  s7, a7, 34
  or    a7, t2, t4
  .option rvc
  c.add t2, t1
  .option norvc
  or    a1, a2, a2
  addiw t0, t1, 60
  sub   a1, s6, s6
  mul   a5, s4, t4
  .option rvc
  c.addi s5, -4
  c.addi a5, -23
  c.addi t3, 25
.La_shape2:
  .option norvc
  add   t0, s7, s7
  addiw a5, a5, -37
  addi  t0, t3, 36
  xor   a4, a4, s5
  add   s7, s6, a5
  sub   a5, s4, t0
  sub   t2, t1, a2
  .option rvc
  c.xor a2, a4
  c.bnez s0, a_block1_head
a_block1_out:
  .option norvc
  sub   a5, a3, a2
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw a1, a1, -57
  mul   a5, s5, t4
  addi  s5, s5, -32
  slli  a7, s5, 49
  .globl a_block2_head
a_block2_head:
  add   t2, a6, a6
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  a3, t2, 21
  add   a5, a7, s6
  .option rvc
  c.mv  a3, s4
  .option norvc
  sub   a2, t1, s7
  xor   t0, a1, a1
  mul   t4, s2, t3
  addi  a2, t0, -39
  addi  a4, a6, 55
  xor   t1, a4, s4
  addi  a4, a4, 24
  sub   a6, a5, t3
  mul   t1, a6, a7
  or    t1, a3, s5
  sltu  a1, s6, s2
  addiw a5, s7, -49
  sub   a4, s7, s4
  slli  a6, t4, 13
  xor   t4, t2, s7
  sub   a1, s4, s7
  srli  a0, s2, 56
  andi  a0, a0, 1
  sub   s6, t1, s4
  sltu  t3, t1, t4
  add   a2, a2, a6
  add   a3, a2, a5
  slli  t4, t2, 51
  .option rvc
  c.addi s4, -4
  .option norvc
  sltu  s7, t1, a1
  beqz  a0, .La_shape3
  mul   t0, a6, s5
  sub   a1, s4, t3
  xor   s4, s4, t0
  srli  t1, a3, 57
  mul   s5, s5, a6
  xor   t4, s6, a2
  xori  a4, s6, 44
  addi  t4, s7, -1
  .option rvc
  c.and a1, a2
.La_shape3:
  .option norvc
  sub   t2, t2, t3
  addi  s4, t4, 30
  sub   a1, s4, s7
  xori  a7, a5, -30
  addiw t3, s6, -11
  or    a6, a3, a3
  .option rvc
  c.add a2, t0
  .option norvc
  bnez  s0, a_block2_head
a_block2_out:
  .option rvc
  c.slli s7, 54
  /* block 3 */
  .option norvc
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli s6, 62
  c.li  t3, 6
  c.xor a2, a3
  .option norvc
  srli  t4, a6, 7
  .option rvc
  c.and a4, a5
  .option norvc
  sub   a4, a2, a2
  xori  a6, s2, 15
  .globl a_block3_head
a_block3_head:
  .globl a_trap_site_1
a_trap_site_1:
  mul   t4, t4, s2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  s6, t3, 52
  srli  a0, s2, 56
  andi  a0, a0, 1
  .option rvc
  c.addi a5, 12
  .option norvc
  beqz  a0, a_block3_out
  slli  a3, s4, 38
  addiw a7, s6, 56
  sub   a2, s6, s6
  .option rvc
  c.xor a2, a3
  c.add a1, a1
.La_shape4:
  c.add s7, s5
  c.and a4, a4
  .option norvc
  xor   t2, s7, t0
  .option rvc
  c.li  t2, -6
  .option norvc
  addi  a4, s4, -20
  bnez  s0, a_block3_head
a_block3_out:
  addiw s4, s5, -11
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.add a2, a2
  .option norvc
  srli  a5, a3, 8
  sub   s7, a5, a7
  .option rvc
  c.xor a3, a5
  .globl a_block4_head
a_block4_head:
  .option norvc
  mul   a5, s5, a6
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 47
  andi  a0, a0, 1
  sub   t4, t1, s2
  .option rvc
  c.addi a2, -30
  c.mv  s4, t2
  .option norvc
  beqz  a0, a_block4_out
  .option rvc
  c.slli s7, 15
  .option norvc
  addi  t3, a2, 41
  .option rvc
  c.addi a5, -11
  .option norvc
  addiw a2, s4, 25
  slli  t1, s7, 48
.La_shape5:
  addi  a4, s6, 13
  xor   a4, s7, a1
  .option rvc
  c.addi t1, -28
  .option norvc
  bnez  s0, a_block4_head
a_block4_out:
  .option rvc
  c.and a4, a2
  /* block 5 */
  .option norvc
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  add   a3, s4, t4
  .option rvc
  c.addi a1, -19
  .option norvc
  or    t4, a5, a7
  srli  a7, s4, 23
  .option rvc
  c.mv  s5, t4
  .globl a_block5_head
a_block5_head:
  .option norvc
  xor   s7, a4, a4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi t0, 6
  .option norvc
  srli  a2, s6, 24
  or    s4, s4, a7
  srli  a0, s2, 58
  andi  a0, a0, 1
  .option rvc
  c.add a6, t1
  .option norvc
  beqz  a0, a_block5_out
  .option rvc
  c.add s4, a4
  c.xor a5, a5
  .option norvc
  add   a4, s7, t1
  .option rvc
  c.add a5, t2
  .option norvc
  xori  t3, t1, -18
.La_shape6:
  addiw a4, a7, 32
  .option rvc
  c.nop
  .option norvc
  xor   a4, t0, a4
  .option rvc
  c.addi a1, -29
  .option norvc
  bnez  s0, a_block5_head
a_block5_out:
  add   a3, a7, s5
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  or    s4, t1, a2
  addiw s5, a7, 43
  .option rvc
  c.li  a6, 7
  c.addi t2, 13
  .option norvc
  srli  a2, a6, 54
  add   a6, s2, t2
  .option rvc
  c.addi t1, 11
  c.li  a5, 19
  .globl a_block6_head
a_block6_head:
  .globl a_trap_site_2
a_trap_site_2:
  c.slli a2, 44
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 60
  andi  a0, a0, 1
  beqz  a0, .La_shape7
  add   a5, a1, s5
  .option rvc
  c.and a4, a5
  .option norvc
  addi  a4, a3, -63
  sub   a1, a3, a1
  add   t2, a5, s4
  sltu  a5, a4, a4
  .option rvc
  c.mv  t3, t3
  .option norvc
  mul   a1, s7, t1
  .option rvc
  c.add a3, a3
.La_shape7:
  .option norvc
  srli  s4, s7, 40
  .option rvc
  c.li  a1, -23
  .option norvc
  srli  a6, s2, 35
  srli  a2, t2, 52
  .option rvc
  c.mv  s5, t2
  c.bnez s0, a_block6_head
a_block6_out:
  c.add a2, s7
  /* block 7 */
  .option norvc
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   a7, t0, a3
  mul   s6, a2, s2
  xori  a1, t0, 53
  slli  t0, a5, 13
  .option rvc
  c.slli t4, 26
  c.slli t0, 58
  c.mv  t1, t1
  .option norvc
  add   s4, a7, t4
  sltu  a1, a2, s5
  .globl a_block7_head
a_block7_head:
  or    a7, a4, a4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addi  a2, a2, 40
  sltu  a4, a7, t3
  sub   s6, a3, s7
  srli  a0, s2, 37
  andi  a0, a0, 1
  addi  a5, a7, 24
  addiw t3, a1, 54
  slli  a5, t3, 49
  xor   a3, t4, s2
  .option rvc
  c.add a2, s4
  c.slli a2, 63
  c.li  s7, -11
  .option norvc
  addiw s5, a5, 18
  srli  t2, a4, 63
  .option rvc
  c.beqz a0, .La_shape8
  c.li  a3, 28
  .option norvc
  srli  a2, s2, 43
  .option rvc
  c.li  a2, -25
  .option norvc
  xori  a1, s7, 44
  xor   s5, s5, t0
  srli  s6, s4, 45
  .option rvc
  c.addi s7, 28
  .option norvc
  or    s4, s6, a5
  .option rvc
  c.li  t0, 4
  .option norvc
  addiw t3, t1, -16
  .option rvc
  c.addi a1, 31
.La_shape8:
  c.xor a4, a1
  .option norvc
  srli  t4, s5, 33
  sltu  t3, t0, t2
  slli  a6, t2, 6
  .option rvc
  c.addi a7, 10
  .option norvc
  sltu  t0, s6, t1
  add   s4, s7, a6
  xori  t4, a6, -35
  .option rvc
  c.xor a2, a1
  c.bnez s0, a_block7_head
a_block7_out:
  .option norvc
  slli  a5, t3, 53
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.nop
  c.xor a1, a1
  .option norvc
  addi  t0, s5, 24
  sub   a1, a5, a4
  .option rvc
  c.slli a7, 45
  c.li  s6, 8
  .globl a_block8_head
a_block8_head:
  .option norvc
  addi  a3, t3, 50
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  addiw a5, a1, 46
  .option rvc
  c.xor a4, a4
  .option norvc
  xor   t2, s2, s2
  mul   t2, s5, a6
  sltu  a2, s6, t2
  mul   a7, s5, a7
  slli  a3, a6, 40
  xor   s6, s5, a2
  mul   a1, s2, a4
  addi  s6, t4, -2
  xor   s4, a5, a7
  addiw a2, t2, -39
  add   t3, s4, t2
  xori  a1, a3, 14
  sltu  s6, s2, s7
  sltu  s4, t0, a1
  sub   s6, t4, s4
  addi  a4, t3, -9
  addiw t1, a5, 23
  addiw t4, s6, -35
  addiw a3, t2, 11
  add   s7, t2, s4
  srli  a0, s2, 51
  andi  a0, a0, 1
  or    a3, s4, a5
  .option rvc
  c.add s6, s6
  .option norvc
  sub   a6, a6, t0
  slli  s5, s4, 29
  addi  a7, a3, 8
  .option rvc
  c.xor a4, a5
  c.beqz a0, .La_shape9
  .option norvc
  sltu  t2, t3, t2
  or    s4, t3, t3
  or    t4, s6, t2
  .option rvc
  c.mv  a5, a5
  .option norvc
  sub   s6, a3, s5
  .option rvc
  c.slli a2, 50
  .option norvc
  slli  t3, a6, 61
  .option rvc
  c.addi a2, 7
  c.nop
  c.add s6, a7
.La_shape9:
  .option norvc
  srli  a5, s5, 12
  xori  t1, t3, -53
  srli  a2, s2, 0
  .option rvc
  c.mv  t4, s6
  .option norvc
  mul   t4, t1, a7
  slli  t1, s5, 6
  .option rvc
  c.mv  a5, a1
  .option norvc
  add   s5, a3, t0
  .option rvc
  c.li  s4, 3
  c.bnez s0, a_block8_head
a_block8_out:
  .option norvc
  slli  a4, s4, 34
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  srli  t4, a7, 36
  xori  t1, s4, 26
  .option rvc
  c.li  s4, 3
  c.nop
  .option norvc
  addi  t0, t0, -21
  .option rvc
  c.slli a7, 10
  .globl a_block9_head
a_block9_head:
  .globl a_trap_site_3
a_trap_site_3:
  .option norvc
  addiw s5, a4, 36
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xori  a7, t0, -29
  mul   a6, a1, a5
  sub   a1, a2, a3
  xor   t0, a3, a6
  srli  s7, s2, 16
  or    t1, a6, a6
  sltu  a6, t2, a3
  xori  s6, t1, 2
  xori  a2, a7, 32
  srli  a0, s2, 34
  andi  a0, a0, 1
  addiw s6, t0, -51
  add   a1, t1, a2
  addiw t2, t1, 41
  addiw a3, a4, 44
  sltu  t4, t4, a5
  sltu  s7, a3, t4
  xori  t0, t3, 17
  .option rvc
  c.mv  s6, s7
  .option norvc
  beqz  a0, a_block9_out
  addiw a3, a3, 12
  addiw a7, a5, -37
.La_shape10:
  add   a4, a3, s7
  sltu  t1, t2, a3
  .option rvc
  c.addi a1, -16
  c.xor a3, a4
  c.xor a2, a3
  .option norvc
  bnez  s0, a_block9_head
a_block9_out:
  .option rvc
  c.nop
  /* pass loop */
  .option norvc
  addi  s1, s1, -1
  addiw s7, t3, 8
  addiw s5, s2, -5
  sltu  t4, a3, t3
  xori  s5, s7, -44
  .option rvc
  c.li  t3, 26
  .option norvc
  sltu  t4, a7, t2
  .option rvc
  c.add s5, t4
  .option norvc
  mul   s6, a1, a1
  .option rvc
  c.mv  s7, a2
  .option norvc
  bnez  s1, a_pass_head
  ecall
  .option pop

  .section .text.page1, "ax", @progbits
  .option push
  .option norvc
  li    s1, 6
  li    s3, 0x5851f42d4c957f2d
  j     b_pass_head
  .balign 64
  .globl b_pass_head
b_pass_head:
  /* block 0 */
  srli  s0, s2, 20
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   s6, t3, t1
  xor   s6, t1, t1
  .option rvc
  c.addi a5, 31
  .option norvc
  xor   a3, t3, a3
  .globl b_block0_head
b_block0_head:
  .globl b_trap_site_0
b_trap_site_0:
  addi  s6, t3, -24
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi t2, -8
  c.slli t1, 41
  .option norvc
  addi  t4, t3, -28
  .option rvc
  c.add a4, t4
  c.li  a5, 27
  .option norvc
  addi  s7, t0, -4
  xor   t3, t4, s6
  .option rvc
  c.nop
  .option norvc
  addi  t4, s7, -7
  add   s7, a6, a6
  srli  t1, t4, 43
  srli  t3, t4, 53
  xori  t1, a2, -34
  addiw t0, t3, -60
  addiw s7, a4, 58
  srli  a2, a6, 51
  xori  a2, a5, -64
  add   s4, t1, a7
  xor   t0, a6, t3
  sltu  a3, t3, a5
  srli  t1, a2, 17
  or    s7, a7, t4
  xori  t3, a3, -41
  sltu  s5, s6, s5
  xori  t3, a3, 18
  xor   t3, t4, s4
  srli  a0, s2, 37
  andi  a0, a0, 1
  .option rvc
  c.and a1, a4
  .option norvc
  slli  s5, t1, 7
  .option rvc
  c.mv  a5, a7
  .option norvc
  slli  t4, s6, 25
  .option rvc
  c.li  a5, -12
  .option norvc
  beqz  a0, b_block0_out
  sltu  t3, s4, a6
  sub   a3, a6, t4
  mul   a3, t2, a4
.Lb_shape1:
  xor   t4, a2, t1
  .option rvc
  c.li  a4, -13
  .option norvc
  sltu  a2, a7, t4
  .option rvc
  c.add s7, t4
  c.and a5, a5
  .option norvc
  bnez  s0, b_block0_head
b_block0_out:
  sltu  s4, t4, t2
  /* block 1 */
  srli  s0, s2, 27
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   t2, s2, t4
  or    t0, s2, t2
  add   a5, a4, a5
  sub   s7, a5, a1
  .globl b_block1_head
b_block1_head:
  .option rvc
  c.addi a5, 9
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.addi t1, -17
  .option norvc
  mul   s4, t4, s4
  .option rvc
  c.addi a3, 28
  .option norvc
  srli  a0, s2, 36
  andi  a0, a0, 1
  .option rvc
  c.beqz a0, b_block1_out
  .option norvc
  add   s5, t4, a7
  xori  s4, t2, 58
  srli  a4, s6, 62
  xor   s7, a6, t2
  .option rvc
  c.li  a6, 20
.Lb_shape2:
  .option norvc
  sltu  t3, a3, t1
  .option rvc
  c.slli s4, 37
  .option norvc
  addiw t0, t4, -51
  bnez  s0, b_block1_head
b_block1_out:
  addi  s5, t1, 44
  /* block 2 */
  srli  s0, s2, 34
  andi  s0, s0, 3
  addi  s0, s0, 1
  xor   a6, a6, a7
  addiw a5, s5, -43
  mul   s5, s5, a2
  sltu  a3, a7, a5
  add   a6, t3, a2
  .globl b_block2_head
b_block2_head:
  or    a7, a4, a3
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  or    a4, a4, s4
  addi  a4, t0, -51
  slli  a1, t0, 34
  mul   t4, s6, a2
  addi  a3, t1, 27
  addi  s7, t3, -7
  or    a7, a3, s4
  xor   a5, s6, s2
  slli  s7, s7, 50
  xor   a2, s5, a5
  slli  t1, a7, 41
  mul   s4, t1, a2
  or    a3, t3, s4
  sub   t2, t3, a2
  srli  a0, s2, 45
  andi  a0, a0, 1
  sltu  t2, t0, a2
  .option rvc
  c.slli a1, 26
  c.nop
  c.slli a5, 62
  c.slli a3, 49
  .option norvc
  or    t2, s4, a3
  or    t0, s7, t2
  sub   s7, t0, s2
  beqz  a0, b_block2_out
  or    a1, t1, t1
  or    s4, s6, s6
  slli  a7, a1, 41
.Lb_shape3:
  sltu  t0, a6, t1
  .option rvc
  c.add s7, a1
  c.bnez s0, b_block2_head
b_block2_out:
  .option norvc
  or    a7, t2, a6
  /* block 3 */
  srli  s0, s2, 41
  andi  s0, s0, 3
  addi  s0, s0, 1
  .globl b_block3_head
b_block3_head:
  .globl b_trap_site_1
b_trap_site_1:
  .option rvc
  c.mv  t4, t3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 60
  andi  a0, a0, 1
  .option rvc
  c.xor a4, a2
  .option norvc
  xor   a4, t1, a7
  addi  s5, t1, -60
  sltu  a1, t0, t2
  addi  s5, s6, -24
  mul   a3, a1, t4
  .option rvc
  c.mv  t4, s6
  c.beqz a0, .Lb_shape4
  .option norvc
  slli  a4, a5, 52
  xor   t3, a3, t2
  addi  t0, s2, 4
  sub   t2, a6, t2
  .option rvc
  c.add a2, a6
  .option norvc
  add   t3, s7, a7
  sltu  a6, a5, a5
  xori  a1, s2, -37
  .option rvc
  c.xor a5, a2
  .option norvc
  or    t0, t3, s5
  .option rvc
  c.li  a3, -5
.Lb_shape4:
  .option norvc
  or    t2, t2, s7
  .option rvc
  c.addi a5, -2
  .option norvc
  srli  t4, t2, 8
  sltu  a3, s5, a7
  addiw s6, t0, 10
  addi  s5, t0, -36
  .option rvc
  c.xor a3, a4
  c.li  t4, 1
  c.bnez s0, b_block3_head
b_block3_out:
  .option norvc
  addiw t2, t3, 3
  /* block 4 */
  srli  s0, s2, 48
  andi  s0, s0, 3
  addi  s0, s0, 1
  slli  a7, s4, 46
  .option rvc
  c.add s7, s6
  .option norvc
  add   a1, t1, t3
  mul   a3, a3, t2
  addiw s6, s5, -6
  .globl b_block4_head
b_block4_head:
  or    t0, t2, s4
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  srli  a0, s2, 38
  andi  a0, a0, 1
  xor   a6, t2, t3
  .option rvc
  c.mv  t0, a5
  .option norvc
  beqz  a0, .Lb_shape5
  .option rvc
  c.and a5, a2
  .option norvc
  addiw a5, t2, 32
  .option rvc
  c.and a2, a2
  .option norvc
  or    s7, t2, a3
  addi  a6, a3, 10
  or    a7, a2, s2
  addiw t4, s2, -46
  mul   s6, t2, a5
  sub   a4, t0, a4
.Lb_shape5:
  addiw t1, s4, 62
  .option rvc
  c.nop
  .option norvc
  sub   t1, s5, a6
  .option rvc
  c.addi a2, -14
  .option norvc
  addi  a5, s5, 13
  xor   t4, s4, s4
  sub   a5, t3, a3
  .option rvc
  c.li  a1, -12
  c.slli a7, 3
  c.bnez s0, b_block4_head
b_block4_out:
  c.li  a1, 3
  /* block 5 */
  .option norvc
  srli  s0, s2, 55
  andi  s0, s0, 3
  addi  s0, s0, 1
  sltu  a4, a3, s6
  addiw t3, t2, 61
  .option rvc
  c.mv  a5, s7
  .option norvc
  slli  a1, a5, 56
  .option rvc
  c.mv  a3, s7
  .globl b_block5_head
b_block5_head:
  c.nop
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  xor   a3, s6, t2
  slli  s5, s4, 3
  xor   t0, a7, t2
  srli  t4, s6, 29
  addi  t0, a4, 11
  xor   a6, t4, a7
  sltu  a1, s6, t2
  .option rvc
  c.slli a3, 58
  .option norvc
  add   t0, s7, t0
  addiw t3, a1, 52
  xor   s5, s5, s2
  sub   a5, t4, a7
  add   s5, a3, a2
  sltu  a2, t4, t0
  addi  a4, t4, 11
  add   a2, t1, t2
  sub   s7, s6, a1
  xor   t0, a2, a5
  mul   a6, t2, t4
  sub   t3, s5, a4
  srli  a0, s2, 35
  andi  a0, a0, 1
  srli  a6, a6, 39
  add   a1, s4, a2
  srli  s4, t0, 53
  addi  t3, s4, -47
  xori  a1, s7, -37
  slli  s5, t3, 30
  .option rvc
  c.add t3, t3
  .option norvc
  add   a2, a2, s5
  .option rvc
  c.beqz a0, .Lb_shape6
  .option norvc
  or    t1, s7, a4
  slli  a3, t3, 44
  addi  s4, s4, 29
  .option rvc
  c.addi s5, -3
  .option norvc
  sub   a2, s7, t0
  addi  a2, a6, 26
  slli  t3, t1, 17
  slli  t4, t1, 46
.Lb_shape6:
  add   t2, t4, t4
  .option rvc
  c.mv  a1, t1
  .option norvc
  sltu  a3, t3, a3
  mul   s4, t0, a7
  add   s7, s4, a4
  or    a1, a3, s7
  xori  s4, s2, 1
  sub   a2, s6, t3
  .option rvc
  c.bnez s0, b_block5_head
b_block5_out:
  .option norvc
  add   a1, s7, a4
  /* block 6 */
  srli  s0, s2, 26
  andi  s0, s0, 3
  addi  s0, s0, 1
  .option rvc
  c.slli a5, 38
  .option norvc
  add   s7, a5, s4
  addiw t2, a7, -22
  .option rvc
  c.mv  a3, a3
  .option norvc
  sub   s6, a6, t4
  slli  t2, s6, 23
  .globl b_block6_head
b_block6_head:
  .globl b_trap_site_2
b_trap_site_2:
  addiw s7, s5, 23
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  sltu  a1, t3, s4
  slli  a5, a4, 50
  slli  s6, t1, 13
  addi  t4, a2, 4
  .option rvc
  c.mv  s7, a7
  c.slli t4, 8
  .option norvc
  addiw a1, t3, -9
  srli  t4, t3, 55
  addiw t4, t4, -46
  addiw a3, a5, 61
  srli  a3, a5, 30
  addi  a2, s6, 5
  srli  a5, a5, 46
  add   a2, a6, s5
  xor   t1, t2, a2
  xori  s6, s4, 53
  or    t1, s7, a2
  sltu  a5, s6, a5
  add   t2, s6, a7
  slli  t2, s4, 52
  sub   a1, s4, t4
  addi  s4, a2, 24
  srli  a0, s2, 53
  andi  a0, a0, 1
  .option rvc
  c.and a2, a5
  .option norvc
  beqz  a0, .Lb_shape7
  addi  t0, a4, -18
  addiw s6, t2, -2
  or    t1, a2, s5
  .option rvc
  c.and a2, a5
.Lb_shape7:
  .option norvc
  or    t2, t1, t1
  srli  s4, t2, 21
  .option rvc
  c.addi a4, 16
  .option norvc
  mul   a4, a4, a7
  add   a4, a1, s7
  sub   a1, a3, s2
  mul   a5, s5, s4
  .option rvc
  c.nop
  .option norvc
  bnez  s0, b_block6_head
b_block6_out:
  sltu  s4, s6, a1
  /* block 7 */
  srli  s0, s2, 33
  andi  s0, s0, 3
  addi  s0, s0, 1
  addiw s5, a6, 35
  xori  a2, a4, -63
  .option rvc
  c.xor a1, a2
  .option norvc
  addiw s4, t3, -2
  .globl b_block7_head
b_block7_head:
  .option rvc
  c.li  a7, -20
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  c.and a2, a5
  .option norvc
  srli  a0, s2, 54
  andi  a0, a0, 1
  srli  t1, s6, 4
  xori  a1, s6, 26
  .option rvc
  c.beqz a0, .Lb_shape8
  c.add s6, a4
  .option norvc
  slli  t0, a2, 12
  mul   t0, s6, s2
  xor   a3, s4, t0
  mul   t4, a1, t2
  or    t4, s6, a6
  mul   a5, t3, s4
  add   a1, a2, t2
  .option rvc
  c.add a2, a6
  c.addi a5, -8
  c.slli s4, 48
.Lb_shape8:
  .option norvc
  srli  a4, s2, 18
  xor   s7, a3, a5
  or    a6, s4, t0
  add   a6, a1, s6
  xor   a1, a4, a2
  addiw t3, t3, -9
  bnez  s0, b_block7_head
b_block7_out:
  srli  s7, s2, 6
  /* block 8 */
  srli  s0, s2, 40
  andi  s0, s0, 3
  addi  s0, s0, 1
  xori  a3, a5, -3
  .option rvc
  c.li  a2, 29
  c.mv  s5, a1
  .option norvc
  mul   t2, a4, a1
  xori  a7, a4, -9
  .globl b_block8_head
b_block8_head:
  .option rvc
  c.add a3, a3
  .option norvc
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  add   s5, a5, s4
  srli  a3, t2, 31
  srli  a0, s2, 33
  andi  a0, a0, 1
  beqz  a0, b_block8_out
  slli  t2, a1, 9
  add   s5, a6, a2
  xori  s7, t1, -55
  .option rvc
  c.add t4, t2
  .option norvc
  srli  t0, t3, 35
.Lb_shape9:
  sub   t2, t1, a2
  addi  a6, s7, 11
  sltu  a2, s6, s6
  bnez  s0, b_block8_head
b_block8_out:
  slli  t4, a5, 12
  /* block 9 */
  srli  s0, s2, 47
  andi  s0, s0, 3
  addi  s0, s0, 1
  mul   a6, a7, a5
  slli  s6, a5, 21
  or    s5, s2, t3
  xor   a1, s6, a4
  .option rvc
  c.and a3, a3
  c.mv  s6, t4
  .globl b_block9_head
b_block9_head:
  .globl b_trap_site_3
b_trap_site_3:
  .option norvc
  mul   a3, t4, a2
  mul   s2, s2, s3
  addi  s2, s2, 1
  .option rvc
  c.addi s0, -1
  .option norvc
  slli  t3, a2, 21
  addiw t0, a7, 32
  add   t0, t0, t2
  .option rvc
  c.li  t1, 17
  .option norvc
  sltu  t0, t4, a2
  srli  t1, a5, 1
  xori  t3, a7, 60
  xor   a1, a6, t4
  xor   a7, a7, t3
  xor   s5, t0, s6
  mul   a4, a4, a7
  sltu  a1, s7, t0
  mul   a7, a6, a3
  sub   t0, a1, t0
  add   a6, a3, s5
  srli  a0, s2, 55
  andi  a0, a0, 1
  sltu  t2, a2, a5
  .option rvc
  c.nop
  c.add a7, a3
  c.beqz a0, b_block9_out
  .option norvc
  srli  s5, t1, 18
  .option rvc
  c.xor a4, a3
.Lb_shape10:
  .option norvc
  sub   a1, s4, a5
  add   t0, a5, s7
  mul   s7, s4, t1
  xor   a3, s7, t4
  slli  t3, a6, 3
  addiw t2, t4, -17
  bnez  s0, b_block9_head
b_block9_out:
  sub   s7, s5, s5
  /* pass loop */
  addi  s1, s1, -1
  xori  a5, a7, 22
  or    a5, a1, t3
  .option rvc
  c.addi t1, 11
  .option norvc
  xor   a6, t4, s7
  slli  s7, t2, 33
  .option rvc
  c.add s4, a5
  .option norvc
  bnez  s1, b_pass_head
  ecall
  .option pop

  .section .pagetable, "aw", @progbits
  .balign 4096
  .dword 0
  .dword PTE_TABLE(LEVEL1_A)
  .space 4096 - 16
  .dword PTE_TABLE(LEVEL0_A)
  .space 4096 - 8
  .dword PTE_CODE(CODE_A)
  .space 4096 - 8
  .dword 0
  .dword PTE_TABLE(LEVEL1_B)
  .space 4096 - 16
  .dword PTE_TABLE(LEVEL0_B)
  .space 4096 - 8
  .dword PTE_CODE(CODE_B)
  .space 4096 - 8

  program_data
