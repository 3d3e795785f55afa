/* ============================================================================
 * vfma.S
 * Masked floating-point multiply-adds under several LMUL
 * ============================================================================ */

#include "common.h"

  program_start

  li    a0, 64
  li    t1, 0x55
  fmv.d.x fa0, t1
  vsetvli t0, a0, e8, m1, ta, ma
  vmv.v.x v0, t1

  /* Single width at LMUL 1 */
  vsetvli t0, a0, e32, m1, tu, mu
  vfmacc.vv v8, v16, v24, v0.t
  vfmacc.vf v8, fa0, v24, v0.t
  vfnmacc.vv v8, v16, v24, v0.t
  vfnmacc.vf v8, fa0, v24, v0.t
  vfmsac.vv v8, v16, v24, v0.t
  vfmsac.vf v8, fa0, v24, v0.t
  vfnmsac.vv v8, v16, v24, v0.t
  vfnmsac.vf v8, fa0, v24, v0.t
  vfmadd.vv v8, v16, v24, v0.t
  vfmadd.vf v8, fa0, v24, v0.t
  vfnmadd.vv v8, v16, v24, v0.t
  vfnmadd.vf v8, fa0, v24, v0.t
  vfmsub.vv v8, v16, v24, v0.t
  vfmsub.vf v8, fa0, v24, v0.t
  vfnmsub.vv v8, v16, v24, v0.t
  vfnmsub.vf v8, fa0, v24, v0.t

  /* Single width at LMUL 8 */
  vsetvli t0, a0, e64, m8, ta, ma
  vfmacc.vv v8, v16, v24, v0.t
  vfmacc.vf v8, fa0, v24, v0.t
  vfnmacc.vv v8, v16, v24, v0.t
  vfnmacc.vf v8, fa0, v24, v0.t
  vfmsac.vv v8, v16, v24, v0.t
  vfmsac.vf v8, fa0, v24, v0.t
  vfnmsac.vv v8, v16, v24, v0.t
  vfnmsac.vf v8, fa0, v24, v0.t
  vfmadd.vv v8, v16, v24, v0.t
  vfmadd.vf v8, fa0, v24, v0.t
  vfnmadd.vv v8, v16, v24, v0.t
  vfnmadd.vf v8, fa0, v24, v0.t
  vfmsub.vv v8, v16, v24, v0.t
  vfmsub.vf v8, fa0, v24, v0.t
  vfnmsub.vv v8, v16, v24, v0.t
  vfnmsub.vf v8, fa0, v24, v0.t

  /* Widening at LMUL 1/2 */
  vsetvli t0, a0, e32, mf2, tu, mu
  vfwmacc.vv v8, v16, v20, v0.t
  vfwmacc.vf v8, fa0, v20, v0.t
  vfwnmacc.vv v8, v16, v20, v0.t
  vfwnmacc.vf v8, fa0, v20, v0.t
  vfwmsac.vv v8, v16, v20, v0.t
  vfwmsac.vf v8, fa0, v20, v0.t
  vfwnmsac.vv v8, v16, v20, v0.t
  vfwnmsac.vf v8, fa0, v20, v0.t

  /* Widening at LMUL 1 */
  vsetvli t0, a0, e32, m1, tu, mu
  vfwmacc.vv v8, v16, v20, v0.t
  vfwmacc.vf v8, fa0, v20, v0.t
  vfwnmacc.vv v8, v16, v20, v0.t
  vfwnmacc.vf v8, fa0, v20, v0.t
  vfwmsac.vv v8, v16, v20, v0.t
  vfwmsac.vf v8, fa0, v20, v0.t
  vfwnmsac.vv v8, v16, v20, v0.t
  vfwnmsac.vf v8, fa0, v20, v0.t

  /* Widening at LMUL 2 */
  vsetvli t0, a0, e32, m2, tu, mu
  vfwmacc.vv v8, v16, v20, v0.t
  vfwmacc.vf v8, fa0, v20, v0.t
  vfwnmacc.vv v8, v16, v20, v0.t
  vfwnmacc.vf v8, fa0, v20, v0.t
  vfwmsac.vv v8, v16, v20, v0.t
  vfwmsac.vf v8, fa0, v20, v0.t
  vfwnmsac.vv v8, v16, v20, v0.t
  vfwnmsac.vf v8, fa0, v20, v0.t

  /* Widening at LMUL 4 */
  vsetvli t0, a0, e32, m4, tu, mu
  vfwmacc.vv v8, v16, v20, v0.t
  vfwmacc.vf v8, fa0, v20, v0.t
  vfwnmacc.vv v8, v16, v20, v0.t
  vfwnmacc.vf v8, fa0, v20, v0.t
  vfwmsac.vv v8, v16, v20, v0.t
  vfwmsac.vf v8, fa0, v20, v0.t
  vfwnmsac.vv v8, v16, v20, v0.t
  vfwnmsac.vf v8, fa0, v20, v0.t

  /* Unmasked forms beside them */
  vsetvli t0, a0, e32, m8, ta, ma
  vfmacc.vv v8, v16, v24
  vsetvli t0, a0, e32, m2, tu, mu
  vfwmacc.vf v8, fa0, v20

  program_exit
  skip_handler
  program_data
