/* ============================================================================
 * pairtaken.S
 * Restarts to a straddling addi under a stale c.j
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
#define LOOP_VA   (CODE_VA + 0x200)
#define SITE_VA   (CODE_VA + 0x21e)

  program_start

  li    s0, 96
  li    s1, SATP_B
  li    s2, SATP_A
  li    s3, LOOP_VA
  li    s4, SITE_VA
  li    t0, MSTATUS_MPP
  csrc  mstatus, t0

  /* Space B is entered at its loop head and space A at the site, as a
     restart to the straddling addi while the c.j of space B is still in
     the BTB */
enter:
  csrw  satp, s1
  li    t0, MSTATUS_MPP_S
  csrs  mstatus, t0
  csrw  mepc, s3
  li    a0, 6
  mret

  /* ecall from S: swap the address spaces and their entries */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 9
  bne   t0, t1, failed
  mv    t0, s1
  mv    s1, s2
  mv    s2, t0
  mv    t0, s3
  mv    s3, s4
  mv    s4, t0
  addi  s0, s0, -1
  bnez  s0, enter
  program_exit
failed:
  j     failed

  /* Space A: a 32-bit addi at 0x4000021e straddles into the window at
     0x40000220, which ends with an instruction in parcel 15. The windows
     lie away from the low bits of the handler's windows, so that the L0
     BTB does not take one for the other. */
  .section .text.page0, "ax", @progbits
  .option push
  .option norvc
  j     loop_a
  .balign 512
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
  .option push
  .option norvc
  addi  a3, a3, 1
  .option pop
  c.nop
  .option push
  .option norvc
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a1, a1, 1
  addi  a0, a0, -1
  bnez  a0, loop_a
  ecall
  .balign 256
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
  addi  a4, a4, 1
  ecall
  .option pop

  /* Space B: a c.j at 0x4000021e taken to the 32-byte aligned 0x40000300 */
  .section .text.page1, "ax", @progbits
  .option push
  .option norvc
  j     loop_b
  .balign 512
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
  c.j   far_b
  .balign 256
far_b:
  .option push
  .option norvc
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
  addi  a2, a2, 1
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
