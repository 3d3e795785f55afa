// ============================================================================
// flu_formal_uc_off.sv
// Uop cache disabled in the FTQ proof
// ============================================================================

module flu_formal_uc_off
  import flu_pkg::*;
(
    input logic clk_i,
    input cfg_t cfg_i
);

  // The FTQ properties describe legacy delivery in order. The path choice has
  // its own unit test, so the proof keeps every entry on the legacy path.
  always_comb begin
    assume (cfg_i.uop_cache_off);
  end

  logic unused_clock;

  assign unused_clock = clk_i;

endmodule
