/* ============================================================================
 * rrun1.S
 * Restarts to blocks in lines of their own, written by restart_gen.py
 * ============================================================================ */

#include "common.h"

  /* Padding ahead of aligned lines must keep its size */
  .option norelax
  program_start

  li    s1, 150
  li    s2, 253228485
  li    s3, 0x5851f42d4c957f2d
  j     pass_head

  .balign 64
  .globl stress_begin
stress_begin:
  .balign 64
  .space 60
  /* block 0, head */
  .globl pass_head
pass_head:
head_0:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 43
  andi  a0, a0, 1
  beqz  a0, alt_0
fall_0:
  srli  t2, t0, 50
  j     head_1
  .balign 64
  .space 62
  /* block 13, head */
head_13:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 40
  andi  a0, a0, 1
  beqz  a0, alt_13
fall_13:
  j     head_14
  .balign 64
  .space 62
  /* block 5, alt */
alt_5:
  sub   t4, t3, a6
  j     head_6
  .balign 64
  .space 60
  /* block 1, head */
head_1:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 49
  andi  a0, a0, 1
  bnez  a0, alt_1
fall_1:
  slli  t4, a1, 5
  srli  t2, t2, 50
  .option rvc
  c.mv  t1, a4
  .option norvc
  j     head_2
  .balign 64
  /* block 19, alt */
alt_19:
  j     head_20
  .balign 64
  .space 62
  /* block 4, head */
head_4:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 49
  andi  a0, a0, 1
  beqz  a0, alt_4
fall_4:
  slli  t2, a6, 34
  .globl trap_site_0
trap_site_0:
  srli  t3, t1, 0
  j     head_5
  .balign 64
  .space 48
  /* block 4, alt */
alt_4:
  slli  t1, a4, 7
  j     head_5
  .balign 64
  .space 60
  /* block 19, head */
head_19:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 44
  andi  a0, a0, 1
  bnez  a0, alt_19
fall_19:
  addi  a6, a7, -64
  addi  t2, t2, 53
  xor   a4, t3, t1
  j     head_20
  .balign 64
  .space 22
  /* block 11, head */
head_11:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 35
  andi  a0, a0, 1
  beqz  a0, alt_11
fall_11:
  j     head_12
  .balign 64
  .space 30
  /* block 18, alt */
alt_18:
  addi  t0, a1, -1
  addi  t2, a3, 10
  srli  a3, a5, 21
  j     head_19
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
  addi  t0, t4, 63
  .globl trap_site_1
trap_site_1:
  add   t0, a2, a5
  j     head_3
  .balign 64
  .space 62
  /* block 9, alt */
alt_9:
  j     head_10
  .balign 64
  .space 62
  /* block 11, alt */
alt_11:
  j     head_12
  .balign 64
  .space 28
  /* block 5, head */
head_5:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 46
  andi  a0, a0, 1
  bnez  a0, alt_5
fall_5:
  j     head_6
  .balign 64
  .space 30
  /* block 1, alt */
alt_1:
  j     head_2
  .balign 64
  .space 62
  /* block 2, alt */
alt_2:
  srli  t3, a7, 28
  slli  t3, a1, 41
  .option rvc
  c.nop
  c.mv  a4, a1
  .option norvc
  j     head_3
  .balign 64
  .space 30
  /* block 9, head */
head_9:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 60
  andi  a0, a0, 1
  bnez  a0, alt_9
fall_9:
  j     head_10
  .balign 64
  .space 60
  /* block 7, alt */
alt_7:
  j     head_8
  .balign 64
  .space 30
  /* block 16, alt */
alt_16:
  j     head_17
  .balign 64
  .space 28
  /* block 3, alt */
alt_3:
  srli  t4, t2, 4
  xor   a6, a2, t2
  .option rvc
  c.nop
  .option norvc
  j     head_4
  .balign 64
  .space 62
  /* block 8, head */
head_8:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 36
  andi  a0, a0, 1
  beqz  a0, alt_8
fall_8:
  slli  a5, t1, 2
  .globl trap_site_2
trap_site_2:
  slli  a6, t2, 36
  j     head_9
  .balign 64
  .space 30
  /* block 12, alt */
alt_12:
  j     head_13
  .balign 64
  .space 40
  /* block 21, head */
head_21:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  bnez  a0, alt_21
fall_21:
  j     head_22
  .balign 64
  .space 62
  /* block 16, head */
