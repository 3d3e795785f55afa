/* ============================================================================
 * lbsp.S
 * Hot loop of four blocks that moves sp down
 * ============================================================================ */

#include "lblong.h"

  long_loop_start 4000
  long_block loop_head, block_1, 13, 0
  .balign 64
  .space 4
  .globl block_1
block_1:
  addi  sp, sp, -8
  .rept 11
  addi  a3, a1, 1
  .endr
  j     block_2
  long_block block_2, block_3, 13, 2
  long_close block_3, 13, 6
  long_loop_end
