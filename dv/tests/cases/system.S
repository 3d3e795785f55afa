/* ============================================================================
 * system.S
 * Every serializing system instruction, in M, S and U mode
 * ============================================================================ */

#include "common.h"

  program_start

  /* CSR accesses */
  li    t1, 0x55
  csrrw t0, mscratch, t1
  csrrs t0, mscratch, t1
  csrrc t0, mscratch, t1
  csrrwi t0, mscratch, 7
  csrrsi t0, mscratch, 8
  csrrci t0, mscratch, 1
  csrr  t2, mscratch
  csrw  mscratch, zero

  /* Traps and fences */
  ecall
  .option push
  .option norvc
  ebreak
  .option pop
  c.ebreak
  fence
  fence rw, rw
  fence.i
  sfence.vma
  li    t3, 0x1000
  li    t4, 3
  sfence.vma t3, t4

  /* To S mode with TW set, so that wfi traps */
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S | MSTATUS_TW
  csrs  mstatus, t0
  la    t0, supervisor
  csrw  mepc, t0
  mret

supervisor:
  wfi
  /* sret to U mode */
  li    t0, 0x100
  csrc  sstatus, t0
  la    t0, user
  csrw  sepc, t0
  sret

user:
  ecall

  /* Last trap: ecall from U ends the program */
  .balign 4
trap_vector:
  csrr  t5, mcause
  addi  t5, t5, -8
  beqz  t5, done
  csrr  t5, mepc
  lhu   t6, 0(t5)
  andi  t6, t6, 3
  addi  t5, t5, 2
  addi  t6, t6, -3
  bnez  t6, 1f
  addi  t5, t5, 2
1:
  csrw  mepc, t5
  mret
done:
  program_exit

  program_data
