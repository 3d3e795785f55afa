/* ============================================================================
 * lbl105.S
 * Hot loop of 105 instructions in eight blocks
 * ============================================================================ */

#include "lblong.h"

  long_loop_start 1900
  long_block loop_head, block_1, 12, 0
  long_block block_1, block_2, 13, 4
  long_block block_2, block_3, 14, 2
  long_block block_3, block_4, 15, 6
  long_block block_4, block_5, 12, 0
  long_block block_5, block_6, 13, 8
  long_block block_6, block_7, 14, 2
  long_close block_7, 12, 4
  long_loop_end
