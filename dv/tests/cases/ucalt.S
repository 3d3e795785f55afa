/* ============================================================================
 * ucalt.S
 * Loop whose first window ends at parcel 6 and at parcel 15 in turn
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 8000
  li    s3, 0
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* The branch at parcel 6 is taken in every second pass. The long pass
     runs 24 instructions to the closing branch, the short one 12 to the
     jump and 16 after it. */
  .option push
  .option norvc
  .balign 64
  .globl loop_head
loop_head:
  xori  s3, s3, 1
  addi  a3, a1, 1
  addi  a4, a2, 2
  .globl alt_branch
alt_branch:
  beqz  s3, alt_short
  xor   a5, a3, a4
  or    a6, a3, a2
  and   a7, a4, a1
  sub   t0, a5, a6
  .globl window_b
window_b:
  add   t1, a7, a3
  sltu  t2, a1, a2
  xor   t3, t0, t1
  add   t4, t2, t3
  addi  t5, a1, 3
  addi  t6, a2, 4
  xor   s2, t5, t6
  or    s4, t5, a2
  add   s6, s4, s2
  xor   s7, s6, a1
  or    s8, s7, a2
  addi  s9, s8, 5
  and   s10, s9, a3
  sub   s11, s10, a4
  addi  s0, s0, -1
  bnez  s0, loop_head
  j     loop_done

  .balign 32
  .globl alt_short
alt_short:
  xor   a5, a3, a2
  or    a6, a4, a1
  and   a7, a3, a1
  sub   t0, a5, a6
  addi  t5, a2, 7
  addi  t6, a1, 9
  xor   s2, t5, t6
  j     window_b
  .option pop

loop_done:
  program_exit
  skip_handler
  program_data
