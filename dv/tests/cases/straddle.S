/* ============================================================================
 * straddle.S
 * Window and page straddles under Sv39, the second page unmapped
 * ============================================================================ */

#include "common.h"

#define CODE_VA   0x40000000
#define CODE_PA   0x80010000
#define ROOT      0x80020000
#define LEVEL1    0x80021000
#define LEVEL0    0x80022000

  program_start

  li    t0, SATP_SV39 | (1 << 44) | (ROOT >> 12)
  csrw  satp, t0
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, CODE_VA
  csrw  mepc, t0
  mret

  /* Expects the fetch page fault of the straddling instruction */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 12
  bne   t0, t1, failed
  csrr  t0, mtval
  li    t1, CODE_VA + 0x1000
  bne   t0, t1, failed
  csrr  t0, mepc
  li    t1, CODE_VA + 0xFFE
  bne   t0, t1, failed
  program_exit
failed:
  j     failed

  .section .text.page0, "ax", @progbits
  li    a0, 1
  /* 32-bit instruction across a window boundary */
  .balign 32
  .fill 15, 2, 0x0001
  .option push
  .option norvc
  addi  a1, a0, 2
  .option pop
  j     page_end

  .org 0xFF0
page_end:
  addi  a2, a1, 3
  addi  a3, a2, 4
  nop
  nop
  nop
  /* 32-bit instruction at the last parcel of the page */
  .option push
  .option norvc
  addi  a4, a3, 5
  .option pop

  .section .pagetable, "aw", @progbits
  .balign 4096
root_table:
  .dword 0
  .dword PTE_TABLE(LEVEL1)
  .space 4096 - 16
level1_table:
  .dword PTE_TABLE(LEVEL0)
  .space 4096 - 8
level0_table:
  .dword PTE_CODE(CODE_PA)
  .space 4096 - 8

  program_data
