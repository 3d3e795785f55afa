/* ============================================================================
 * vtag8.S
 * Window of eight vsetvl behind a window that ends with one
 * ============================================================================ */

#include "common.h"

  program_start

  li    x15, 16
  li    x19, 0xd0
  li    s0, 0
  li    s1, 4

  .option push
  .option norvc
  .balign 64
  .globl loop_head
loop_head:
  addi  x20, x20, 1
  addi  x20, x20, 1
  addi  x20, x20, 1
  addi  x20, x20, 1
  addi  x20, x20, 1
  addi  x20, x20, 1
  addi  s0, s0, 1
  vsetvl x11, x15, x19

  .globl eight_window
eight_window:
  vsetvl x11, x15, x19
  vsetvl x11, x15, x19
  vsetvl x11, x15, x19
  vsetvl x11, x15, x19
  vsetvl x11, x15, x19
  vsetvl x11, x15, x19
  vsetvl x11, x15, x19
  .globl eighth_vsetvl
eighth_vsetvl:
  vsetvl x11, x15, x19

  vsetvl x11, x15, x19
  vadd.vv v8, v16, v24
  addi  x21, x21, 1
  addi  x21, x21, 1
  addi  x21, x21, 1
  addi  x21, x21, 1
  addi  x21, x21, 1
  bne   s0, s1, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
