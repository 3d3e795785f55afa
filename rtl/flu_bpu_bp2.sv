// ============================================================================
// flu_bpu_bp2.sv
// BP2 final direction, targets, entries and L0 refresh
// ============================================================================

module flu_bpu_bp2
  import flu_pkg::*;
  import flu_bpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Group and tables from BP1
    input logic                        bp1_valid_i,
    input bp_group_t                   group_i,
    input btb_set_t                    set_i       [PredWindows],
    input way_pick_t                   pick_i      [PredWindows],
    input logic      [    Parcels-1:0] tage_hit_i  [PredWindows],
    input logic      [    Parcels-1:0] strong_i    [PredWindows],
    input logic      [WinIdxWidth-1:0] ind_window_i,
    input parcel_t                     ind_parcel_i,
    input logic                        ind_read_i,

    // Restart, RAS top and indirect target
    input logic                     restart_i,
    input logic   [RasPtrWidth-1:0] ras_ptr_i,
    input vaddr_t                   ras_top_i,
    input logic                     ind_hit_i,
    input vaddr_t                   ind_target_i,

    // Final entries
    output logic       [PredWindows-1:0] bp2_update_valid_o,
    output bp_update_t                   bp2_update_o      [PredWindows],
    output logic                         override_o,
    output vaddr_t                       target_o,
    output ghist_t                       next_ghist_o,

    // RAS operation
    output logic   ras_push_o,
    output logic   ras_pop_o,
    output vaddr_t ras_push_addr_o,

    // L0 BTB refresh, registered
    output logic         l0_inval_valid_o,
    output window_addr_t l0_inval_window_o,
    output parcel_t      l0_inval_parcel_o,
    output logic         l0_install_valid_o,
    output window_addr_t l0_install_window_o,
    output bp_end_t      l0_install_end_o
);

  `include "flu_assert.svh"

  localparam parcel_t LastParcel = parcel_t'(Parcels - 1);

  // --------------------------------------------------------------------------
  // BP2 registers
  // --------------------------------------------------------------------------

  // BP2 keeps the BP1 view of the group, cut after its end
  bp_group_t                   bp2_q;
  way_pick_t                   bp2_pick_q       [PredWindows];
  btb_set_t                    bp2_set_q        [PredWindows];
  logic      [    Parcels-1:0] bp2_tage_hit_q   [PredWindows];
  logic      [    Parcels-1:0] bp2_strong_q     [PredWindows];
  logic                        bp2_ind_read_q;
  logic      [WinIdxWidth-1:0] bp2_ind_window_q;
  parcel_t                     bp2_ind_parcel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp2_q          <= '0;
      bp2_ind_read_q <= 1'b0;
    end else begin
      bp2_q          <= group_i;
      bp2_ind_read_q <= ind_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bp1_valid_i) begin
      bp2_set_q        <= set_i;
      bp2_pick_q       <= pick_i;
      bp2_tage_hit_q   <= tage_hit_i;
      bp2_strong_q     <= strong_i;
      bp2_ind_window_q <= ind_window_i;
      bp2_ind_parcel_q <= ind_parcel_i;
    end
  end

  // --------------------------------------------------------------------------
  // BP2: TAGE, indirect target, final entries
  // --------------------------------------------------------------------------

  window_addr_t                      bp2_window     [PredWindows];
  window_addr_t                      bp2_after;
  way_pick_t                         bp2_pick       [PredWindows];
  bp_end_t                           bp2_end;
  logic                              bp2_override;
  logic                              bp2_end_ind;
  ghist_t                            bp2_next_ghist;
  bp_meta_fields_t                   bp2_meta       [PredWindows];

  logic            [PredWindows-1:0] bp2_group;
  logic            [PredWindows-1:0] bp2_final;

  assign bp2_group = group_mask(bp2_q.last);

  for (genvar window = 0; window < PredWindows; window++) begin : g_bp2_window
    assign bp2_window[window] = bp2_q.pc[VaWidth-1:WindowLsb] + WindowAddrWidth'(window);

    always_comb begin
      bp2_pick[window]       = bp2_pick_q[window];
      bp2_pick[window].found = bp2_pick_q[window].found && bp2_group[window];
    end
  end

  assign bp2_after = window_at(bp2_window, bp2_q.last) + 1'b1;

  always_comb begin
    parcel_t  parcel;
    cf_type_e cf;
    target_t  target;
    parcel = '0;
    cf = CF_NONE;
    target = '0;
    bp2_end = '{
        taken: 1'b0,
        window: bp2_q.last,
        parcel: LastParcel,
        cf: CF_NONE,
        target: window_base(bp2_after)
    };
    bp2_end_ind = 1'b0;
    for (int window = PredWindows - 1; window >= 0; window--) begin
      if (bp2_pick[window].found) begin
        parcel         = bp2_pick[window].parcel;
        cf             = onehot_way(bp2_set_q[window], bp2_pick[window].onehot).cf;
        target         = onehot_way(bp2_set_q[window], bp2_pick[window].onehot).target;
        bp2_end.taken  = 1'b1;
        bp2_end.window = WinIdxWidth'(window);
        bp2_end.parcel = parcel;
        bp2_end.cf     = cf;
        bp2_end.target = target_to_vaddr(target);
        bp2_end_ind    = 1'b0;
        if ((cf == CF_RET) && bp2_q.ras_on) begin
          bp2_end.target = ras_top_i;
        end else if (is_indirect(
                cf
            ) && bp2_q.ind_on && bp2_ind_read_q && ind_hit_i &&
                (bp2_ind_window_q == WinIdxWidth'(window)) && (bp2_ind_parcel_q == parcel)) begin
          bp2_end.target = ind_target_i;
          bp2_end_ind    = 1'b1;
        end
      end
    end
    if (!bp2_q.tables_valid) begin
      bp2_end     = bp2_q.pred;
      bp2_end_ind = 1'b0;
    end
  end

  // Each way is compared with the BP1 end and the L0 end in parallel with
  // the search, and the picked way's result is selected one-hot, because
  // the compare after the target select is too slow for the override.
  logic   [PredWindows-1:0] bp2_found_each;
  logic   [PredWindows-1:0] bp2_end_onehot;
  logic   [    BtbWays-1:0] bp2_way_onehot       [PredWindows];
  logic   [    BtbWays-1:0] bp2_way_differs      [PredWindows];
  logic   [    BtbWays-1:0] bp2_way_differs_l0   [PredWindows];
  logic                     bp2_found;
  logic                     bp2_taken_differs;
  logic                     bp2_taken_differs_l0;
  logic                     ras_equals_pred;
  logic                     ras_equals_l0;
  logic                     ind_equals_pred;
  logic                     ind_equals_l0;
  ghist_t                   bp2_shifted          [PredWindows];

  assign ras_equals_pred = (ras_top_i == bp2_q.pred.target);
  assign ras_equals_l0   = (ras_top_i == bp2_q.l0.target);
  assign ind_equals_pred = (ind_target_i == bp2_q.pred.target);
  assign ind_equals_l0   = (ind_target_i == bp2_q.l0.target);

  for (genvar window = 0; window < PredWindows; window++) begin : g_bp2_compare
    logic [WinIdxWidth-1:0] window_id;

    assign window_id = WinIdxWidth'(window);
    assign bp2_found_each[window] = bp2_pick[window].found;
    assign bp2_end_onehot[window] = bp2_found_each[window]
        && ((bp2_found_each & PredWindows'((1 << window) - 1)) == '0);
    assign bp2_shifted[window] = bp2_q.ghist << (window + 1);

    for (genvar way = 0; way < BtbWays; way++) begin : g_way
      parcel_t  way_parcel;
      cf_type_e way_cf;
      vaddr_t   way_target;
      logic     from_ras;
      logic     from_ind;
      logic     target_equals_pred;
      logic     target_equals_l0;

      assign way_parcel = bp2_set_q[window][way].parcel;
      assign way_cf = bp2_set_q[window][way].cf;
      assign way_target = target_to_vaddr(bp2_set_q[window][way].target);
      assign bp2_way_onehot[window][way] = bp2_pick[window].onehot[way];
      assign from_ras = (way_cf == CF_RET) && bp2_q.ras_on;
      assign from_ind = is_indirect(
          way_cf
      ) && bp2_q.ind_on && bp2_ind_read_q && ind_hit_i && (bp2_ind_window_q == window_id) &&
          (bp2_ind_parcel_q == way_parcel);

      always_comb begin
        if (from_ras) begin
          target_equals_pred = ras_equals_pred;
          target_equals_l0   = ras_equals_l0;
        end else if (from_ind) begin
          target_equals_pred = ind_equals_pred;
          target_equals_l0   = ind_equals_l0;
        end else begin
          target_equals_pred = (way_target == bp2_q.pred.target);
          target_equals_l0   = (way_target == bp2_q.l0.target);
        end
      end

      assign bp2_way_differs[window][way] = (window_id != bp2_q.pred.window)
          || !bp2_q.pred.taken || (way_parcel != bp2_q.pred.parcel)
          || (way_cf != bp2_q.pred.cf) || !target_equals_pred;
      assign bp2_way_differs_l0[window][way] = (window_id != bp2_q.l0.window)
          || !bp2_q.l0.taken || (way_parcel != bp2_q.l0.parcel)
          || (way_cf != bp2_q.l0.cf) || !target_equals_l0;
    end
  end

  always_comb begin
    bp2_found            = 1'b0;
    bp2_taken_differs    = 1'b0;
    bp2_taken_differs_l0 = 1'b0;
    for (int window = 0; window < PredWindows; window++) begin
      bp2_found = bp2_found || bp2_found_each[window];
      bp2_taken_differs = bp2_taken_differs || (bp2_end_onehot[window]
          && |(bp2_way_onehot[window] & bp2_way_differs[window]));
      bp2_taken_differs_l0 = bp2_taken_differs_l0 || (bp2_end_onehot[window]
          && |(bp2_way_onehot[window] & bp2_way_differs_l0[window]));
    end
  end

  assign bp2_override = bp2_q.valid && !restart_i && bp2_q.tables_valid
      && (bp2_found ? bp2_taken_differs
                    : (bp2_q.pred.taken || (bp2_q.pred.window != bp2_q.last)));

  // History after an override, which always has the tables
  always_comb begin
    bp2_next_ghist = GhistWidth'(bp2_found);
    for (int window = 0; window < PredWindows; window++) begin
      if (bp2_found ? bp2_end_onehot[window] : (bp2_q.last == WinIdxWidth'(window))) begin
        bp2_next_ghist = bp2_next_ghist | bp2_shifted[window];
      end
    end
  end

  assign bp2_final          = group_mask(bp2_end.window);
  assign bp2_update_valid_o = {PredWindows{bp2_q.valid && !restart_i}} & bp2_final;

  for (genvar window = 0; window < PredWindows; window++) begin : g_bp2_update
    logic is_end;

    assign is_end = (WinIdxWidth'(window) == bp2_end.window);

    always_comb begin
      bp2_meta[window] = '0;
      bp2_meta[window].tables_valid = bp2_q.tables_valid;
      bp2_meta[window].l0_hit       = is_end && bp2_q.l0.taken
          && (bp2_q.l0.window == WinIdxWidth'(window));
      bp2_meta[window].btb_hit = is_end && bp2_q.tables_valid && bp2_end.taken;
      bp2_meta[window].tage_on = bp2_q.tage_on;
      bp2_meta[window].tage_hit     = is_end && bp2_q.tables_valid
          && bp2_tage_hit_q[window][bp2_end.parcel];
      bp2_meta[window].ind_on = bp2_q.ind_on;
      bp2_meta[window].ind_hit = is_end && bp2_end_ind;
      bp2_meta[window].ras_on = bp2_q.ras_on;
      bp2_meta[window].confident = bp2_q.tables_valid ? bp2_strong_q[window] : '0;
      bp2_meta[window].pred_end = is_end ? bp2_end.parcel : LastParcel;
      bp2_meta[window].pred_taken = is_end && bp2_end.taken;
      bp2_meta[window].pred_target = is_end ? bp2_end.target[PredTargetBits:1] :
          window_base(bp2_window[window] + 1'b1) [PredTargetBits:1];

      bp2_update_o[window].ftq = ftq_inc(bp2_q.ftq, (FtqIdxWidth + 1)'(window));
      bp2_update_o[window].window.pc = (window == 0) ? bp2_q.pc : window_base(bp2_window[window]);
      bp2_update_o[window].window.end_parcel = is_end ? bp2_end.parcel : LastParcel;
      bp2_update_o[window].window.taken = is_end && bp2_end.taken;
      bp2_update_o[window].window.cf = is_end ? bp2_end.cf : CF_NONE;
      bp2_update_o[window].window.target = is_end ? bp2_end.target :
          window_base(bp2_window[window] + 1'b1);
      bp2_update_o[window].overrides = is_end && bp2_override;
      bp2_update_o[window].ckpt.ghist = bp2_q.ghist << window;
      bp2_update_o[window].ckpt.ras_ptr = ras_ptr_i;
      bp2_update_o[window].ckpt.ras_top = ras_top_i;
      bp2_update_o[window].meta = bp_meta_t'(bp2_meta[window]);
    end
  end

  // Return address stack follows the final prediction
  assign ras_push_o = bp2_q.valid && !restart_i && bp2_q.ras_on && bp2_end.taken && is_call(
      bp2_end.cf
  );
  assign ras_pop_o = bp2_q.valid && !restart_i && bp2_q.ras_on && bp2_end.taken
      && (bp2_end.cf == CF_RET);
  assign ras_push_addr_o = window_base(
      window_at(bp2_window, bp2_end.window)
  ) + vaddr_t'({bp2_end.parcel, 1'b0}) + vaddr_t'(2);

  // --------------------------------------------------------------------------
  // L0 BTB refresh from BP2
  // --------------------------------------------------------------------------

  // Drop an L0 branch that BP2 found not taken. A branch beyond an earlier
  // taken end was never evaluated and stays.
  logic l0_inval_d;
  logic l0_install_d;

  assign l0_inval_d = bp2_q.valid && !restart_i && bp2_q.tables_valid && bp2_q.l0.taken
      && (bp2_end.window == bp2_q.l0.window)
      && (!bp2_end.taken || (bp2_end.parcel > bp2_q.l0.parcel));
  assign l0_install_d = bp2_q.valid && !restart_i && bp2_q.tables_valid && bp2_q.l0_on
      && bp2_found && (!bp2_q.l0.taken || bp2_taken_differs_l0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l0_inval_valid_o   <= 1'b0;
      l0_install_valid_o <= 1'b0;
    end else begin
      l0_inval_valid_o   <= l0_inval_d;
      l0_install_valid_o <= l0_install_d;
    end
  end

  // The data is loaded every cycle and used only with its valid
  always_ff @(posedge clk_i) begin
    l0_inval_window_o   <= window_at(bp2_window, bp2_q.l0.window);
    l0_inval_parcel_o   <= bp2_q.l0.parcel;
    l0_install_window_o <= window_at(bp2_window, bp2_end.window);
    l0_install_end_o    <= bp2_end;
  end

  assign override_o   = bp2_override;
  assign target_o     = bp2_end.target;
  assign next_ghist_o = bp2_next_ghist;

  // The first parcel was applied in BP1
  logic unused_first;
  assign unused_first = ^bp2_q.first_parcel;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(Bp2Contiguous_A, ((bp2_update_valid_o + 1'b1) & bp2_update_valid_o) == '0)
  `FLU_ASSERT(EndWithinGroup_A, bp2_q.valid |-> (bp2_end.window <= bp2_q.last))
  `FLU_ASSERT(Bp2Known_A, bp2_update_valid_o[0] |-> !$isunknown(bp2_update_o[0]))

endmodule
