/* ============================================================================
 * beatrun.S
 * Loop exit into a straddling jump back to the loop
 * ============================================================================ */

#include "common.h"

  /* The loop and the exit sit at fixed addresses */
  .option norelax
  .option norvc
  .section .text.init, "ax", @progbits
  .globl _start
_start:
  addi  x9, x9, 1
  jal   x0, loop_head

  .org 0x126
  .globl loop_head
loop_head:
  addi  x10, x10, 1
  andi  x11, x10, 31
  andi  x14, x9, 32
  bnez  x14, finish
  addi  x15, x15, 1
  addi  x16, x16, 2
  addi  x17, x17, 3
  addi  x18, x18, 4
  addi  x19, x19, 5
  addi  x20, x20, 6
  addi  x21, x21, 7
  addi  x22, x22, 8
  .globl loop_branch
loop_branch:
  bne   x11, x0, loop_head
  .globl loop_exit
loop_exit:
  addi  x8, x8, 1
  .globl exit_jump
exit_jump:
  jal   x0, _start

  .balign 1024
finish:
  program_exit
  program_data
