/* ============================================================================
 * strinv.S
 * Jump to a straddling target whose first line is invalidated
 * ============================================================================ */

#include "common.h"

  /* The loop starts at 0x80000000 and runs 60 passes */
  .section .text.init, "ax", @progbits
  .option push
  .option norvc
  .globl jump_site
jump_site:
  jal   x0, target
  .globl jump_back
jump_back:
  addi  s1, s1, 1
  addi  t1, s1, -60
  beqz  t1, loop_done
  jal   x0, jump_site

  /* A mul from 0x8000053e to 0x80000541 and four addi */
  .org  0x53e
  .globl target
target:
  mul   a4, a5, t2
  addi  a1, a1, 1
  addi  a2, a2, 2
  addi  a3, a3, 3
  addi  a6, a6, 4
  jal   x0, jump_back
  .option pop

  .section .text, "ax", @progbits
  .globl _start
_start:
  li    t0, MSTATUS_FS_VS
  csrs  mstatus, t0
  la    t0, trap_vector
  csrw  mtvec, t0
  li    s1, 0
  li    a5, 7
  li    t2, 9
  j     jump_site

loop_done:
  program_exit
  skip_handler
  program_data
