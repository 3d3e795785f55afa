/* ============================================================================
 * rrun2.S
 * Restarts to blocks in lines of their own, written by restart_gen.py
 * ============================================================================ */

#include "common.h"

  /* Padding ahead of aligned lines must keep its size */
  .option norelax
  program_start

  li    s1, 130
  li    s2, 1794220179
  li    s3, 0x5851f42d4c957f2d
  j     pass_head

  .balign 64
  .globl stress_begin
stress_begin:
  .balign 64
  .space 46
  /* block 0, head */
  .globl pass_head
pass_head:
head_0:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 47
  andi  a0, a0, 1
  bnez  a0, alt_0
fall_0:
  .option rvc
  c.nop
  .option norvc
  slli  t0, a5, 45
  .option rvc
  c.nop
  .option norvc
  j     head_1
  .balign 64
  .space 28
  /* block 26, alt */
alt_26:
  sub   a4, a6, a3
  .option rvc
  c.xor a3, a3
  c.nop
  .option norvc
  j     head_27
  .balign 64
  .space 62
  /* block 17, alt */
alt_17:
  add   t3, t2, a6
  j     head_18
  .balign 64
  .space 60
  /* block 26, head */
head_26:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  bnez  a0, alt_26
fall_26:
  j     head_27
  .balign 64
  .space 28
  /* block 4, alt */
alt_4:
  j     head_5
  .balign 64
  .space 12
  /* block 7, alt */
alt_7:
  slli  a4, a1, 4
  xor   a6, a3, t3
  j     head_8
  .balign 64
  .space 30
  /* block 1, alt */
alt_1:
  j     head_2
  .balign 64
  .space 30
  /* block 3, head */
head_3:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 34
  andi  a0, a0, 1
  bnez  a0, alt_3
fall_3:
  j     head_4
  .balign 64
  .space 16
  /* block 10, head */
head_10:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 38
  andi  a0, a0, 1
  bnez  a0, alt_10
fall_10:
  j     head_11
  .balign 64
  .space 28
  /* block 16, alt */
alt_16:
  j     head_17
  .balign 64
  .space 30
  /* block 5, alt */
alt_5:
  srli  a1, a6, 14
  slli  a1, a5, 5
  .option rvc
  c.nop
  .option norvc
  j     head_6
  .balign 64
  .space 62
  /* block 15, alt */
alt_15:
  sub   a2, t3, a6
  j     head_16
  .balign 64
  .space 62
  /* block 13, head */
head_13:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 58
  andi  a0, a0, 1
  bnez  a0, alt_13
fall_13:
  addi  a6, a3, 2
  add   a7, t3, t4
  add   a3, t3, a5
  j     head_14
  .balign 64
  .space 30
  /* block 20, alt */
alt_20:
  j     head_21
  .balign 64
  .space 62
  /* block 15, head */
head_15:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 53
  andi  a0, a0, 1
  bnez  a0, alt_15
fall_15:
  j     head_16
  .balign 64
  .space 30
  /* block 4, head */
head_4:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 55
  andi  a0, a0, 1
  beqz  a0, alt_4
fall_4:
  j     head_5
  .balign 64
  .space 28
  /* block 2, head */
head_2:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 40
  andi  a0, a0, 1
  beqz  a0, alt_2
fall_2:
  slli  a5, t3, 35
  .globl trap_site_0
trap_site_0:
  xor   t1, a1, a1
  j     head_3
  .balign 64
  .space 62
  /* block 9, head */
head_9:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 38
  andi  a0, a0, 1
  bnez  a0, alt_9
fall_9:
  j     head_10
  .balign 64
  .space 30
  /* block 18, head */
head_18:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  bnez  a0, alt_18
fall_18:
  j     head_19
  .balign 64
  .space 30
  /* block 11, head */
head_11:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 39
  andi  a0, a0, 1
  bnez  a0, alt_11
fall_11:
  slli  t1, t3, 58
  .globl trap_site_1
trap_site_1:
  sub   a5, t1, a7
  j     head_12
  .balign 64
  .space 60
  /* block 10, alt */
alt_10:
  .option rvc
  c.nop
  .option norvc
  j     head_11
  .balign 64
  .space 28
  /* block 3, alt */
alt_3:
  .option rvc
  c.mv  a2, t3
  c.xor a5, a1
  c.xor a3, a3
  .option norvc
  j     head_4
  .balign 64
  .space 2
  /* block 12, head */
head_12:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 54
  andi  a0, a0, 1
  beqz  a0, alt_12
fall_12:
  j     head_13
  .balign 64
  .space 30
  /* block 22, alt */
alt_22:
  slli  t3, a1, 7
  .option rvc
  c.nop
  c.addi a1, -14
  .option norvc
  add   a5, t4, a4
  j     head_23
  .balign 64
  .space 30
  /* block 2, alt */
alt_2:
  j     head_3
  .balign 64
  .space 62
  /* block 25, head */
head_25:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 55
  andi  a0, a0, 1
  beqz  a0, alt_25
fall_25:
  j     head_26
  .balign 64
  .space 62
  /* block 24, head */
head_24:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  beqz  a0, alt_24
fall_24:
  j     head_25
  .balign 64
  .space 28
  /* block 6, head */
head_6:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 60
  andi  a0, a0, 1
  beqz  a0, alt_6
