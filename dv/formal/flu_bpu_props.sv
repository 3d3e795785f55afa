// ============================================================================
// flu_bpu_props.sv
// Predictor correction timing seen at the FTQ
// ============================================================================

module flu_bpu_props
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [PredWindows-1:0] bp_alloc_valid_o,
    input logic                          bp_alloc_ready_i,
    input ftq_ptr_t                      bp_alloc_ftq_i,
    input logic                          bp1_update_valid_o,
    input bp_update_t                    bp1_update_o,
    input logic        [PredWindows-1:0] bp2_update_valid_o,
    input bp_update_t                    bp2_update_o      [PredWindows],
    input logic                          bp_restart_valid_i
);

  `include "flu_formal.svh"

  localparam int unsigned CountWidth = FtqIdxWidth + 1;

  typedef logic [CountWidth-1:0] count_t;

  function automatic count_t distance(ftq_ptr_t from, ftq_ptr_t to);
    return count_t'({to.wrap, to.idx} - {from.wrap, from.idx});
  endfunction

  function automatic ftq_ptr_t advance(ftq_ptr_t ptr, count_t step);
    return ftq_ptr_t'({ptr.wrap, ptr.idx} + step);
  endfunction

  function automatic logic in_span(ftq_ptr_t ptr, ftq_ptr_t low, ftq_ptr_t high);
    return distance(low, ptr) < distance(low, high);
  endfunction

  // --------------------------------------------------------------------------
  // Groups in BP1 and BP2
  // --------------------------------------------------------------------------

  // The same group model as the FTQ proof's assumptions Bp1OwnGroup_M and
  // Bp2OwnGroup_M, kept from the predictor's own ports.
  count_t   alloc_count;
  logic     bp2_overrides;
  logic     bp1_group_q;
  ftq_ptr_t bp1_base_q;
  count_t   bp1_count_q;
  logic     bp2_group_q;
  ftq_ptr_t bp2_base_q;
  count_t   bp2_count_q;
  logic     bp1_in_group;
  logic     bp2_in_group;

  always_comb begin
    alloc_count   = '0;
    bp2_overrides = 1'b0;
    bp2_in_group  = 1'b1;
    for (int k = 0; k < PredWindows; k++) begin
      if (bp_alloc_valid_o[k] && bp_alloc_ready_i) begin
        alloc_count = alloc_count + count_t'(1);
      end
      if (bp2_update_valid_o[k] && bp2_update_o[k].overrides) begin
        bp2_overrides = 1'b1;
      end
      if (bp2_update_valid_o[k] && !(bp2_group_q && (count_t'(k) < bp2_count_q)
                                     && (bp2_update_o[k].ftq == advance(bp2_base_q, count_t'(k))))) begin
        bp2_in_group = 1'b0;
      end
    end
  end

  assign bp1_in_group = bp1_group_q && bp1_update_o.overrides
                        && in_span(bp1_update_o.ftq, bp1_base_q, advance(bp1_base_q, bp1_count_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp1_group_q <= 1'b0;
      bp2_group_q <= 1'b0;
    end else begin
      bp1_group_q <= (alloc_count != '0);
      bp2_group_q <= bp1_group_q && !bp_restart_valid_i && !bp2_overrides;
    end
  end

  always_ff @(posedge clk_i) begin
    bp1_base_q  <= bp_alloc_ftq_i;
    bp1_count_q <= alloc_count;
    bp2_base_q  <= bp1_base_q;
    bp2_count_q <= bp1_count_q;
  end

  // --------------------------------------------------------------------------
  // Correction timing
  // --------------------------------------------------------------------------

  // A BP1 correction overrides an entry of the group allocated in the cycle
  // before, and BP2 window k names entry k of the group allocated two cycles
  // before. Neither comes in a restart cycle.
  `FLU_PROVE(Bp1OwnGroup_P, bp1_update_valid_o -> (bp1_in_group && !bp_restart_valid_i))
  `FLU_PROVE(Bp2OwnGroup_P, (bp2_update_valid_o != '0) -> (bp2_in_group && !bp_restart_valid_i))

  `FLU_REACH(Bp2Update_R, bp2_update_valid_o != '0)

endmodule