head_16:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 54
  andi  a0, a0, 1
  bnez  a0, alt_16
fall_16:
  .option rvc
  c.nop
  .option norvc
  add   t4, a1, a3
  j     head_17
  .balign 64
  .space 30
  /* block 10, alt */
alt_10:
  addi  a4, a5, 1
  xor   a2, a5, t2
  .option rvc
  c.nop
  .option norvc
  j     head_11
  .balign 64
  .space 62
  /* block 6, head */
head_6:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 34
  andi  a0, a0, 1
  beqz  a0, alt_6
fall_6:
  j     head_7
  .balign 64
  .space 18
  /* block 17, alt */
alt_17:
  j     head_18
  .balign 64
  .space 28
  /* block 17, head */
head_17:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  beqz  a0, alt_17
fall_17:
  j     head_18
  .balign 64
  .space 28
  /* block 20, head */
head_20:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 35
  andi  a0, a0, 1
  beqz  a0, alt_20
fall_20:
  j     head_21
  .balign 64
  .space 28
  /* block 14, alt */
alt_14:
  j     head_15
  .balign 64
  .space 62
  /* block 22, alt */
alt_22:
  j     head_23
  .balign 64
  .space 4
  /* block 18, head */
head_18:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 42
  andi  a0, a0, 1
  bnez  a0, alt_18
fall_18:
  add   t2, t3, a2
  .globl trap_site_3
trap_site_3:
  add   a7, a2, a4
  j     head_19
  .balign 64
  .space 30
  /* block 10, head */
head_10:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 51
  andi  a0, a0, 1
  beqz  a0, alt_10
fall_10:
  j     head_11
  .balign 64
  .space 30
  /* block 22, head */
head_22:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 54
  andi  a0, a0, 1
  bnez  a0, alt_22
fall_22:
  j     head_23
  .balign 64
  .space 62
  /* block 7, head */
head_7:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 45
  andi  a0, a0, 1
  beqz  a0, alt_7
fall_7:
  addi  a4, t3, -54
  srli  a5, t4, 40
  add   a6, a7, a2
  j     head_8
  .balign 64
  .space 28
  /* block 8, alt */
alt_8:
  j     head_9
  .balign 64
  .space 30
  /* block 23, head */
head_23:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 58
  andi  a0, a0, 1
  beqz  a0, alt_23
fall_23:
  xor   a4, a5, a4
  slli  a5, a2, 11
  j     pass_end
  .balign 64
  .space 30
  /* block 13, alt */
alt_13:
  j     head_14
  .balign 64
  .space 30
  /* block 21, alt */
alt_21:
  j     head_22
  .balign 64
  .space 40
  /* block 0, alt */
alt_0:
  srli  a2, t1, 11
  slli  a1, a4, 9
  j     head_1
  .balign 64
  .space 28
  /* block 23, alt */
alt_23:
  j     pass_end
  .balign 64
  .space 60
  /* block 3, head */
head_3:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 33
  andi  a0, a0, 1
  beqz  a0, alt_3
fall_3:
  srli  a3, a2, 41
  xor   t3, a3, a3
  j     head_4
  .balign 64
  .space 18
  /* block 6, alt */
alt_6:
  addi  t1, t2, -32
  .option rvc
  c.mv  t1, t4
  .option norvc
  j     head_7
  .balign 64
  .space 4
  /* block 12, head */
head_12:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 43
  andi  a0, a0, 1
  bnez  a0, alt_12
fall_12:
  j     head_13
  .balign 64
  .space 28
  /* block 20, alt */
alt_20:
  j     head_21
  .balign 64
  .space 62
  /* block 15, head */
head_15:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 57
  andi  a0, a0, 1
  bnez  a0, alt_15
fall_15:
  .option rvc
  c.xor a4, a5
  .option norvc
  xor   a7, a6, a5
  srli  t3, a7, 2
  j     head_16
  .balign 64
  .space 60
  /* block 14, head */
head_14:
  mul   s2, s2, s3
  addi  s2, s2, 1
  srli  a0, s2, 44
  andi  a0, a0, 1
  bnez  a0, alt_14
fall_14:
  srli  a5, a7, 51
  j     head_15
  .balign 64
  .space 28
  /* block 15, alt */
alt_15:
  j     head_16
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
