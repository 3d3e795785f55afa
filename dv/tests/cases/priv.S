/* ============================================================================
 * priv.S
 * Privileged instructions and CSR accesses in M, S and U mode
 * ============================================================================ */

#include "common.h"

#define MIP_SSIP        0x2
#define MSTATUS_SPP     0x100
#define MSTATUS_MPIE    0x80

  program_start

  /* wfi traps in S mode, and an S software interrupt ends wfi in M mode */
  li    t0, MSTATUS_TW
  csrs  mstatus, t0
  li    t0, MIP_SSIP
  csrs  mie, t0
  li    s0, 12
  li    t1, 0x5A

pass:
  /* M mode, a pending interrupt that M mode never takes */
  li    t0, MIP_SSIP
  csrs  mip, t0
  call  probe
  li    t0, MIP_SSIP
  csrc  mip, t0

  /* To S mode by sret, which M mode may execute */
  li    t0, MSTATUS_SPP
  csrs  mstatus, t0
  la    t0, supervisor
  csrw  sepc, t0
  sret

supervisor:
  call  probe
  li    t0, MSTATUS_SPP
  csrc  sstatus, t0
  la    t0, user
  csrw  sepc, t0
  sret

user:
  call  probe
  sret
  csrrs t0, sstatus, zero
  ecall

  .globl pass_end
pass_end:
  addi  s0, s0, -1
  bnez  s0, pass
  program_exit

  /* A loop of straight code that the uop cache holds at each privilege,
     then every checked form */
  .balign 64
  .globl probe
probe:
  li    t4, 4
probe_loop:
  addi  a0, a0, 1
  xor   a1, a1, a0
  addi  a2, a2, 3
  slli  a3, a0, 2
  add   a4, a3, a1
  or    a5, a4, a2
  addi  a0, a0, 5
  sub   a1, a1, a0
  addi  a2, a2, -1
  and   a3, a3, a1
  add   a4, a4, a0
  xor   a5, a5, a3
  addi  a0, a0, 7
  srli  a1, a1, 1
  add   a2, a2, a4
  addi  a3, a3, 9
  addi  t4, t4, -1
  bnez  t4, probe_loop

  /* Lowest privilege from address bits [9:8] */
  csrr  t0, mscratch
  csrw  mscratch, t0
  csrr  t0, 0x600
  csrr  t0, 0x7B0
  csrr  t0, sscratch
  csrrs t0, sscratch, zero
  csrrsi t0, sscratch, 0
  csrw  sscratch, t0
  csrr  t0, fcsr
  csrrw t0, fflags, t0

  /* Read-only addresses, written or read */
  csrr  t0, mhartid
  csrrs t0, mhartid, t1
  csrrc t0, mimpid, zero
  csrrwi zero, mhartid, 0
  csrrw t0, mvendorid, zero
  csrrci t0, marchid, 1
  csrrci t0, marchid, 0
  csrrsi t0, mimpid, 4
  csrr  t0, cycle
  csrrs t0, cycle, t1
  csrrc t0, 0xC20, t1
  csrr  t0, 0xC20
  csrrw zero, 0xC20, t0

  /* Fences and wfi */
  sfence.vma
  wfi

  /* mret that M mode runs as a jump, with interrupts kept off */
  la    t0, 1f
  csrw  mepc, t0
  li    t0, MSTATUS_MPP
  csrs  mstatus, t0
  li    t0, MSTATUS_MPIE
  csrc  mstatus, t0
  mret
1:
  addi  a4, a4, 1
  ret

  /* Skip a trapping instruction; an ecall ends the pass */
  .balign 4
trap_vector:
  csrr  t5, mcause
  addi  t5, t5, -8
  bnez  t5, 2f
  la    t5, pass_end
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
