/* ============================================================================
 * linewalk.S
 * Straight code over many lines, run four times
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 4

  .balign 64
  .globl pass
pass:
  .rept 512
  addi  a0, a0, 1
  c.addi a1, 1
  .endr
  addi  s0, s0, 1
  beq   s0, s1, 1f
  jal   x0, pass
1:

  program_exit
  skip_handler
  program_data
