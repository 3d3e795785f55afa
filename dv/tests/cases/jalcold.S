/* ============================================================================
 * jalcold.S
 * Cold jumps into warm code at 32-bit instructions ending a window or line
 * ============================================================================ */

#include "common.h"

  /* Code run three times from its start, then called once at its
     instruction in the last parcel of a window */
  .macro warm_then_cold block, target
  call  \block
  call  \block
  call  \block
  call  \target
  .endm

  /* Straight code up to a 32-bit instruction at parcel 15 of the window
     that ends the line, or of the first window with lines set to 0 */
  .macro target_block block, target, words
  .balign 64
  .globl \block
\block:
  .rept \words
  addi  a2, a2, 1
  .endr
  .option push
  .option rvc
  c.addi a3, 1
  .option pop
  .globl \target
\target:
  mul   x14, x15, x7
  addi  a4, a4, 1
  ret
  .endm

  program_start

  li    a5, 3
  li    t2, 5
  warm_then_cold block_0, line_end_0
  warm_then_cold block_1, window_end_1
  warm_then_cold block_2, line_end_2
  warm_then_cold block_3, window_end_3
  warm_then_cold block_4, line_end_4
  warm_then_cold block_5, window_end_5
  warm_then_cold block_6, line_end_6
  warm_then_cold block_7, window_end_7

  program_exit
  skip_handler

  .option push
  .option norvc
  target_block block_0, line_end_0, 15
  target_block block_1, window_end_1, 7
  target_block block_2, line_end_2, 15
  target_block block_3, window_end_3, 7
  target_block block_4, line_end_4, 15
  target_block block_5, window_end_5, 7
  target_block block_6, line_end_6, 15
  target_block block_7, window_end_7, 7
  .option pop

  program_data
