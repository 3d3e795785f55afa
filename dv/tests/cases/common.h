/* ============================================================================
 * common.h
 * Start, exit and trap helpers of the test programs
 * ============================================================================ */

#define MSTATUS_FS_VS   0x2200
#define MSTATUS_MPP     0x1800
#define MSTATUS_MPP_S   0x0800
#define MSTATUS_TW      0x200000
#define SATP_SV39       (8 << 60)
#define SATP_SV48       (9 << 60)

/* Leaf and pointer entries; every leaf has A and D set */
#define PTE_TABLE(pa)   ((((pa) >> 12) << 10) | 0x01)
#define PTE_CODE(pa)    ((((pa) >> 12) << 10) | 0xCB)
#define PTE_CODE_U(pa)  ((((pa) >> 12) << 10) | 0xDB)

  .macro program_start
  .section .text.init, "ax", @progbits
  .globl _start
_start:
  li    t0, MSTATUS_FS_VS
  csrs  mstatus, t0
  la    t0, trap_vector
  csrw  mtvec, t0
  la    sp, stack_top
  .endm

  .macro program_exit
  li    t0, 1
  la    t1, tohost
  sd    t0, 0(t1)
1:
  j     1b
  .endm

  /* Trap vector that skips the trapping instruction. Its length is read
     from memory, because mtval holds zero for some causes. */
  .macro skip_handler
  .balign 4
trap_vector:
  csrr  t5, mepc
  lhu   t6, 0(t5)
  andi  t6, t6, 3
  addi  t5, t5, 2
  addi  t6, t6, -3
  bnez  t6, 1f
  addi  t5, t5, 2
1:
  csrw  mepc, t5
  mret
  .endm

  .macro program_data
  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
  .section .stack, "aw", @progbits
  .balign 16
  .space 4096
  .globl stack_top
stack_top:
  .endm
