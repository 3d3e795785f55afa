/* ============================================================================
 * lblong.h
 * Hot loops of blocks joined by taken jumps
 * ============================================================================ */

#include "common.h"

  /* Head at 0x80000400, pass count in s0 */
  .macro long_loop_start passes
  program_start

  li    s0, \passes
  li    a1, 1
  j     loop_head

  .option push
  .option norvc
  .option norelax
  .org  0x400
  .endm

  .macro long_loop_end
  .option pop

  program_exit
  skip_handler
  program_data
  .endm

  /* Block of count instructions at offset bytes past the next line start,
     additions and a jump to the next block */
  .macro long_block name, next, count, offset
  .balign 64
  .if \offset
  .space \offset
  .endif
  .globl \name
\name:
  .rept \count - 1
  addi  a3, a1, 1
  .endr
  j     \next
  .endm

  /* Closing block: additions, the pass counter and the loop branch */
  .macro long_close name, count, offset
  .balign 64
  .if \offset
  .space \offset
  .endif
  .globl \name
\name:
  .rept \count - 2
  addi  a3, a1, 1
  .endr
  addi  s0, s0, -1
  .globl loop_branch
loop_branch:
  bnez  s0, loop_head
  .endm
