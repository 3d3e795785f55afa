/* ============================================================================
 * canon48.S
 * Sequential fetch under Sv48 across address 2^47
 * ============================================================================ */

#include "common.h"

#define ROOT            0x80020000
#define LEVEL2          0x80021000
#define LEVEL1          0x80022000
#define LEVEL0          0x80023000
#define TOP_PAGE_VA     0x7FFFFFFFF000
#define TOP_PAGE_PA     0x80010000

  program_start

  li    s0, 0
  li    s1, 4
  li    t0, SATP_SV48 | (3 << 44) | (ROOT >> 12)
  csrw  satp, t0

enter:
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, TOP_PAGE_VA + 0xFC0
  csrw  mepc, t0
  mret

  /* Each pass ends in an instruction page fault at 2^47 */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 12
  bne   t0, t1, failed
  addi  s0, s0, 1
  bne   s0, s1, enter
  program_exit
failed:
  j     failed

  /* Sixteen instructions up to the last byte of the page below 2^47 */
  .section .text.page0, "ax", @progbits
  .space 0xFC0
  .option push
  .option norvc
  .globl top_run
top_run:
  .rept 15
  addi  a0, a0, 1
  .endr
  .globl top_last
top_last:
  addi  a1, a1, 1
  .option pop

  /* Root entry 0xFF leads to the top page. Root entry 0x100 maps 2^47 as
     a 512 GiB leaf at address 0, which the reference simulator never
     reads because that address is not canonical. */
  .section .pagetable, "aw", @progbits
  .balign 4096
root_table:
  .space 8 * 0xFF
  .dword PTE_TABLE(LEVEL2)
  .dword PTE_CODE(0)
  .space 4096 - 8 * 0x101
level2_table:
  .space 8 * 0x1FF
  .dword PTE_TABLE(LEVEL1)
level1_table:
  .space 8 * 0x1FF
  .dword PTE_TABLE(LEVEL0)
level0_table:
  .space 8 * 0x1FF
  .dword PTE_CODE(TOP_PAGE_PA)

  program_data
