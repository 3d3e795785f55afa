// ============================================================================
// flu_formal_reset.sv
// Reset in the first cycle of every proof
// ============================================================================

module flu_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  // Only the proofs read this module. Registers of the design start from any
  // value, and reset may assert again at any later cycle.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

endmodule
