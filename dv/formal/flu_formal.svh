// ============================================================================
// flu_formal.svh
// Property macros shared by the proofs and the simulator
// ============================================================================

`ifndef FLU_FORMAL_SVH
`define FLU_FORMAL_SVH

// The proof reads each property as a clocked assertion of one expression,
// with reset folded into the expression. The simulator reads the concurrent
// form of the same property. FLU_PROVE_SVA gives a temporal form for the
// simulator where one reads better than the ghost-register form.
`ifdef SYNTHESIS

`define FLU_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) (!rst_ni || (expr)));

`define FLU_PROVE_SVA(name, expr, sva)  `FLU_PROVE(name, expr)

`define FLU_REQUIRE(name, expr) \
  name: assume property (@(posedge clk_i) (!rst_ni || (expr)));

`define FLU_REACH(name, expr) \
  name: cover property (@(posedge clk_i) (rst_ni && (expr)));

`else

`define FLU_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: property %s failed", `"name`");

`define FLU_PROVE_SVA(name, expr, sva) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) sva) \
    else $error("%m: property %s failed", `"name`");

// In simulation an input assumption is checked like an assertion
`define FLU_REQUIRE(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: input assumption %s failed", `"name`");

`define FLU_REACH(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

`endif

`endif
