/* ============================================================================
 * falseasid.S
 * A c.j and a straddling addi at one virtual address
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

  /* At 0x4000005e, parcel 15 of the loop window, space A holds a taken c.j
     and space B the first half of a 32-bit addi */
  .section .text.page0, "ax", @progbits
  .option push
  .option norvc
  li    a0, 40
  j     loop_a
  .balign 64
loop_a:
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  .option pop
  c.nop
  c.j   far_a
  .hword 0x0013
  .balign 64
far_a:
  .option push
  .option norvc
  addi  a0, a0, -1
  bnez  a0, loop_a
  ecall
  .option pop

  .section .text.page1, "ax", @progbits
  .option push
  .option norvc
  li    a0, 40
  j     loop_b
  .balign 64
loop_b:
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  .option pop
  c.nop
  .option push
  .option norvc
  addi  a3, a3, 1
  addi  a0, a0, -1
  bnez  a0, loop_b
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
