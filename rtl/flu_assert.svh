// ============================================================================
// flu_assert.svh
// Assertion macros used by every module
// ============================================================================

`ifndef FLU_ASSERT_SVH
`define FLU_ASSERT_SVH

// Every macro samples on clk_i and is disabled while rst_ni is low. The
// macros expand to nothing in synthesis.
`ifndef SYNTHESIS

`define FLU_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define FLU_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define FLU_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define FLU_ASSERT_KNOWN(name, sig) \
  `FLU_ASSERT(name, !$isunknown(sig))

`define FLU_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end

`else

`define FLU_ASSERT(name, prop)
`define FLU_ASSUME(name, prop)
`define FLU_COVER(name, prop)
`define FLU_ASSERT_KNOWN(name, sig)
`define FLU_ASSERT_INIT(name, expr)

`endif

`endif