fall_6:
  .option rvc
  c.addi t2, 11
  .option norvc
  j     head_7
  .balign 64
  .space 60
  /* block 22, head */
head_22:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 34
  andi  a0, a0, 1
  beqz  a0, alt_22
fall_22:
  j     head_23
  .balign 64
  .space 30
  /* block 14, alt */
alt_14:
  srli  a5, t0, 61
  .option rvc
  c.xor a2, a2
  .option norvc
  slli  a5, t1, 10
  add   t2, a2, a6
  j     head_15
  .balign 64
  .space 28
  /* block 7, head */
head_7:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 37
  andi  a0, a0, 1
  beqz  a0, alt_7
fall_7:
  j     head_8
  .balign 64
  .space 30
  /* block 27, head */
head_27:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 42
  andi  a0, a0, 1
  beqz  a0, alt_27
fall_27:
  sub   a4, t4, t3
  .globl trap_site_2
trap_site_2:
  xor   a6, t0, t1
  j     pass_end
  .balign 64
  .space 30
  /* block 0, alt */
alt_0:
  j     head_1
  .balign 64
  .space 30
  /* block 23, head */
head_23:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 43
  andi  a0, a0, 1
  bnez  a0, alt_23
fall_23:
  sub   a3, t0, a4
  sub   a6, t2, a3
  j     head_24
  .balign 64
  .space 62
  /* block 8, alt */
alt_8:
  sub   t2, a7, a3
  slli  t0, a5, 32
  .option rvc
  c.nop
  c.xor a3, a1
  .option norvc
  j     head_9
  .balign 64
  .space 28
  /* block 19, alt */
alt_19:
  .option rvc
  c.nop
  c.xor a5, a4
  c.addi a1, -7
  .option norvc
  j     head_20
  .balign 64
  .space 60
  /* block 14, head */
head_14:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  beqz  a0, alt_14
fall_14:
  j     head_15
  .balign 64
  .space 48
  /* block 17, head */
head_17:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 50
  andi  a0, a0, 1
  bnez  a0, alt_17
fall_17:
  j     head_18
  .balign 64
  .space 62
  /* block 11, alt */
alt_11:
  srli  a3, a1, 55
  slli  t2, a3, 26
  .option rvc
  c.addi a6, -32
  c.addi t2, -1
  .option norvc
  j     head_12
  .balign 64
  .space 62
  /* block 16, head */
head_16:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 41
  andi  a0, a0, 1
  beqz  a0, alt_16
fall_16:
  j     head_17
  .balign 64
  .space 28
  /* block 12, alt */
alt_12:
  .option rvc
  c.nop
  .option norvc
  j     head_13
  .balign 64
  .space 30
  /* block 20, head */
head_20:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 38
  andi  a0, a0, 1
  beqz  a0, alt_20
fall_20:
  j     head_21
  .balign 64
  .space 60
  /* block 13, alt */
alt_13:
  j     head_14
  .balign 64
  .space 62
  /* block 27, alt */
alt_27:
  add   a1, a6, t1
  addi  a4, t3, 63
  .option rvc
  c.nop
  .option norvc
  addi  a5, a2, 16
  j     pass_end
  .balign 64
  .space 62
  /* block 21, alt */
alt_21:
  sub   a5, t3, a7
  j     head_22
  .balign 64
  .space 62
  /* block 18, alt */
alt_18:
  sub   a3, t1, a2
  xor   t0, t1, t1
  sub   a2, a2, a7
  j     head_19
  .balign 64
  .space 30
  /* block 1, head */
head_1:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 43
  andi  a0, a0, 1
  beqz  a0, alt_1
fall_1:
  slli  a2, a6, 46
  .globl trap_site_3
trap_site_3:
  slli  a3, t0, 37
  j     head_2
  .balign 64
  .space 30
  /* block 24, alt */
alt_24:
  xor   t0, t3, a5
  xor   a4, t0, t3
  .option rvc
  c.mv  a6, a3
  .option norvc
  j     head_25
  .balign 64
  .space 30
  /* block 6, alt */
alt_6:
  j     head_7
  .balign 64
  .space 62
  /* block 19, head */
head_19:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 58
  andi  a0, a0, 1
  beqz  a0, alt_19
fall_19:
  j     head_20
  .balign 64
  .space 60
  /* block 8, head */
head_8:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 45
  andi  a0, a0, 1
  beqz  a0, alt_8
fall_8:
  j     head_9
  .balign 64
  .space 62
  /* block 9, alt */
alt_9:
  j     head_10
  .balign 64
  .space 62
  /* block 21, head */
head_21:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 44
  andi  a0, a0, 1
  beqz  a0, alt_21
fall_21:
  add   a7, a3, a2
  j     head_22
  .balign 64
  .space 30
  /* block 25, alt */
alt_25:
  j     head_26
  .balign 64
  .space 30
  /* block 23, alt */
alt_23:
  slli  a4, t2, 36
  .option rvc
  c.mv  a6, a6
  .option norvc
  xor   t0, a2, a4
  addi  a3, a7, 0
  j     head_24
  .balign 64
  .space 62
  /* block 5, head */
head_5:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 39
  andi  a0, a0, 1
  bnez  a0, alt_5
fall_5:
  j     head_6
  .balign 64
  .globl pass_end
pass_end:
  addi  s1, s1, -1
  bnez  s1, pass_head
  .globl stress_end
stress_end:
  nop
  .option rvc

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
