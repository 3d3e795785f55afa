/* ============================================================================
 * sv48.S
 * Code under Sv48 across eight aliased pages with sfence.vma
 * ============================================================================ */

#include "common.h"

#define CODE_VA   0x7F0000000000
#define CODE_PA   0x80010000
#define ROOT      0x80020000
#define LEVEL2    0x80021000
#define LEVEL1    0x80022000
#define LEVEL0    0x80023000

  program_start

  li    s0, 0
  li    s1, 7
  li    t0, SATP_SV48 | (3 << 44) | (ROOT >> 12)
  csrw  satp, t0
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, CODE_VA
  csrw  mepc, t0
  mret

  /* The ecall of the last page ends the program */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, failed
  program_exit
failed:
  j     failed

  /* Every virtual page of the eight maps this code. Each pass flushes the
     translations and jumps to the same code on the next page. */
  .section .text.page0, "ax", @progbits
  .globl page_code
page_code:
  addi  s0, s0, 1
  beq   s0, s1, 1f
  add   a0, a0, s0
  .globl sfence_site
sfence_site:
  sfence.vma
  j     page_code + 0x1000
1:
  ecall

  .section .pagetable, "aw", @progbits
  .balign 4096
root_table:
  .space 8 * 0xFE
  .dword PTE_TABLE(LEVEL2)
  .space 4096 - 8 * 0xFF
level2_table:
  .dword PTE_TABLE(LEVEL1)
  .space 4096 - 8
level1_table:
  .dword PTE_TABLE(LEVEL0)
  .space 4096 - 8
level0_table:
  .rept 8
  .dword PTE_CODE(CODE_PA)
  .endr
  .space 4096 - 64

  program_data
