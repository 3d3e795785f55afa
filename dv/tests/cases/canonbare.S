/* ============================================================================
 * canonbare.S
 * Sequential fetch in M mode across address 2^48
 * ============================================================================ */

#include "common.h"

#define TOP_RUN         0xFFFFFFFFFFC0

  program_start

  li    s0, 0
  li    s1, 4

enter:
  li    t0, TOP_RUN
  jr    t0

  /* Each pass ends in an instruction access fault at 2^48 */
  .balign 4
trap_vector:
  csrr  t0, mcause
  li    t1, 1
  bne   t0, t1, failed
  addi  s0, s0, 1
  bne   s0, s1, enter
  program_exit
failed:
  j     failed

  /* Sixteen instructions up to the last byte below 2^48 */
  .section .text.top, "ax", @progbits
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

  program_data
