/* ============================================================================
 * lbl90.S
 * Hot loop of 90 instructions in seven blocks
 * ============================================================================ */

#include "lblong.h"

  long_loop_start 2200
  long_block loop_head, block_1, 12, 0
  long_block block_1, block_2, 13, 6
  long_block block_2, block_3, 14, 2
  long_block block_3, block_4, 15, 4
  long_block block_4, block_5, 12, 0
  long_block block_5, block_6, 12, 8
  long_close block_6, 12, 2
  long_loop_end
