/* ============================================================================
 * taken.S
 * Loop over a chain of taken jumps, one per window
 * ============================================================================ */

#include "common.h"

  .globl chain_taken
  .equ chain_taken, 9

  program_start

  li    s0, 80

  .balign 32
  .globl chain_begin
chain_begin:
  j     link1
  .balign 32
link1:
  j     link2
  .balign 32
link2:
  j     link3
  .balign 32
link3:
  j     link4
  .balign 32
link4:
  j     link5
  .balign 32
link5:
  j     link6
  .balign 32
link6:
  j     link7
  .balign 32
link7:
  j     link8
  .balign 32
link8:
  addi  s0, s0, -1
  .globl chain_end
chain_end:
  bnez  s0, chain_begin

  program_exit
  skip_handler
  program_data
