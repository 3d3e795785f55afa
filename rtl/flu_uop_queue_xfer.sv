// ============================================================================
// flu_uop_queue_xfer.sv
// Rename transfer stage of loop detection
// ============================================================================

module flu_uop_queue_xfer
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
#(
    localparam int unsigned PtrWidth = $clog2(UqDepth)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input lb_fuse_off_t fuse_off_i,

    // --------------------------------------------------------------------------
    // Output register, seen at the rename transfer
    // --------------------------------------------------------------------------
    input logic        [RenameWidth-1:0] out_valid_i,
    input logic        [RenameWidth-1:0] out_xfer_i,
    input rename_uop_t                   out_uop_i     [RenameWidth],
    input lb_window_t                    out_window_i  [RenameWidth],
    input logic        [RenameWidth-1:0] out_final_i,
    input logic        [RenameWidth-1:0] out_rom_i,
    input logic                          out_replayed_i,
    input logic        [   PtrWidth-1:0] out_pos_i     [RenameWidth],
    input logic        [           63:0] head_i,

    // --------------------------------------------------------------------------
    // Flags and fields of the last transfer
    // --------------------------------------------------------------------------
    output logic       [RenameWidth-1:0] held_taken_o,
    output logic       [RenameWidth-1:0] seen_xfer_o,
    output logic       [RenameWidth-1:0] seen_taken_o,
    output logic                         arm_o,
    output logic                         arm_last_o,
    output logic                         arm_other_o,
    output vstate_t                      arm_vstate_o,
    output sp_delta_t                    arm_delta_o,
    output logic       [RenameWidth-1:0] closing_o,
    output vstate_t                      closing_vstate_o,
    output sp_delta_t                    closing_delta_o,
    output ftq_ptr_t                     closing_ftq_o,
    output logic       [RenameWidth-1:0] seen_forbidden_o,
    output logic       [RenameWidth-1:0] seen_fixed_o,
    output logic       [RenameWidth-1:0] seen_change_o,
    output logic       [RenameWidth-1:0] seen_gap_o,
    output logic       [RenameWidth-1:0] seen_skip_o,
    output logic       [RenameWidth-1:0] seen_carried_o,
    output logic       [RenameWidth-1:0] seen_final_o,
    output logic       [           63:0] seen_arm_target_o,
    output lb_window_t                   seen_window_o    [RenameWidth],
    output vstate_t                      seen_vstate_o    [RenameWidth],
    output sp_delta_t                    seen_delta_o     [RenameWidth],
    output logic       [   PtrWidth-1:0] seen_pos_o       [RenameWidth]
);

  `include "flu_assert.svh"

  typedef logic [PtrWidth-1:0] ptr_t;

  // Flags of each transferred uop
  logic     [RenameWidth-1:0] xfer_taken;
  logic     [RenameWidth-1:0] xfer_arm;
  logic     [RenameWidth-1:0] xfer_closing;
  logic     [RenameWidth-1:0] xfer_forbidden;
  logic     [RenameWidth-1:0] xfer_fixed;
  logic     [RenameWidth-1:0] xfer_change;
  logic     [RenameWidth-1:0] xfer_gap;
  logic     [RenameWidth-1:0] xfer_skip;
  logic     [RenameWidth-1:0] xfer_carried;
  logic     [           63:0] xfer_arm_target;
  ftq_ptr_t                   xfer_last_ftq_q;

  function automatic logic is_sync(uop_class_e cls, logic [OpWidth-1:0] op);
    return (cls == CLS_ALU) && (op == OP_SP_SYNC);
  endfunction

  function automatic logic is_vsetvl(uop_class_e cls, logic [OpWidth-1:0] op);
    return (cls == CLS_VSET) && (op == OP_VSETVL);
  endfunction

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_view
    ftq_ptr_t prev_ftq;

    if (slot == 0) begin : g_first
      assign prev_ftq = xfer_last_ftq_q;
    end else begin : g_rest
      assign prev_ftq = out_uop_i[slot-1].ftq;
    end

    assign held_taken_o[slot] = out_valid_i[slot] && out_uop_i[slot].pred_taken;
    assign xfer_taken[slot] = out_xfer_i[slot] && out_uop_i[slot].pred_taken;
    // A replayed branch arms nothing, because the entries after the replay
    // are those that the locked body does not predict
    assign xfer_arm[slot] = xfer_taken[slot] && !out_replayed_i &&
                            (out_uop_i[slot].pred_target <= out_uop_i[slot].pc);
    assign xfer_closing[slot] = xfer_arm[slot] && (out_uop_i[slot].pred_target == head_i);
    // Uops that every pass of their loop holds again
    assign xfer_fixed[slot] = out_xfer_i[slot] && (out_rom_i[slot] ||
        (out_uop_i[slot].uop.cls == CLS_FAULT) || is_vsetvl(
        out_uop_i[slot].uop.cls, out_uop_i[slot].uop.op
    ));
    assign xfer_forbidden[slot] = xfer_fixed[slot] || (out_xfer_i[slot] && (is_sync(
        out_uop_i[slot].uop.cls, out_uop_i[slot].uop.op
    ) || out_uop_i[slot].vstate.unknown || lb_fuse_off(
        out_uop_i[slot].uop.fuse, fuse_off_i
    ) || !out_final_i[slot]));
    assign xfer_change[slot] = out_uop_i[slot].ftq != prev_ftq;
    assign xfer_carried[slot] = out_uop_i[slot].uop.offset == offset_t'(-1);
    assign xfer_skip[slot] = xfer_carried[slot] && (out_uop_i[slot].ftq == ftq_inc(prev_ftq, 2));
    assign xfer_gap[slot] = (out_uop_i[slot].ftq != ftq_inc(prev_ftq, 1)) && !xfer_skip[slot];
  end

  always_comb begin
    xfer_arm_target = out_uop_i[0].pred_target;
    for (int slot = RenameWidth - 1; slot >= 0; slot--) begin
      if (xfer_arm[slot]) begin
        xfer_arm_target = out_uop_i[slot].pred_target;
      end
    end
  end

  logic       [RenameWidth-1:0] seen_xfer_q;
  logic       [RenameWidth-1:0] seen_taken_q;
  logic       [RenameWidth-1:0] seen_arm_q;
  logic       [RenameWidth-1:0] seen_closing_q;
  logic       [RenameWidth-1:0] seen_forbidden_q;
  logic       [RenameWidth-1:0] seen_fixed_q;
  logic       [RenameWidth-1:0] seen_change_q;
  logic       [RenameWidth-1:0] seen_gap_q;
  logic       [RenameWidth-1:0] seen_skip_q;
  logic       [RenameWidth-1:0] seen_carried_q;
  logic       [RenameWidth-1:0] seen_final_q;
  logic       [           63:0] seen_arm_target_q;
  lb_window_t                   seen_window_q     [RenameWidth];
  vstate_t                      seen_vstate_q     [RenameWidth];
  sp_delta_t                    seen_delta_q      [RenameWidth];
  ftq_ptr_t                     seen_ftq_q        [RenameWidth];
  ptr_t                         seen_pos_q        [RenameWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_xfer_q <= '0;
    end else begin
      seen_xfer_q <= out_xfer_i;
    end
  end

  // Payload is qualified by seen_xfer_q
  always_ff @(posedge clk_i) begin
    seen_taken_q      <= xfer_taken;
    seen_arm_q        <= xfer_arm;
    seen_closing_q    <= xfer_closing;
    seen_forbidden_q  <= xfer_forbidden;
    seen_fixed_q      <= xfer_fixed;
    seen_change_q     <= xfer_change;
    seen_gap_q        <= xfer_gap;
    seen_skip_q       <= xfer_skip;
    seen_carried_q    <= xfer_carried;
    seen_final_q      <= out_final_i;
    seen_arm_target_q <= xfer_arm_target;
    seen_window_q     <= out_window_i;
    seen_pos_q        <= out_pos_i;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      seen_vstate_q[slot] <= out_uop_i[slot].vstate;
      seen_delta_q[slot]  <= out_uop_i[slot].sp_delta;
      seen_ftq_q[slot]    <= out_uop_i[slot].ftq;
    end
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (out_xfer_i[slot]) begin
        xfer_last_ftq_q <= out_uop_i[slot].ftq;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Arming and closing branches
  // --------------------------------------------------------------------------

  // The arming branch ends its group when nothing transferred after it
  always_comb begin
    logic found;
    found        = 1'b0;
    arm_last_o   = 1'b1;
    arm_vstate_o = seen_vstate_q[0];
    arm_delta_o  = seen_delta_q[0];
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (found && seen_xfer_q[slot]) begin
        arm_last_o = 1'b0;
      end
      if (!found && seen_xfer_q[slot] && seen_arm_q[slot]) begin
        found        = 1'b1;
        arm_vstate_o = seen_vstate_q[slot];
        arm_delta_o  = seen_delta_q[slot];
      end
    end
  end

  assign arm_o       = |(seen_xfer_q & seen_arm_q);
  assign arm_other_o = |(seen_xfer_q & seen_arm_q & ~seen_closing_q);
  assign closing_o   = seen_xfer_q & seen_closing_q;

  always_comb begin
    closing_vstate_o = seen_vstate_q[0];
    closing_delta_o  = seen_delta_q[0];
    closing_ftq_o    = seen_ftq_q[0];
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (closing_o[slot]) begin
        closing_vstate_o = seen_vstate_q[slot];
        closing_delta_o  = seen_delta_q[slot];
        closing_ftq_o    = seen_ftq_q[slot];
      end
    end
  end

  // Outputs
  assign seen_xfer_o       = seen_xfer_q;
  assign seen_taken_o      = seen_taken_q;
  assign seen_forbidden_o  = seen_forbidden_q;
  assign seen_fixed_o      = seen_fixed_q;
  assign seen_change_o     = seen_change_q;
  assign seen_gap_o        = seen_gap_q;
  assign seen_skip_o       = seen_skip_q;
  assign seen_carried_o    = seen_carried_q;
  assign seen_final_o      = seen_final_q;
  assign seen_arm_target_o = seen_arm_target_q;
  assign seen_window_o     = seen_window_q;
  assign seen_vstate_o     = seen_vstate_q;
  assign seen_delta_o      = seen_delta_q;
  assign seen_pos_o        = seen_pos_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(XferOnlyHeld_A, (out_xfer_i & ~out_valid_i) == '0)

endmodule
