/* ============================================================================
 * faultend.S
 * Illegal word at the end of a window before a cached one
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 24

  /* Every instruction below is 32 bits, so the illegal word takes parcels
     14 and 15 of its window and the window after it starts at parcel 0 */
  .option push
  .option norvc

  .balign 256
  .globl loop_head
loop_head:
  addi  s0, s0, 1
  j     fault_window

  .balign 128
  .globl fault_window
fault_window:
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  addi  x5, x5, 1
  .globl illegal_site
illegal_site:
  .4byte 0xffffffff
  .globl next_window
next_window:
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  addi  x6, x6, 1
  bne   s0, s1, loop_head

  .option pop

  program_exit
  skip_handler
  program_data
