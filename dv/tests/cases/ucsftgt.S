/* ============================================================================
 * ucsftgt.S
 * sfence.vma whose next instruction starts a cached, remapped page
 * ============================================================================ */

#include "common.h"

#define STUB_VA   0x40000000
#define REMAP_VA  0x40001000
#define CODE_A    0x80010000
#define CODE_B    0x80011000
#define STUB_PA   0x80012000
#define ROOT      0x80020000
#define LEVEL1    0x80021000
#define LEVEL0    0x80022000
#define ASID      1

/* Readable and writable 1 GiB leaf that maps the tables at their physical
   address, because the back end writes a store at its logged address */
#define PTE_DATA(pa)    ((((pa) >> 12) << 10) | 0xC7)

  .globl remap_va
  .set  remap_va, REMAP_VA

  program_start

  li    s0, 40
  li    s3, 0
  li    s4, LEVEL0 + 8
  li    s5, ((CODE_A >> 12) ^ (CODE_B >> 12)) << 10
  li    t0, SATP_SV39 | (ASID << 44) | (ROOT >> 12)
  csrw  satp, t0
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  li    t0, STUB_VA
  csrw  mepc, t0
  mret

  /* The ecall at the end of the passes ends the program */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, failed
  program_exit
failed:
  j     failed

  .option push
  .option norvc

  /* Code seen at the remapped page before the first swap */
  .section .text.page0, "ax", @progbits
  .globl remap_code_a
remap_code_a:
  addi  a0, zero, 1
  addi  a0, a0, 2
  add   s3, s3, a0
  ret

  /* Code seen there after every odd swap */
  .section .text.page1, "ax", @progbits
  .globl remap_code_b
remap_code_b:
  addi  a0, zero, 5
  slli  a0, a0, 1
  xor   s3, s3, a0
  ret

  /* Three calls of the remapped page, then its leaf pointed at the other
     code page and a flush at the last word of this page, which falls
     through into the remapped page */
  .section .text.page2, "ax", @progbits
  .globl stub
stub:
  li    s2, 3
warm_call:
  li    t0, REMAP_VA
  jalr  ra, 0(t0)
  addi  s2, s2, -1
  bnez  s2, warm_call
  ld    t0, 0(s4)
  xor   t0, t0, s5
  sd    t0, 0(s4)
  la    ra, next_pass
  j     flush_site
next_pass:
  addi  s0, s0, -1
  bnez  s0, stub
  ecall

  .org 0xFFC
  .globl flush_site
flush_site:
  sfence.vma zero, zero
  .option pop

  .section .pagetable, "aw", @progbits
  .balign 4096
root_table:
  .dword 0
  .dword PTE_TABLE(LEVEL1)
  .dword PTE_DATA(0x80000000)
  .space 4096 - 24
level1_table:
  .dword PTE_TABLE(LEVEL0)
  .space 4096 - 8
level0_table:
  .dword PTE_CODE(STUB_PA)
  .dword PTE_CODE(CODE_A)
  .space 4096 - 16

  program_data
