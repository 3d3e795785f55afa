// ============================================================================
// flu_trim_props.sv
// Trim stage outcome timing
// ============================================================================

module flu_trim_props (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_all_i,
    input logic done_o
);

  `include "flu_formal.svh"

  // The FTQ drops a restart request that fetch still holds only when the
  // trim stage reports after the restart's flush cycle
  `FLU_PROVE(DoneOutsideFlush_P, done_o -> !flush_all_i)

endmodule
