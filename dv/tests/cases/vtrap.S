/* ============================================================================
 * vtrap.S
 * vsetvl with a trap taken at the next instruction
 * ============================================================================ */

#include "common.h"

/* vtype of e32 with ta and ma at LMUL 1, raised by the pass to 2, 4 and 8 */
#define VTYPE_M1        0xD0

  program_start

  li    s0, 0
  li    s1, 32
  li    a0, 64
  li    a1, VTYPE_M1

  /* The vsetvl and the instruction after it share one window, so they
     belong to one FTQ entry. The back end traps at trap_site in the first
     passes only, and the later passes need a tag for each vsetvl. */
  .balign 64
pass:
  andi  t2, s0, 3
  add   a2, a1, t2
  j     vector_window

  .balign 32
vector_window:
  vsetvl t0, a0, a2
  .globl trap_site
trap_site:
  addi  s2, s2, 1
  vadd.vv v8, v16, v24
  vxor.vv v16, v16, v8
  addi  s0, s0, 1
  bne   s0, s1, pass

  program_exit

  /* The reference simulator never enters the handler. The back end jumps
     here as an interrupt would, so the code must be straight and leave
     every register it uses as it found them. */
  .balign 4
  .globl trap_vector
trap_vector:
  csrr  t6, mscratch
  csrw  mscratch, t6
  .globl handler_end
handler_end:
  mret

  program_data
