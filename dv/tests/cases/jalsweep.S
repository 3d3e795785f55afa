/* ============================================================================
 * jalsweep.S
 * Jump to a window-end target in back-to-back passes
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 512
  li    a5, 3
  li    t2, 5

  .balign 64
  .globl loop_head
loop_head:
  .globl jal_site
jal_site:
  jal   x0, end_target
  .globl jal_back
jal_back:
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler

  /* The target opens at parcel 15 of the first window of its line */
  .balign 64
  .globl target_line
target_line:
  .fill 15, 2, 0x0001
  .globl end_target
end_target:
  mul   x14, x15, x7
  addi  a2, a2, 1
  addi  a3, a3, 1
  addi  a4, a4, 1
  addi  a6, a6, 1
  jal   x0, jal_back

  program_data
