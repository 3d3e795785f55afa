/* ============================================================================
 * ucalias.S
 * Window whose main BTB entry aliases a taken branch of another window
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 400
  j     alias_loop

  .balign 64
alias_loop:
  call  alias_branch
  call  alias_plain
  addi  s0, s0, -1
  bnez  s0, alias_loop

  program_exit
  skip_handler

  /* The two windows differ in address bits 15 and 24 only, so they share
     the main BTB row, bank and folded tag */
  .section .text.aliasa, "ax", @progbits
  .option push
  .option norvc
  .globl alias_branch
alias_branch:
  addi  a3, a3, 1
  addi  a4, a4, 2
  beq   x0, x0, alias_branch_end
  addi  a5, a5, 3
alias_branch_end:
  ret

  .section .text.aliasb, "ax", @progbits
  .globl alias_plain
alias_plain:
  addi  a3, a3, 4
  addi  a4, a4, 5
  addi  a6, a6, 6
  addi  a7, a7, 7
  xor   t0, a3, a4
  or    t1, a3, a4
  and   t2, a3, a4
  ret
  .option pop

  program_data
