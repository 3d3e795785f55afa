/* ============================================================================
 * ftqalias.S
 * Branches of one address space predicted in another, before a mul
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

  /* Virtual addresses of the loop branches and the muls after them */
  .globl loop_branch
  .set  loop_branch, CODE_VA + 0x7a
  .globl straddle_mul
  .set  straddle_mul, CODE_VA + 0x7e
  .globl second_mul
  .set  second_mul, CODE_VA + 0xfe

  program_start

  li    s0, 40
  li    s1, SATP_A
  li    s2, SATP_B
  li    a5, 7
  li    t2, 9
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0

enter:
  csrw  satp, s1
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
  mv    t0, s1
  mv    s1, s2
  mv    s2, t0
  addi  s0, s0, -1
  bnez  s0, enter
  program_exit
failed:
  j     failed

  /* Space A: two loops whose branches sit at parcels 13 and 14 of the
     windows at 0x60 and 0xe0, each followed by a mul in parcel 15 */
  .section .text.page0, "ax", @progbits
  .option push
  .option norvc
  li    a0, 20
  j     first_head_a
  .org  0x66
first_head_a:
  addi  a1, a1, 1
  addi  a2, a2, 1
  addi  a3, a3, 1
  addi  a6, a6, 1
  addi  a0, a0, -1
  bnez  a0, first_head_a
  mul   a4, a5, t2
  li    a0, 20
  j     second_head_a
  .org  0xe6
second_head_a:
  addi  a1, a1, 1
  addi  a2, a2, 1
  addi  a3, a3, 1
  addi  a6, a6, 1
  addi  a0, a0, -1
  bnez  a0, second_head_a
  mul   a4, a5, t2
  ecall
  .option pop

  /* Space B: the same addresses hold an addi and a branch that is not
     taken, each followed by a mul in parcel 15 */
  .section .text.page1, "ax", @progbits
  .option push
  .option norvc
  li    a0, 20
  j     head_b
  .org  0x66
head_b:
  addi  a1, a1, 1
  addi  a2, a2, 1
  addi  a3, a3, 1
  addi  a6, a6, 1
  addi  a0, a0, -1
  addi  a7, a7, 1
  mul   a4, a5, t2
  .rept 30
  addi  a3, a3, 1
  .endr
  beqz  a0, done_b
  mul   a4, a5, t2
  j     head_b
done_b:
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
