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
  .globl trap_site_0
trap_site_0:
  sub   a1, t3, a6
  j     head_5
  .balign 64
  .space 62
  /* block 10, alt */
alt_10:
  sub   a6, t2, a5
  add   a1, t3, a6
  srli  t0, a5, 40
  addi  a3, a6, 3
  j     head_11
  .balign 64
  .space 38
  /* block 5, head */
head_5:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 45
  andi  a0, a0, 1
  bnez  a0, alt_5
fall_5:
  j     head_6
  .balign 64
  .space 62
  /* block 5, alt */
alt_5:
  xor   t3, a5, a6
  .option rvc
  c.addi a2, 7
  .option norvc
  j     head_6
  .balign 64
  .space 62
  /* block 9, alt */
alt_9:
  xor   a4, t0, a2
  .option rvc
  c.mv  t2, t0
  .option norvc
  srli  a2, a1, 24
  j     head_10
  .balign 64
  .space 40
  /* block 9, head */
head_9:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 59
  andi  a0, a0, 1
  bnez  a0, alt_9
fall_9:
  .option rvc
  c.addi t2, -10
  .option norvc
  srli  a7, a5, 34
  j     head_10
  .balign 64
  .space 62
  /* block 4, alt */
alt_4:
  srli  a5, a7, 52
  j     head_5
  .balign 64
  .space 30
  /* block 13, alt */
alt_13:
  j     head_14
  .balign 64
  .space 60
  /* block 12, alt */
alt_12:
  add   t4, a4, t4
  srli  t3, t4, 36
  srli  a4, a2, 36
  j     head_13
  .balign 64
  .space 14
  /* block 1, head */
head_1:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 40
  andi  a0, a0, 1
  bnez  a0, alt_1
fall_1:
  j     head_2
  .balign 64
  .space 62
  /* block 17, alt */
alt_17:
  sub   a1, t0, a2
  add   a4, t3, t1
  j     head_18
  .balign 64
  .space 30
  /* block 12, head */
head_12:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 52
  andi  a0, a0, 1
  bnez  a0, alt_12
fall_12:
  j     head_13
  .balign 64
  .space 32
  /* block 16, alt */
alt_16:
  j     head_17
  .balign 64
  .space 30
  /* block 17, head */
head_17:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 39
  andi  a0, a0, 1
  bnez  a0, alt_17
fall_17:
  .globl trap_site_1
trap_site_1:
  xor   t1, a2, a4
  j     head_18
  .balign 64
  .space 34
  /* block 11, alt */
alt_11:
  j     head_12
  .balign 64
  .space 62
  /* block 3, alt */
alt_3:
  addi  a7, a1, -1
  .option rvc
  c.nop
  .option norvc
  xor   a1, a1, a1
  j     head_4
  .balign 64
  .space 30
  /* block 18, head */
head_18:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 35
  andi  a0, a0, 1
  beqz  a0, alt_18
fall_18:
  .globl trap_site_2
trap_site_2:
  add   a1, t4, t1
  j     head_19
  .balign 64
  .space 62
  /* block 10, head */
head_10:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 38
  andi  a0, a0, 1
  beqz  a0, alt_10
fall_10:
  j     head_11
  .balign 64
  .space 60
  /* block 15, alt */
alt_15:
  j     head_16
  .balign 64
  .space 62
  /* block 14, alt */
alt_14:
  j     head_15
  .balign 64
  .space 62
  /* block 14, head */
head_14:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  bnez  a0, alt_14
fall_14:
  .option rvc
  c.mv  a1, a6
  .option norvc
  slli  t3, t1, 5
  .option rvc
  c.nop
  .option norvc
  j     head_15
  .balign 64
  .space 60
  /* block 13, head */
head_13:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 48
  andi  a0, a0, 1
  beqz  a0, alt_13
fall_13:
  j     head_14
  .balign 64
  .space 62
  /* block 8, alt */
alt_8:
  j     head_9
  .balign 64
  .space 28
  /* block 7, alt */
alt_7:
  j     head_8
  .balign 64
  .space 8
  /* block 11, head */
head_11:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 46
  andi  a0, a0, 1
  bnez  a0, alt_11
fall_11:
  j     head_12
  .balign 64
  .space 62
  /* block 6, head */
head_6:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 44
  andi  a0, a0, 1
  beqz  a0, alt_6
fall_6:
  j     head_7
  .balign 64
  .space 14
  /* block 7, head */
head_7:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 56
  andi  a0, a0, 1
  beqz  a0, alt_7
fall_7:
  .globl trap_site_3
trap_site_3:
  sub   t3, a2, a6
  j     head_8
  .balign 64
  .space 12
  /* block 8, head */
head_8:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  bnez  a0, alt_8
fall_8:
  .option rvc
  c.addi t1, -27
  .option norvc
  j     head_9
  .balign 64
  .space 60
  /* block 19, alt */
alt_19:
  .option rvc
  c.xor a1, a1
  .option norvc
  j     pass_end
  .balign 64
  .space 60
  /* block 2, head */
head_2:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 55
  andi  a0, a0, 1
  beqz  a0, alt_2
fall_2:
  j     head_3
  .balign 64
  .space 4
  /* block 18, alt */
alt_18:
  srli  t4, a2, 7
  j     head_19
  .balign 64
  .space 40
  /* block 15, head */
head_15:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  bnez  a0, alt_15
fall_15:
  .option rvc
  c.mv  t0, t2
  .option norvc
  j     head_16
  .balign 64
  .space 62
  /* block 19, head */
head_19:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 44
  andi  a0, a0, 1
  beqz  a0, alt_19
fall_19:
  .option rvc
  c.nop
  .option norvc
  xor   a7, t4, a7
  .option rvc
  c.nop
  .option norvc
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
