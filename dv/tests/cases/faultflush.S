/* ============================================================================
 * faultflush.S
 * Wrong-path zero halfwords behind returns, near and far
 * ============================================================================ */

#include "common.h"

  .option norelax

  /* Each site makes two calls whose returns skip the code behind them, so
     the return stack predicts both returns onto the wrong path. The first
     wrong path runs through ten windows to zero halfwords. The second,
     after 0 to 15 32-bit and 0 to 6 16-bit instructions, meets zero
     halfwords at once, ahead of jumps that the predictor has learned, and
     so meets the predictor's partial flushes. */
  .macro fault_site pad, straight, short
  j     9f
  .balign 32
  .if \pad
  .space \pad
  .endif
9:
  call  skip_far
  .rept 80
  nop
  .endr
  .2byte 0x0000
  .2byte 0x0000
  .2byte 0x0000
  .2byte 0x0000
  .rept \straight
  addi  x6, x6, 1
  .endr
  .option push
  .option rvc
  .rept \short
  c.addi x6, 1
  .endr
  .option pop
  call  skip_near
  .2byte 0x0000
  .2byte 0x0000
  .2byte 0x0000
  .2byte 0x0000
  j     1f
  .balign 32
1:
  addi  x7, x7, 1
  j     2f
  .balign 32
2:
  addi  x7, x7, 1
  j     3f
  .balign 32
3:
  addi  x7, x7, 1
  j     4f
  .balign 32
4:
  addi  x7, x7, 1
  .endm

  program_start

  li    s0, 0
  li    s1, 12
  j     loop_head

  .globl skip_far
skip_far:
  addi  ra, ra, 328
  ret

  .globl skip_near
skip_near:
  addi  ra, ra, 8
  ret

  .balign 64
  .globl loop_head
loop_head:
  .option push
  .option norvc
  fault_site 0, 0, 0
  fault_site 2, 1, 3
  fault_site 4, 2, 6
  fault_site 6, 3, 2
  fault_site 8, 4, 5
  fault_site 10, 5, 1
  fault_site 12, 6, 4
  fault_site 14, 7, 0
  fault_site 16, 8, 3
  fault_site 18, 9, 6
  fault_site 20, 10, 2
  fault_site 22, 11, 5
  fault_site 24, 12, 1
  fault_site 26, 13, 4
  fault_site 28, 14, 0
  fault_site 30, 15, 3
  .option pop
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler
  program_data
