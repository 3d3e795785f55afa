/* ============================================================================
 * ras.S
 * Nested calls with a mispredicted branch at the deepest level
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 4

outer:
  call  level1
  addi  s0, s0, -1
  bnez  s0, outer

  program_exit

  /* Ten call levels, each saving ra on the stack */
  .macro level name, callee
  .balign 16
\name:
  addi  sp, sp, -16
  sd    ra, 8(sp)
  call  \callee
  ld    ra, 8(sp)
  addi  sp, sp, 16
  ret
  .endm

  level level1, level2
  level level2, level3
  level level3, level4
  level level4, level5
  level level5, level6
  level level6, level7
  level level7, level8
  level level8, level9
  level level9, level10

  /* Taken only in the last pass. Both paths leave through one ret, so the
     return after the repair is one that the predictor has already seen. */
  .balign 16
level10:
  li    t0, 1
  .globl deep_branch
deep_branch:
  beq   s0, t0, deep_taken
  addi  a0, a0, 1
  j     deep_return
deep_taken:
  addi  a0, a0, 2
  addi  a1, a1, 3
deep_return:
  ret

  skip_handler
  program_data
