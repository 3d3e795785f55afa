/* ============================================================================
 * spoff.S
 * Stack frame across a disable of the stack tracker
 * ============================================================================ */

#include "common.h"

  program_start

  addi  sp, sp, -48
  .globl adjust_done
adjust_done:
  sd    a0, 8(sp)

  /* Straight code without sp, longer than the FTQ holds, so that the
     tracker is disabled inside it */
  .rept 800
  addi  a1, a1, 1
  .endr

  .globl frame_end
frame_end:
  ld    a2, 8(sp)
  addi  sp, sp, 48
  addi  a3, sp, 16
  addi  sp, sp, -16
  sd    a2, 0(sp)
  addi  sp, sp, 16

  program_exit
  skip_handler
  program_data
