// ============================================================================
// flu_merge_props.sv
// Merge failure report timing
// ============================================================================

module flu_merge_props (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_all_i,
    input logic fail_valid_o
);

  `include "flu_formal.svh"

  // A failure reported in the flush cycle of a restart would hand an entry
  // to the legacy path while fetch may still hold the restart request
  `FLU_PROVE(FailOutsideFlush_P, fail_valid_o -> !flush_all_i)

endmodule
