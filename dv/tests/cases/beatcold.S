/* ============================================================================
 * beatcold.S
 * Cold loop with lines behind it that fetch reads ahead
 * ============================================================================ */

#include "common.h"

#define PASSES 64

  .section .text.init, "ax", @progbits
  .option norvc
  .globl _start
_start:
  addi  x9, x9, 1
  jal   x0, loop_head

  /* Loop of 32-bit instructions that leaves when five bits of an
     xorshift state are zero, after 32 iterations on average */
  .org 0x126
  .globl loop_head
loop_head:
  addi  x19, x19, 1237
  slli  x20, x19, 13
  xor   x19, x19, x20
  srli  x20, x19, 7
  xor   x19, x19, x20
  slli  x20, x19, 17
  xor   x19, x19, x20
  andi  x7, x19, 31
  andi  x6, x9, PASSES
  bne   x6, x0, finish
  addi  x10, x10, 1
  addi  x11, x11, 2
  .globl loop_branch
loop_branch:
  bne   x7, x0, loop_head
  addi  x8, x8, 1
  /* Straddles the windows at 0x160 */
  .globl loop_return
loop_return:
  jal   x0, _start

finish:
  program_exit

  /* Lines that fetch reads ahead past the loop before its jumps are known */
  .balign 64
  .globl run_lines
run_lines:
  .space 1024
  .globl run_end
run_end:

  program_data
