/* ============================================================================
 * strloop.S
 * Loop over a window straddle, then a fault on a page straddle, 16 times
 * ============================================================================ */

#include "common.h"

#define CODE_VA   0x40000000
#define CODE_PA   0x80010000
#define ROOT      0x80020000
#define LEVEL1    0x80021000
#define LEVEL0    0x80022000

  .globl straddle_va
  .set  straddle_va, CODE_VA + 0x20

  program_start

  li    s0, 16
  li    t0, SATP_SV39 | (1 << 44) | (ROOT >> 12)
  csrw  satp, t0
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, CODE_VA
  csrw  mepc, t0
  mret

  /* Each page fault at the straddle restarts the pass in S mode */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 12
  bne   t0, t1, failed
  addi  s0, s0, -1
  beqz  s0, finish
  li    t0, CODE_VA
  csrw  mepc, t0
  mret
finish:
  program_exit
failed:
  j     failed

  /* Six passes over a window whose last instruction straddles into the
     next one, then straight code up to a 32-bit instruction at the last
     parcel of the only mapped page */
  .section .text.page0, "ax", @progbits
  .option norelax
  .option push
  .option norvc
  li    s1, 6
  j     straddle_window
  .balign 32
straddle_window:
  addi  a1, a1, 1
  addi  a2, a2, 2
  addi  a3, a3, 3
  addi  a4, a4, 4
  addi  a5, a5, 5
  addi  a6, a6, 6
  addi  a7, a7, 7
  .option pop
  c.addi t3, 1
  .option push
  .option norvc
  addi  t4, t4, 1
  addi  s1, s1, -1
  bnez  s1, straddle_window
  j     page_end

  .org 0xFE0
page_end:
  addi  a1, a1, 1
  addi  a2, a2, 2
  addi  a3, a3, 3
  addi  a4, a4, 4
  addi  a5, a5, 5
  addi  a6, a6, 6
  addi  a7, a7, 7
  .option pop
  c.nop
  .option push
  .option norvc
  addi  t4, t4, 5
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
