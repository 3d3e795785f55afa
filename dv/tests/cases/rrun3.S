/* ============================================================================
 * rrun3.S
 * Restarts to blocks in lines of their own, written by restart_gen.py
 * ============================================================================ */

#include "common.h"

  /* Padding ahead of aligned lines must keep its size */
  .option norelax
  program_start

  li    s1, 180
  li    s2, 794472659
  li    s3, 0x5851f42d4c957f2d
  j     pass_head

  .balign 64
  .globl stress_begin
stress_begin:
  .balign 64
  .space 62
  /* block 0, head */
  .globl pass_head
pass_head:
head_0:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  bnez  a0, alt_0
fall_0:
  j     head_1
  .balign 64
  .space 62
  /* block 6, alt */
alt_6:
  addi  a7, t3, 43
  slli  t1, t2, 29
  .option rvc
  c.addi a5, 7
  c.mv  t4, a6
  .option norvc
  j     head_7
  .balign 64
  .space 60
  /* block 16, head */
head_16:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 53
  andi  a0, a0, 1
  bnez  a0, alt_16
fall_16:
  sub   a2, t0, t0
  xor   a2, a7, a1
  j     head_17
  .balign 64
  .space 62
  /* block 0, alt */
alt_0:
  srli  a2, a1, 5
  .option rvc
  c.xor a3, a5
  .option norvc
  add   a1, a5, a2
  xor   t1, a1, a7
  j     head_1
  .balign 64
  .space 28
  /* block 3, head */
head_3:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 41
  andi  a0, a0, 1
  bnez  a0, alt_3
fall_3:
  slli  a3, a7, 58
  .option rvc
  c.nop
  .option norvc
  j     head_4
  .balign 64
  .space 28
  /* block 1, alt */
alt_1:
  xor   t4, t4, a5
  addi  a5, t1, 22
  j     head_2
  .balign 64
  /* block 2, alt */
alt_2:
  j     head_3
  .balign 64
  .space 30
  /* block 4, head */
head_4:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 45
  andi  a0, a0, 1
  bnez  a0, alt_4
fall_4:
  sub   a1, t3, a6
  .globl trap_site_0
trap_site_0:
  sub   t0, a6, a6
  j     head_5
  .balign 64
  .space 60
  /* block 10, alt */
alt_10:
  j     head_11
  .balign 64
  .space 62
  /* block 5, head */
head_5:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 41
  andi  a0, a0, 1
  beqz  a0, alt_5
fall_5:
  j     head_6
  .balign 64
  .space 30
  /* block 5, alt */
alt_5:
  j     head_6
  .balign 64
  .space 40
  /* block 9, alt */
alt_9:
  j     head_10
  .balign 64
  .space 62
  /* block 9, head */
head_9:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 58
  andi  a0, a0, 1
  beqz  a0, alt_9
fall_9:
  j     head_10
  .balign 64
  .space 28
  /* block 4, alt */
alt_4:
  addi  a4, t3, -3
  j     head_5
  .balign 64
  .space 30
  /* block 13, alt */
alt_13:
  add   t3, t4, a2
  .option rvc
  c.mv  t0, a3
  .option norvc
  xor   t4, t3, t2
  j     head_14
  .balign 64
  .space 62
  /* block 12, alt */
alt_12:
  j     head_13
  .balign 64
  .space 30
  /* block 1, head */
head_1:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 49
  andi  a0, a0, 1
  bnez  a0, alt_1
fall_1:
  j     head_2
  .balign 64
  .space 22
  /* block 17, alt */
alt_17:
  j     head_18
  .balign 64
  .space 10
  /* block 12, head */
head_12:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 52
  andi  a0, a0, 1
  beqz  a0, alt_12
fall_12:
  srli  a7, a5, 34
  slli  a7, a5, 52
  xor   a7, a3, a1
  slli  t2, t1, 28
  j     head_13
  .balign 64
  .space 60
  /* block 16, alt */
alt_16:
  srli  a4, a2, 36
  add   a4, a1, t4
  j     head_17
  .balign 64
  .space 62
  /* block 17, head */
head_17:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  bnez  a0, alt_17
fall_17:
  sub   a1, t0, a2
  .globl trap_site_1
trap_site_1:
  addi  a3, t1, -3
  j     head_18
  .balign 64
  .space 28
  /* block 11, alt */
alt_11:
  j     head_12
  .balign 64
  .space 62
  /* block 3, alt */
alt_3:
  j     head_4
  .balign 64
  .space 60
  /* block 18, head */
head_18:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 58
  andi  a0, a0, 1
  bnez  a0, alt_18
fall_18:
  xor   a6, a4, a2
  .globl trap_site_2
trap_site_2:
  xor   t1, a2, a4
  j     head_19
  .balign 64
  .space 34
  /* block 10, head */
head_10:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 37
  andi  a0, a0, 1
  bnez  a0, alt_10
fall_10:
  addi  a5, a4, 44
  add   a6, a1, a3
  slli  a1, a2, 4
  j     head_11
  .balign 64
  .space 28
  /* block 15, alt */
alt_15:
  slli  a2, a6, 49
  xor   a6, a5, a6
  j     head_16
  .balign 64
  .space 30
  /* block 14, alt */
alt_14:
  j     head_15
  .balign 64
  .space 60
  /* block 14, head */
head_14:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 56
  andi  a0, a0, 1
  beqz  a0, alt_14
fall_14:
  sub   t0, t2, t1
  j     head_15
  .balign 64
  .space 60
  /* block 13, head */
head_13:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 58
  andi  a0, a0, 1
  bnez  a0, alt_13
fall_13:
  sub   t3, t0, a6
  slli  t4, a7, 2
  sub   t1, a5, t2
  j     head_14
  .balign 64
  .space 8
  /* block 8, alt */
alt_8:
  j     head_9
  .balign 64
  .space 30
  /* block 7, alt */
alt_7:
  srli  a6, a6, 33
  j     head_8
  .balign 64
  .space 60
  /* block 11, head */
head_11:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  beqz  a0, alt_11
fall_11:
  sub   a2, t2, a1
  add   a4, a7, t1
  j     head_12
  .balign 64
  .space 28
  /* block 6, head */
head_6:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  beqz  a0, alt_6
fall_6:
  j     head_7
  .balign 64
  .space 62
  /* block 7, head */
head_7:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 59
  andi  a0, a0, 1
  bnez  a0, alt_7
fall_7:
  sub   a1, a2, t0
  .globl trap_site_3
trap_site_3:
  srli  t4, a5, 38
  j     head_8
  .balign 64
  .space 30
  /* block 8, head */
head_8:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 57
  andi  a0, a0, 1
  bnez  a0, alt_8
fall_8:
  j     head_9
  .balign 64
  .space 28
  /* block 19, alt */
alt_19:
  j     pass_end
  .balign 64
  .space 40
  /* block 2, head */
head_2:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  bnez  a0, alt_2
fall_2:
  .option rvc
  c.mv  t0, t2
  .option norvc
  j     head_3
  .balign 64
  .space 62
  /* block 18, alt */
alt_18:
  j     head_19
  .balign 64
  .space 62
  /* block 15, head */
head_15:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 50
  andi  a0, a0, 1
  beqz  a0, alt_15
fall_15:
  xor   a7, t4, a7
  .option rvc
  c.nop
  c.mv  a3, a2
  .option norvc
  j     head_16
  .balign 64
  .space 60
  /* block 19, head */
head_19:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 48
  andi  a0, a0, 1
  beqz  a0, alt_19
fall_19:
  srli  a4, a3, 40
  j     pass_end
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
