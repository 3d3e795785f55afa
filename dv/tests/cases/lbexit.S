/* ============================================================================
 * lbexit.S
 * Short loops left at a predicted exit in the middle of the body
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 200
  li    a0, 8
  vsetvli t1, a0, e32, m1, ta, ma
  j     straddle_outer

  /* The first window ends with the first half of an addi, and the exit
     branch follows it in the second; the body moves sp and restores it */
  .balign 64
straddle_outer:
  li    s1, 6
  j     straddle_head
  .balign 32
  .globl straddle_head
straddle_head:
  c.addi a1, 1
  c.addi a2, 2
  c.mv  a3, a1
  c.add a3, a2
  c.addi16sp sp, -16
  c.mv  a4, a2
  c.add a4, a1
  c.mv  a5, a3
  c.add a5, a4
  c.mv  a6, a1
  c.add a6, a5
  c.mv  a7, a2
  c.add a7, a6
  c.addi s1, -1
  c.mv  t0, a7
  .option push
  .option norvc
  addi  t1, t0, 3
  sd    t1, 8(sp)
  .globl straddle_exit
straddle_exit:
  beqz  s1, straddle_done
  ld    t2, 8(sp)
  addi  sp, sp, 16
  j     straddle_head
  .option pop

  .balign 32
straddle_done:
  ld    t3, 8(sp)
  addi  sp, sp, 16
  addi  s0, s0, -1
  bnez  s0, straddle_outer

  /* LMUL 2 is set in the first window and LMUL 1 after the exit branch
     in the second */
  li    s0, 200
  .balign 64
vset_outer:
  li    s1, 6
  j     vset_head
  .balign 32
  .globl vset_head
vset_head:
  vsetvli t1, a0, e32, m2, ta, ma
  vadd.vv v2, v4, v6
  .option push
  .option norvc
  addi  s1, s1, -1
  .fill 5, 4, 0x00000013
  .option pop
  vadd.vv v8, v10, v12
  .globl vset_exit
vset_exit:
  beqz  s1, vset_done
  vsetvli t1, a0, e32, m1, ta, ma
  vadd.vv v1, v2, v3
  j     vset_head

  .balign 32
vset_done:
  vadd.vv v8, v10, v12
  vsetvli t1, a0, e32, m1, ta, ma
  addi  s0, s0, -1
  bnez  s0, vset_outer

  program_exit
  skip_handler
  program_data
