/* ============================================================================
 * ucjump.S
 * Cached window whose direct jump the main BTB has lost
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 40
  j     jump_loop

  .balign 64
jump_loop:
  call  jump_window

  /* The back end refetches after each CSR write once the entries before
     it have retired, and the delay loop lets their training reach the BTB */
  .globl warm_site
warm_site:
  csrw  mscratch, s0
  call  delay
  call  jump_window
  call  jump_window

  /* The aliased window clears the jump's BTB way at its false hit */
  call  alias_window
  .globl cold_site
cold_site:
  csrw  mscratch, s0
  call  delay
  call  jump_window
  addi  s0, s0, -1
  bnez  s0, jump_loop

  program_exit
  skip_handler

  .balign 64
delay:
  li    t6, 32
1:
  addi  t6, t6, -1
  bnez  t6, 1b
  ret

  .balign 64
jump_target:
  addi  a5, a5, 1
  ret

  /* The two windows differ in address bits 15 and 24 only, so they share
     the main BTB row, bank and folded tag */
  .section .text.aliasa, "ax", @progbits
  .option push
  .option norvc
  .globl jump_window
jump_window:
  addi  a3, a3, 1
  addi  a4, a4, 2
  .globl jump_site
jump_site:
  j     jump_target
  addi  a6, a6, 3
  addi  a7, a7, 4
  addi  t3, t3, 5
  addi  t4, t4, 6
  addi  t5, t5, 7

  .section .text.aliasb, "ax", @progbits
  .globl alias_window
alias_window:
  addi  a3, a3, 4
  addi  a4, a4, 5
  addi  a6, a6, 6
  addi  a7, a7, 7
  xor   t0, a3, a4
  or    t1, a3, a4
  and   t2, a3, a4
  ret
  .option pop

  program_data
