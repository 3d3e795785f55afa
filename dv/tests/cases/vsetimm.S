/* ============================================================================
 * vsetimm.S
 * vsetivli with a reserved zimm bit set
 * ============================================================================ */

#include "common.h"

/* vsetivli x5, 4 with zimm 0x1c8: e16, m1, ta, ma and zimm[8] set */
#define VSETIVLI_RESERVED 0xdc8272d7

  program_start

  li    s0, 0
  li    s1, 8
  vsetvli t0, zero, e32, m1, ta, ma

  .balign 32
  .globl loop_head
loop_head:
  .4byte VSETIVLI_RESERVED
  .globl vadd_site
vadd_site:
  vadd.vv v8, v16, v24
  vsetvli t0, zero, e32, m1, ta, ma
  vadd.vv v8, v16, v24
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit
  skip_handler
  program_data
