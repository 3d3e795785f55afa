/* ============================================================================
 * vtags.S
 * Window of vsetvl instructions restarted by the back end
 * ============================================================================ */

#include "common.h"

  program_start

  li    a0, 16
  li    t0, 0x10
  li    t1, 0x11
  li    s0, 0
  li    s1, 3
  vsetvli t2, a0, e32, m1, ta, ma

  /* The restarted instruction and five compressed ones fill the rename
     group that takes it, so the four vsetvl behind them are still queued
     when the back end restarts it. */
  .balign 32
  .globl tag_site
tag_site:
  .option push
  .option norvc
  addi  s2, s2, 1
  .option pop
  c.addi s3, 1
  c.addi s4, 1
  c.addi s5, 1
  c.addi s6, 1
  c.addi s7, 1
  vsetvl t2, a0, t0
  vsetvl t3, a0, t1
  vsetvl t2, a0, t0
  vsetvl t3, a0, t1
  c.nop

  vadd.vv v4, v8, v12
  vadd.vv v4, v8, v12, v0.t
  addi  s0, s0, 1
  bne   s0, s1, tag_site

  program_exit
  skip_handler
  program_data
