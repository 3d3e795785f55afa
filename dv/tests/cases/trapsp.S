/* ============================================================================
 * trapsp.S
 * Stack adjustments at which the back end takes a trap
 * ============================================================================ */

#include "common.h"

  program_start

  vsetvli t0, zero, e32, m2, tu, mu
  li    s0, 0
  li    s1, 8
  addi  sp, sp, -16

pass:
  call  frame
  call  big_frame
  addi  s0, s0, 1
  bne   s0, s1, pass
  addi  sp, sp, 16

  program_exit

  /* A frame whose body cracks by LMUL, entered with a delta of -16 */
  .balign 16
frame:
  .globl trap_site
trap_site:
  addi  sp, sp, -32
  sd    ra, 24(sp)
  sd    s0, 16(sp)
  vadd.vv v8, v8, v10
  ld    s0, 16(sp)
  ld    ra, 24(sp)
  addi  sp, sp, 32
  ret

  /* The second adjustment overflows the delta behind a sync uop */
big_frame:
  addi  sp, sp, -2000
  sd    ra, 8(sp)
  .globl overflow_trap_site
overflow_trap_site:
  addi  sp, sp, -2000
  sd    s0, 16(sp)
  addi  sp, sp, 2000
  ld    ra, 8(sp)
  addi  sp, sp, 2000
  ret

  /* The reference simulator never enters the handler. The back end jumps
     here as an interrupt would, so the code must be straight and leave
     sp, vtype and every register it uses as it found them. */
  .balign 4
  .globl trap_vector
trap_vector:
  c.addi16sp sp, -16
  sd    t0, 0(sp)
  csrr  t0, mcause
  vmv.v.v v4, v4
  ld    t0, 0(sp)
  addi  sp, sp, 16
  .globl handler_end
handler_end:
  mret

  program_data
