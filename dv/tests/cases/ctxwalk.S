/* ============================================================================
 * ctxwalk.S
 * Restart to a page whose walk is in flight under another ASID
 * ============================================================================ */

#include "common.h"

#define CODE_VA   0x40000000
#define ENTRY_A   0x40000FF0
#define ENTRY_B   0x40001000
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

  li    s0, 2
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0

  /* Last window of the only page of ASID 1, so that fetch runs on into
     the next page, which ASID 1 leaves unmapped */
  li    t0, SATP_A
  csrw  satp, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, ENTRY_A
  csrw  mepc, t0
  mret

  /* ecall from S: enter the next page under ASID 2, then stop */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, failed
  addi  s0, s0, -1
  beqz  s0, finish
  li    t0, SATP_B
  csrw  satp, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, ENTRY_B
  csrw  mepc, t0
  mret
finish:
  program_exit
failed:
  j     failed

  .section .text.page0, "ax", @progbits
  .option push
  .option norvc
  .org  0xFF0
  addi  a0, zero, 1
  addi  a1, a0, 2
  addi  a2, a1, 3
  ecall
  .option pop

  .section .text.page1, "ax", @progbits
  .option push
  .option norvc
  .globl page_b_entry
page_b_entry:
  addi  a0, zero, 7
  addi  a1, a0, 1
  addi  a2, a1, 2
  ecall
  .option pop

  /* ASID 1 maps page 0x40000000 alone, ASID 2 page 0x40001000 alone */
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
  .dword 0
  .dword PTE_CODE(CODE_B)
  .space 4096 - 16

  program_data
