/* ============================================================================
 * vector.S
 * Vector configuration and cracking under several vtypes
 * ============================================================================ */

#include "common.h"

  program_start

  li    a0, 16
  la    a2, vector_buffer
  vsetvli t0, a0, e32, m1, ta, ma
  vadd.vv v8, v4, v12
  vadd.vv v8, v4, v12, v0.t
  vsetvli t0, a0, e32, m2, tu, mu
  vadd.vv v8, v4, v12
  vadd.vx v8, v4, a1, v0.t
  vmacc.vv v8, v4, v12, v0.t
  vsetvli t0, a0, e16, m4, ta, ma
  vwadd.vv v16, v4, v8
  vmseq.vv v1, v4, v8
  vredsum.vs v2, v4, v6
  vsetivli t0, 8, e64, m8, ta, ma
  vle64.v v8, (a2)
  vse64.v v16, (a2)
  vsetvli t0, a0, e8, mf2, ta, ma
  vadd.vi v3, v5, 4
  vl2re32.v v2, (a2)
  vmv4r.v v4, v8
  li    t1, 0xd1
  vsetvl t0, a0, t1
  vadd.vv v8, v4, v12
  vsetvli t0, a0, e32, m4, ta, ma
  vslideup.vx v8, v4, a1
  vrgather.vv v8, v4, v12

  program_exit
  skip_handler
  program_data

  .section .data
  .balign 64
vector_buffer:
  .space 1024
