/* ============================================================================
 * seqtgt.S
 * Restarts to vector and privilege-illegal first instructions
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 300
  li    s4, 0x3b5d1c27
  vsetivli zero, 8, e32, m1, tu, mu

  /* Random branches, both targets start with a vector instruction */
  .balign 64
  .globl vector_blocks
vector_blocks:
  slli  t3, s4, 13
  xor   s4, s4, t3
  srli  t3, s4, 7
  xor   s4, s4, t3
  slli  t3, s4, 17
  xor   s4, s4, t3

  srli  t2, s4, 0
  andi  t2, t2, 1
  beqz  t2, 1f
  vadd.vv v1, v2, v3
  addi  a1, a1, 3
1:
  vmul.vx v4, v5, a0
  srli  t2, s4, 1
  andi  t2, t2, 1
  bnez  t2, 1f
  vxor.vv v6, v7, v8, v0.t
  c.addi a0, 1
1:
  vsub.vx v9, v10, a1
  srli  t2, s4, 2
  andi  t2, t2, 1
  beqz  t2, 1f
  vand.vi v11, v12, 5
  xor   a2, a2, a0
1:
  vor.vv v13, v14, v15, v0.t

  /* The same at LMUL 2, several uops per instruction */
  vsetivli zero, 8, e32, m2, tu, mu
  srli  t2, s4, 3
  andi  t2, t2, 1
  bnez  t2, 1f
  vadd.vv v2, v4, v6
  c.addi a4, 1
1:
  vmacc.vv v8, v10, v12, v0.t
  srli  t2, s4, 4
  andi  t2, t2, 1
  beqz  t2, 1f
  vredsum.vs v14, v16, v18
  addi  a1, a1, 7
1:
  vslideup.vx v20, v22, a1
  srli  t2, s4, 5
  andi  t2, t2, 1
  bnez  t2, 1f
  vwadd.vv v24, v2, v4
  c.add a3, a0
1:
  vmsltu.vv v1, v2, v4
  vsetivli zero, 8, e32, m1, tu, mu

  addi  s0, s0, 1
  blt   s0, s1, vector_blocks
  .globl vector_blocks_end
vector_blocks_end:

  /* Illegal cracks and privilege-illegal system instructions, each
     restarted into by the mret of the handler */
  li    s0, 0
  li    s1, 40
  .balign 64
  .globl fault_sweep
fault_sweep:
  vsetivli zero, 8, e32, m2, ta, ma
  csrw  mvendorid, a0
  vadd.vv v1, v2, v4
  csrrs t0, mhartid, t1
  vsub.vv v2, v3, v4
  csrrwi zero, marchid, 1
  vmul.vx v4, v5, a0
  csrrc t0, mimpid, t1
  vsetivli zero, 8, e32, m8, ta, ma
  vwadd.vv v0, v8, v16
  vsetivli zero, 8, e64, mf8, ta, ma
  vadd.vv v1, v2, v3
  csrrw t0, mvendorid, zero
  vadd.vv v4, v5, v6
  vsetivli zero, 8, e32, m1, ta, ma

  /* The same kinds in U mode */
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  la    t0, user_sweep
  csrw  mepc, t0
  mret
user_sweep:
  csrr  t0, mscratch
  wfi
  sret
  csrw  mstatus, zero
  sfence.vma
  mret
  vsetivli zero, 8, e32, m4, ta, ma
  vadd.vv v2, v4, v8
  vsub.vv v4, v6, v8
  vsetivli zero, 8, e32, m1, ta, ma
  ecall
user_done:
  addi  s0, s0, 1
  blt   s0, s1, fault_sweep
  .globl fault_sweep_end
fault_sweep_end:

  program_exit

  /* Skip a trapping instruction; an ecall from U mode ends the U part */
  .balign 4
trap_vector:
  csrr  t5, mcause
  addi  t5, t5, -8
  bnez  t5, 2f
  la    t5, user_done
  jr    t5
2:
  csrr  t5, mepc
  lhu   t6, 0(t5)
  andi  t6, t6, 3
  addi  t5, t5, 2
  addi  t6, t6, -3
  bnez  t6, 3f
  addi  t5, t5, 2
3:
  csrw  mepc, t5
  mret

  program_data
