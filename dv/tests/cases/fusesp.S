/* ============================================================================
 * fusesp.S
 * Fusion pairs, stack adjustments, sync uops and split pairs
 * ============================================================================ */

#include "common.h"

  program_start

  li    s0, 0
  li    s1, 12
  la    s2, table
  li    s3, 0x20000000

  .balign 64
  .globl loop_head
loop_head:
  /* The seven pairs */
  lui   a0, 0x12345
  addi  a0, a0, 0x678
  auipc a1, 0
  addi  a1, a1, 0x40
  auipc a2, 0
  ld    a2, 0x100(a2)
  slli  a3, s0, 40
  srli  a3, a3, 44
  slli  a4, s0, 3
  add   a4, a4, s2
  add   a5, s2, s0
  ld    a5, 0(a5)
  auipc t0, 0
  jalr  t0, 8(t0)
  nop
  nop

  /* Upper immediate of 0x80000 with a negative addi, never fused */
  lui   a6, 0x80000
  addi  a6, a6, -1

  /* Calls with frames, sp loads and stores and other sp reads */
  call  leaf_frame
  call  big_frame

  /* A branch into the second instruction of a pair, taken on odd passes */
  andi  t1, s0, 1
  bnez  t1, split_target
  lui   a7, 0x7
split_target:
  addi  a7, a7, 0x12

  /* A pair across a window end */
  .balign 32
  .fill 14, 2, 0x0001
  lui   t2, 0x3
  addi  t2, t2, 0x21

  /* Fused indexed load from sp, and a shift-add of sp */
  li    t3, 8
  addi  sp, sp, -32
  sd    s0, 8(sp)
  add   t4, sp, t3
  ld    t4, 0(t4)
  slli  t5, t3, 2
  add   t5, t5, sp
  addi  sp, sp, 32

  /* A pair whose load faults is taken again without fusion */
  andi  t1, s0, 3
  bnez  t1, 1f
  li    t6, 0x10
  add   t6, s3, t6
  ld    t6, 0(t6)
1:
  addi  s0, s0, 1
  bne   s0, s1, loop_head

  program_exit

  .balign 16
leaf_frame:
  .globl adjust_site
adjust_site:
  addi  sp, sp, -48
  sd    ra, 40(sp)
  sd    s0, 32(sp)
  sw    s1, 24(sp)
  ld    t0, 32(sp)
  addi  t1, sp, 16
  mv    t2, sp
  ld    ra, 40(sp)
  addi  sp, sp, 48
  ret

  /* Two 2 KiB adjustments overflow the 12-bit delta */
big_frame:
  addi  sp, sp, -2000
  sd    ra, 8(sp)
  .globl overflow_site
overflow_site:
  addi  sp, sp, -2000
  sd    s0, 16(sp)
  addi  sp, sp, 2000
  ld    ra, 8(sp)
  addi  sp, sp, 2000
  ret

  skip_handler

  .section .data
  .balign 64
table:
  .rept 64
  .dword 0x1234
  .endr

  program_data
