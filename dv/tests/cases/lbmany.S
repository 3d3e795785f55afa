/* ============================================================================
 * lbmany.S
 * Loop of twenty short entries, each ended by a taken jump
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 1500
  li    a1, 1
  li    a2, 2
  j     loop_head

  /* Nineteen entries of two additions and a jump, two to a window, and
     the closing entry: 59 uops in 20 entries */
  .option push
  .option norvc
  .balign 64
  .globl loop_head
loop_head:
  addi  a3, a1, 1
  xor   a3, a3, a2
  j     hop1
  .balign 16
hop1:
  addi  a4, a1, 2
  xor   a4, a4, a2
  j     hop2
  .balign 16
hop2:
  addi  a5, a1, 3
  xor   a5, a5, a2
  j     hop3
  .balign 16
hop3:
  addi  a6, a1, 4
  xor   a6, a6, a2
  j     hop4
  .balign 16
hop4:
  addi  a7, a1, 5
  xor   a7, a7, a2
  j     hop5
  .balign 16
hop5:
  addi  t0, a1, 6
  xor   t0, t0, a2
  j     hop6
  .balign 16
hop6:
  addi  t1, a1, 7
  xor   t1, t1, a2
  j     hop7
  .balign 16
hop7:
  addi  t2, a1, 8
  xor   t2, t2, a2
  j     hop8
  .balign 16
hop8:
  addi  t3, a1, 9
  xor   t3, t3, a2
  j     hop9
  .balign 16
hop9:
  addi  t4, a1, 10
  xor   t4, t4, a2
  j     hop10
  .balign 16
hop10:
  addi  t5, a1, 11
  xor   t5, t5, a2
  j     hop11
  .balign 16
hop11:
  addi  t6, a1, 12
  xor   t6, t6, a2
  j     hop12
  .balign 16
hop12:
  addi  s2, a1, 13
  xor   s2, s2, a2
  j     hop13
  .balign 16
hop13:
  addi  s3, a1, 14
  xor   s3, s3, a2
  j     hop14
  .balign 16
hop14:
  addi  s4, a1, 15
  xor   s4, s4, a2
  j     hop15
  .balign 16
hop15:
  addi  s5, a1, 16
  xor   s5, s5, a2
  j     hop16
  .balign 16
hop16:
  addi  s6, a1, 17
  xor   s6, s6, a2
  j     hop17
  .balign 16
hop17:
  addi  s7, a1, 18
  xor   s7, s7, a2
  j     hop18
  .balign 16
hop18:
  addi  s8, a1, 19
  xor   s8, s8, a2
  j     hop19
  .balign 16
hop19:
  addi  s0, s0, -1
  bnez  s0, loop_head
  .option pop

  program_exit
  skip_handler
  program_data
