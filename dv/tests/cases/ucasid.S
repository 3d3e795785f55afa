/* ============================================================================
 * ucasid.S
 * One virtual address, two address spaces with different loops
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

  li    s0, 8
  li    s1, SATP_A
  li    s2, SATP_B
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

  /* The loops lie at the same virtual address and differ in every
     instruction but the closing branch */
  .section .text.page0, "ax", @progbits
  .option push
  .option norvc
  li    a0, 60
  .globl alias_loop_a
alias_loop_a:
  addi  a1, a1, 1
  xor   a2, a1, a0
  or    a3, a2, a1
  addi  a0, a0, -1
  bnez  a0, alias_loop_a
  ecall
  .option pop

  .section .text.page1, "ax", @progbits
  .option push
  .option norvc
  li    a0, 60
  .globl alias_loop_b
alias_loop_b:
  addi  a4, a4, 3
  and   a5, a4, a0
  sub   a6, a5, a4
  addi  a0, a0, -2
  bnez  a0, alias_loop_b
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
