/* ============================================================================
 * syncsp.S
 * Multi-uop instructions naming sp at group heads and mid-group
 * ============================================================================ */

#include "common.h"

/* Ways to reach the instruction of a site */
#define WAY_RUN            0
#define WAY_JUMP           1
#define WAY_BRANCH         2
#define WAY_JUMP_INSIDE    3
#define WAY_BRANCH_INSIDE  4

  /* One site. The adjustment leaves a delta of -32 at the instruction, or
     none when a sync ahead of the transfer clears it. With setup, both
     scratch registers are loaded with sp without naming it, so that a read
     of either into sp keeps sp. The or after the site clears the delta. */
  .macro site way, delta, setup, inst:vararg
  addi  sp, sp, -32
  .if \delta == 0
  or    t0, sp, zero
  .endif
  .if \setup
  /* 32 bits, because c.mv reads sp as a second source, which syncs */
  .option push
  .option norvc
  addi  t4, sp, 0
  .option pop
  csrw  sscratch, t4
  csrw  mscratch, t4
  .endif
  .if \way == WAY_JUMP || \way == WAY_JUMP_INSIDE
  j     1f
  .elseif \way == WAY_BRANCH || \way == WAY_BRANCH_INSIDE
  beqz  zero, 1f
  .endif
  .if \way != WAY_RUN
  .balign 64
  .endif
  .if \way == WAY_JUMP_INSIDE
  .4byte 0x00000013
  .2byte 0x0001
  .elseif \way == WAY_BRANCH_INSIDE
  .4byte 0x00000013
  .4byte 0x00000013
  .2byte 0x0001
  .endif
1:
  \inst
  addi  sp, sp, 32
  or    t0, sp, zero
  .endm

  /* Every instruction of more than one uop that names sp, and an ecall
     whose handler starts with a swap of sp */
  .macro every_kind way, delta
  site  \way, \delta, 0, csrw mscratch, sp
  site  \way, \delta, 0, csrw sscratch, sp
  site  \way, \delta, 1, csrr sp, sscratch
  site  \way, \delta, 1, csrrw sp, sscratch, sp
  site  \way, \delta, 1, csrrc sp, sscratch, zero
  site  \way, \delta, 1, csrrsi sp, sscratch, 0
  site  \way, \delta, 1, csrrci sp, sscratch, 0
  site  \way, \delta, 1, csrrwi sp, sscratch, 0
  site  \way, \delta, 0, csrrs zero, sscratch, sp
  site  \way, \delta, 0, csrrc zero, sscratch, sp
  site  \way, \delta, 1, csrrw sp, mscratch, sp
  site  \way, \delta, 0, vle32.v v2, (sp)
  site  \way, \delta, 0, vse32.v v2, (sp)
  site  \way, \delta, 0, vlse32.v v4, (sp), t1
  site  \way, \delta, 0, vl2re32.v v6, (sp)
  site  \way, \delta, 0, vadd.vx v8, v10, sp
  site  \way, \delta, 0, ecall
  .endm

  program_start

  csrw  mscratch, sp
  vsetvli t0, zero, e32, m2, ta, ma
  li    t1, 4
  li    s0, 0
  li    s1, 3

  .balign 64
  .globl pass
pass:
  .irp delta, 1, 0
  .irp way, WAY_RUN, WAY_JUMP, WAY_BRANCH, WAY_JUMP_INSIDE, WAY_BRANCH_INSIDE
  every_kind \way, \delta
  .endr
  .endr

  /* A trap taken here by the back end enters the handler with a delta */
  addi  sp, sp, -32
  .globl trap_site
trap_site:
  ld    t3, 8(sp)
  addi  sp, sp, 32

  /* Hot loop of vector accesses from sp with a delta of zero */
  li    s2, 48
  .balign 64
  .globl hot_loop
hot_loop:
  vle32.v v2, (sp)
  vadd.vx v8, v10, sp
  addi  s2, s2, -1
  bnez  s2, hot_loop

  addi  s0, s0, 1
  beq   s0, s1, 2f
  j     pass
2:

  /* sfence.vma of sp, once, because it empties the uop cache */
  .irp delta, 1, 0
  .irp way, WAY_RUN, WAY_JUMP, WAY_BRANCH, WAY_JUMP_INSIDE, WAY_BRANCH_INSIDE
  site  \way, \delta, 0, sfence.vma sp, zero
  .endr
  .endr

  program_exit

  /* The handler runs on the stack that mscratch holds */
  .balign 4
  .globl trap_vector
trap_vector:
  csrrw sp, mscratch, sp
  addi  sp, sp, -16
  sd    t5, 0(sp)
  csrr  t5, mepc
  addi  t5, t5, 4
  csrw  mepc, t5
  ld    t5, 0(sp)
  addi  sp, sp, 16
  csrrw sp, mscratch, sp
  .globl handler_end
handler_end:
  mret

  program_data
