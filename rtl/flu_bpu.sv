// ============================================================================
// flu_bpu.sv
// Three-window branch predictor, BP0 to BP2
// ============================================================================

module flu_bpu
  import flu_pkg::*;
  import flu_bpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Provisional entries in BP0
    output logic       [PredWindows-1:0] bp_alloc_valid_o,
    output bp_window_t                   bp_alloc_o      [PredWindows],
    input  logic                         bp_alloc_ready_i,
    input  ftq_ptr_t                     bp_alloc_ftq_i,

    // Corrections
    output logic                         bp1_update_valid_o,
    output bp_update_t                   bp1_update_o,
    output logic       [PredWindows-1:0] bp2_update_valid_o,
    output bp_update_t                   bp2_update_o      [PredWindows],

    // Restart after a flush
    input logic        bp_restart_valid_i,
    input bp_restart_t bp_restart_i,

    // Training at retire
    input  logic      bp_train_valid_i,
    input  bp_train_t bp_train_i,
    output logic      bp_train_ready_o,

    // Events and status
    output logic bp1_override_o,
    output logic bp2_override_o,
    output logic sweep_busy_o
);

  `include "flu_assert.svh"

  localparam logic [WinIdxWidth-1:0] LastWindow = WinIdxWidth'(PredWindows - 1);
  localparam parcel_t LastParcel = parcel_t'(Parcels - 1);
  localparam int unsigned ShiftWidth = $clog2(PredWindows + 1);

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  logic                           alive_q;
  logic                           active_q;
  logic                           active_d;
  vaddr_t                         pc_q;
  vaddr_t                         pc_d;
  logic                           stale_start_q;
  logic                           stale_start_d;
  ghist_t                         ghist;
  ghist_t                         ghist_base_q;
  ghist_t                         ghist_base_d;
  logic         [ ShiftWidth-1:0] ghist_shift_q;
  logic         [ ShiftWidth-1:0] ghist_shift_d;
  logic                           ghist_taken_q;
  logic                           ghist_taken_d;
  bp_group_t                      bp1_q;
  bp_group_t                      bp1_d;
  bp_group_t                      bp2_d;

  logic                           sweep_busy_q;
  logic         [ SweepWidth-1:0] sweep_row_q;

  logic                           restart;
  logic                           fire;
  logic                           table_read;
  logic                           steal;
  logic                           bp1_override;
  logic                           bp2_override;

  logic                           l0_inval_q;
  window_addr_t                   l0_inval_window_q;
  parcel_t                        l0_inval_parcel_q;
  logic                           l0_install_q;
  window_addr_t                   l0_install_window_q;
  bp_end_t                        l0_install_end_q;

  logic         [RasPtrWidth-1:0] ras_ptr;
  vaddr_t                         ras_top;
  vaddr_t                         ras_next_top;
  logic                           ras_push;
  logic                           ras_pop;
  vaddr_t                         ras_push_addr;

  assign restart      = bp_restart_valid_i;
  assign sweep_busy_o = sweep_busy_q;

  // --------------------------------------------------------------------------
  // Table sweep after reset
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q      <= 1'b0;
      sweep_busy_q <= 1'b1;
      sweep_row_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      if (sweep_busy_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
        if (sweep_row_q == '1) begin
          sweep_busy_q <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Update buffer
  // --------------------------------------------------------------------------

  localparam int unsigned TrainPtrWidth = $clog2(TrainDepth);

  bp_train_t                           train_q        [TrainDepth];
  logic            [TrainPtrWidth-1:0] train_head_q;
  logic            [TrainPtrWidth-1:0] train_tail_q;
  logic            [  TrainPtrWidth:0] train_count_q;
  upd_phase_e                          phase_q;
  upd_phase_e                          phase_d;

  bp_train_t                           head;
  bp_meta_fields_t                     head_meta;
  bp_meta_fields_t                     train_meta;
  logic                                train_full;
  logic                                train_needed;
  logic                                train_push;
  logic                                retire_push;
  logic                                clear_push;
  logic                                clear_valid_q;
  vaddr_t                              clear_pc_q;
  bp_train_t                           clear_record;
  logic                                train_pop;
  logic                                head_valid;
  logic            [    BankWidth-1:0] head_bank;
  logic                                head_needs_ind;
  logic                                bank_conflict;
  logic                                bank_free;
  logic                                ind_read;
  logic                                ind_may_read;
  logic                                ind_steal;
  logic                                upd_read;
  logic                                upd_write;

  assign train_full = (train_count_q == (TrainPtrWidth + 1)'(TrainDepth));
  assign bp_train_ready_o = alive_q && (!train_full || sweep_busy_q);
  assign train_meta = bp_meta_fields_t'(bp_train_i.meta);

  // Entries predicted right by saturated counters change no table. The
  // prediction is compared with the record because decode cuts an entry
  // without marking it mispredicted.
  always_comb begin
    logic end_changed;
    end_changed = (bp_train_i.taken != train_meta.pred_taken)
        || (bp_train_i.taken && ((bp_train_i.end_parcel != train_meta.pred_end)
                                 || (bp_train_i.target[PredTargetBits:1]
                                     != train_meta.pred_target)));
    train_needed = bp_train_i.mispredict || end_changed ||
        |(conditional_mask(bp_train_i) & ~train_meta.confident) ||
        (bp_train_i.taken && (bp_train_i.cf != CF_NONE) && !train_meta.btb_hit) ||
        (bp_train_i.taken && is_indirect(bp_train_i.cf) && !train_meta.ind_hit);
  end

  // The buffer waits during the sweep, and a record that finds it full then
  // is taken and dropped. Holding it back would stop the queue's retire and
  // with it every restart until the sweep ends.
  assign retire_push = bp_train_valid_i && bp_train_ready_o && train_needed && !train_full;
  assign clear_push  = clear_valid_q && !retire_push && !train_full;
  assign train_push  = retire_push || clear_push;

  // A restart at a stale start parcel leaves a record without transfers that
  // ends at that parcel, so the merge clears the BTB ways there. It waits for
  // a cycle in which retire pushes nothing, and a later one replaces it.
  always_comb begin
    clear_record            = '0;
    clear_record.pc         = clear_pc_q;
    clear_record.end_parcel = clear_pc_q[WindowLsb-1:1];
    clear_record.cf         = CF_NONE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_valid_q <= 1'b0;
    end else if (restart && bp_restart_i.stale_start) begin
      clear_valid_q <= 1'b1;
    end else if (clear_push) begin
      clear_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (restart && bp_restart_i.stale_start) begin
      clear_pc_q <= bp_restart_i.pc;
    end
  end

  assign head = train_q[train_head_q];
  assign head_meta = bp_meta_fields_t'(head.meta);
  assign head_valid = (train_count_q != '0) && !sweep_busy_q;
  assign head_bank = window_bank(head.pc[VaWidth-1:WindowLsb]);
  assign head_needs_ind = head.taken && is_indirect(
      head.cf
  ) && (head.mispredict || !head_meta.ind_hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_head_q  <= '0;
      train_tail_q  <= '0;
      train_count_q <= '0;
      phase_q       <= UPD_READ;
    end else begin
      phase_q <= phase_d;
      if (train_push) begin
        train_tail_q <= train_tail_q + 1'b1;
      end
      if (train_pop) begin
        train_head_q <= train_head_q + 1'b1;
      end
      train_count_q <= train_count_q + (TrainPtrWidth + 1)'(train_push)
          - (TrainPtrWidth + 1)'(train_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_push) begin
      train_q[train_tail_q] <= retire_push ? bp_train_i : clear_record;
    end
  end

  // --------------------------------------------------------------------------
  // Update engine
  // --------------------------------------------------------------------------

  // The engine reads the rows of one bank, merges the record in the next
  // cycle, and writes them back in a later cycle. Both steps use a cycle in
  // which BP0 does not read that bank. A full buffer takes the cycle from BP0,
  // but never a restart cycle, because that would add a cycle to the
  // mispredict path.
  logic                 bp0_wants_read;
  logic [BankWidth-1:0] bp0_bank;

  assign bank_conflict = bp0_wants_read && ((head_bank - bp0_bank) < BankWidth'(PredWindows));
  assign steal = train_full && head_valid && (phase_q != UPD_CALC) && bank_conflict && !restart;
  assign bank_free = !bank_conflict || steal;
  assign ind_steal = train_full && head_valid && (phase_q == UPD_WRITE) && head_needs_ind;

  assign upd_read = head_valid && (phase_q == UPD_READ) && bank_free;
  assign upd_write = head_valid && (phase_q == UPD_WRITE) && bank_free
      && (!head_needs_ind || !ind_may_read);
  assign train_pop = upd_write;

  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      UPD_READ:  if (upd_read) phase_d = UPD_CALC;
      UPD_CALC:  phase_d = UPD_WRITE;
      UPD_WRITE: if (upd_write) phase_d = UPD_READ;
      default:   phase_d = UPD_READ;
    endcase
  end

  // --------------------------------------------------------------------------
  // BP0: next PC, L0 lookup, provisional entries
  // --------------------------------------------------------------------------

  logic                           bp0_valid;
  vaddr_t                         bp0_pc;
  logic                           bp0_stale;
  ghist_t                         bp0_ghist;
  ghist_t                         restart_ghist;
  window_addr_t                   bp0_window    [PredWindows];
  window_addr_t                   bp0_next      [PredWindows];
  window_addr_t                   bp0_after;
  window_addr_t                   run_window    [PredWindows+1];
  window_addr_t                   restart_window[PredWindows+1];
  logic         [WinIdxWidth-1:0] bp0_last;
  bp_end_t                        bp0_end;
  logic                           l0_on;
  logic                           l0_hit;
  logic         [WinIdxWidth-1:0] l0_window;
  parcel_t                        l0_parcel;
  cf_type_e                       l0_cf;
  vaddr_t                         l0_target;

  assign restart_ghist = bp_restart_i.apply ? {bp_restart_i.ckpt.ghist[GhistWidth-2:0],
                                               bp_restart_i.taken}
                                            : bp_restart_i.ckpt.ghist;

  assign bp0_valid = active_q || restart;
  assign bp0_pc = restart ? bp_restart_i.pc : pc_q;
  assign bp0_stale = restart ? bp_restart_i.stale_start : stale_start_q;

  // First parcel of window 0 for BP1, added up on both sides of the late
  // restart select
  logic [ParcelWidth:0] run_first_parcel;
  logic [ParcelWidth:0] restart_first_parcel;
  logic [ParcelWidth:0] bp0_first_parcel;

  assign run_first_parcel     = {1'b0, pc_q[WindowLsb-1:1]} + (ParcelWidth + 1)'(stale_start_q);
  assign restart_first_parcel = {1'b0, bp_restart_i.pc[WindowLsb-1:1]}
                                + (ParcelWidth + 1)'(bp_restart_i.stale_start);
  assign bp0_first_parcel     = restart ? restart_first_parcel : run_first_parcel;
  assign bp0_ghist = restart ? restart_ghist : ghist;
  assign bp0_bank = window_bank(bp0_window[0]);
  // The tables are read whether or not the queue takes the group, because
  // the queue's ready waits for this cycle's overrides and would hold back
  // the macro enables.
  assign bp0_wants_read = bp0_valid && !sweep_busy_q;
  assign table_read = bp0_wants_read && !steal;
  assign l0_on = !cfg_i.l0_btb_off;

  // Window addresses of both PCs, picked after the adders, because the
  // restart valid arrives late
  for (genvar window = 0; window <= PredWindows; window++) begin : g_bp0_window
    assign run_window[window]     = pc_q[VaWidth-1:WindowLsb] + WindowAddrWidth'(window);
    assign restart_window[window] = bp_restart_i.pc[VaWidth-1:WindowLsb]
                                    + WindowAddrWidth'(window);
    if (window < PredWindows) begin : g_group
      assign bp0_window[window] = restart ? restart_window[window] : run_window[window];
      assign bp0_next[window]   = restart ? restart_window[window+1] : run_window[window+1];
    end
  end
  assign bp0_after = bp0_next[PredWindows-1];

  flu_l0_btb u_l0_btb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_enable_i (l0_on),
      .lookup_window_i (pc_q[VaWidth-1:WindowLsb]),
      .lookup_start_i  (pc_q[WindowLsb-1:1]),
      .lookup_stale_i  (stale_start_q),
      .restart_i       (restart),
      .restart_window_i(bp_restart_i.pc[VaWidth-1:WindowLsb]),
      .restart_start_i (bp_restart_i.pc[WindowLsb-1:1]),
      .restart_stale_i (bp_restart_i.stale_start),
      .hit_o           (l0_hit),
      .hit_window_o    (l0_window),
      .hit_parcel_o    (l0_parcel),
      .hit_cf_o        (l0_cf),
      .hit_target_o    (l0_target),
      .inval_valid_i   (l0_inval_q),
      .inval_window_i  (l0_inval_window_q),
      .inval_parcel_i  (l0_inval_parcel_q),
      .install_valid_i (l0_install_q),
      .install_window_i(l0_install_window_q),
      .install_parcel_i(l0_install_end_q.parcel),
      .install_cf_i    (l0_install_end_q.cf),
      .install_target_i(l0_install_end_q.target)
  );

  always_comb begin
    if (l0_hit) begin
      bp0_end = '{
          taken: 1'b1,
          window: l0_window,
          parcel: l0_parcel,
          cf: l0_cf,
          target: l0_target
      };
    end else begin
      bp0_end = '{
          taken: 1'b0,
          window: LastWindow,
          parcel: LastParcel,
          cf: CF_NONE,
          target: window_base(bp0_after)
      };
    end
  end

  assign bp0_last = bp0_end.window;
  assign fire = bp0_valid && bp_alloc_ready_i && !steal && !bp1_override && !bp2_override;

  assign bp_alloc_valid_o = {PredWindows{fire}} & group_mask(bp0_last);

  for (genvar window = 0; window < PredWindows; window++) begin : g_alloc
    logic is_last;

    assign is_last = (WinIdxWidth'(window) == bp0_last);

    always_comb begin
      bp_alloc_o[window].pc = (window == 0) ? bp0_pc : window_base(bp0_window[window]);
      bp_alloc_o[window].end_parcel = is_last ? bp0_end.parcel : LastParcel;
      bp_alloc_o[window].taken = is_last && bp0_end.taken;
      bp_alloc_o[window].cf = is_last ? bp0_end.cf : CF_NONE;
      bp_alloc_o[window].target = (is_last && bp0_end.taken) ? bp0_end.target :
          window_base(bp0_next[window]);
    end
  end

  always_comb begin
    bp1_d              = '0;
    bp1_d.valid        = fire;
    bp1_d.tables_valid = table_read;
    bp1_d.pc           = bp0_pc;
    bp1_d.first_parcel = bp0_first_parcel;
    bp1_d.ftq          = bp_alloc_ftq_i;
    bp1_d.last         = bp0_last;
    bp1_d.pred         = bp0_end;
    bp1_d.l0           = bp0_end;
    bp1_d.ghist        = bp0_ghist;
    bp1_d.l0_on        = l0_on;
    bp1_d.tage_on      = !cfg_i.tage_off;
    bp1_d.ind_on       = !cfg_i.ind_off;
    bp1_d.ras_on       = !cfg_i.ras_off;
  end

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  btb_set_t                   btb_set    [PredWindows];
  logic         [BtbWays-1:0] btb_hit    [PredWindows];
  logic         [Parcels-1:0] bim_taken  [PredWindows];
  logic         [Parcels-1:0] tage_taken [PredWindows];
  logic         [Parcels-1:0] tage_hit   [PredWindows];
  logic         [Parcels-1:0] bim_strong [PredWindows];
  logic         [Parcels-1:0] tage_strong[PredWindows];
  window_addr_t               ind_window;
  parcel_t                    ind_parcel;
  ghist_t                     ind_ghist;
  logic                       ind_hit;
  vaddr_t                     ind_target;

  flu_btb u_btb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (table_read),
      .read_window_i(bp0_window),
      .set_o        (btb_set),
      .hit_o        (btb_hit),
      .upd_read_i   (upd_read),
      .upd_write_i  (upd_write),
      .upd_train_i  (head),
      .sweep_i      (sweep_busy_q),
      .sweep_row_i  (sweep_row_q)
  );

  flu_tage u_tage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (table_read),
      .read_window_i(bp0_window),
      .read_ghist_i (bp0_ghist),
      .bim_taken_o  (bim_taken),
      .tage_taken_o (tage_taken),
      .tage_hit_o   (tage_hit),
      .bim_strong_o (bim_strong),
      .tage_strong_o(tage_strong),
      .upd_read_i   (upd_read),
      .upd_write_i  (upd_write),
      .upd_train_i  (head),
      .sweep_i      (sweep_busy_q),
      .sweep_row_i  (sweep_row_q)
  );

  flu_ind_pred u_ind_pred (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (ind_read),
      .read_window_i(ind_window),
      .read_parcel_i(ind_parcel),
      .read_ghist_i (ind_ghist),
      .hit_o        (ind_hit),
      .target_o     (ind_target),
      .write_i      (upd_write && head_needs_ind),
      .write_train_i(head),
      .sweep_i      (sweep_busy_q),
      .sweep_row_i  (sweep_row_q)
  );

  flu_ras u_ras (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_i             (ras_push),
      .push_addr_i        (ras_push_addr),
      .pop_i              (ras_pop),
      .ptr_o              (ras_ptr),
      .top_o              (ras_top),
      .next_top_o         (ras_next_top),
      .restore_i          (restart),
      .restore_ptr_i      (bp_restart_i.ckpt.ras_ptr),
      .restore_top_i      (bp_restart_i.ckpt.ras_top),
      .restore_push_i     (bp_restart_i.apply && bp_restart_i.taken && is_call(bp_restart_i.cf)),
      .restore_push_addr_i(bp_restart_i.return_addr),
      .restore_pop_i      (bp_restart_i.apply && (bp_restart_i.cf == CF_RET))
  );

  // --------------------------------------------------------------------------
  // BP1: main BTB and bimodal
  // --------------------------------------------------------------------------

  window_addr_t                   bp1_window     [PredWindows];
  window_addr_t                   bp1_after;
  logic         [    BtbWays-1:0] bp1_way_valid  [PredWindows];
  way_pick_t                      bp1_pick       [PredWindows];
  bp_end_t                        bp1_end;
  ghist_t                         bp1_next_ghist;

  logic         [PredWindows-1:0] bp1_group;

  assign bp1_group = group_mask(bp1_q.last);

  for (genvar window = 0; window < PredWindows; window++) begin : g_bp1_window
    assign bp1_window[window] = bp1_q.pc[VaWidth-1:WindowLsb] + WindowAddrWidth'(window);

    for (genvar way = 0; way < BtbWays; way++) begin : g_way
      assign bp1_way_valid[window][way] = bp1_q.tables_valid && btb_hit[window][way]
          && bp1_group[window]
          && ((window != 0) || ({1'b0, btb_set[window][way].parcel} >= bp1_q.first_parcel));
    end

    assign bp1_pick[window] = first_taken(
        btb_set[window], bp1_way_valid[window], bim_taken[window]
    );
  end

  assign bp1_after = window_at(bp1_window, bp1_q.last) + 1'b1;

  always_comb begin
    parcel_t  parcel;
    cf_type_e cf;
    target_t  target;
    parcel = '0;
    cf = CF_NONE;
    target = '0;
    bp1_end = '{
        taken: 1'b0,
        window: bp1_q.last,
        parcel: LastParcel,
        cf: CF_NONE,
        target: window_base(bp1_after)
    };
    for (int window = PredWindows - 1; window >= 0; window--) begin
      if (bp1_pick[window].found) begin
        parcel         = bp1_pick[window].parcel;
        cf             = onehot_way(btb_set[window], bp1_pick[window].onehot).cf;
        target         = onehot_way(btb_set[window], bp1_pick[window].onehot).target;
        bp1_end.taken  = 1'b1;
        bp1_end.window = WinIdxWidth'(window);
        bp1_end.parcel = parcel;
        bp1_end.cf     = cf;
        bp1_end.target = ((cf == CF_RET) && bp1_q.ras_on) ? ras_next_top : target_to_vaddr(target);
      end
    end
    if (!bp1_q.tables_valid) begin
      bp1_end = bp1_q.pred;
    end
  end

  // Each way is compared with the BP0 end in parallel with the search, and
  // the picked way's result is selected one-hot, as in BP2.
  logic [PredWindows-1:0] bp1_found_each;
  logic [PredWindows-1:0] bp1_end_onehot;
  logic [    BtbWays-1:0] bp1_way_differs [PredWindows];
  logic                   bp1_differs;
  logic                   next_top_equals_pred;

  assign next_top_equals_pred = (ras_next_top == bp1_q.pred.target);

  for (genvar window = 0; window < PredWindows; window++) begin : g_bp1_compare
    assign bp1_found_each[window] = bp1_pick[window].found;
    assign bp1_end_onehot[window] = bp1_found_each[window]
        && ((bp1_found_each & PredWindows'((1 << window) - 1)) == '0);

    for (genvar way = 0; way < BtbWays; way++) begin : g_way
      logic target_equals;

      assign target_equals = ((btb_set[window][way].cf == CF_RET) && bp1_q.ras_on)
          ? next_top_equals_pred
          : (target_to_vaddr(btb_set[window][way].target) == bp1_q.pred.target);
      assign bp1_way_differs[window][way] = (WinIdxWidth'(window) != bp1_q.pred.window)
          || !bp1_q.pred.taken || (btb_set[window][way].parcel != bp1_q.pred.parcel)
          || (btb_set[window][way].cf != bp1_q.pred.cf) || !target_equals;
    end
  end

  always_comb begin
    bp1_differs = bp1_q.pred.taken || (bp1_q.pred.window != bp1_q.last);
    if (bp1_found_each != '0) begin
      bp1_differs = 1'b0;
      for (int window = 0; window < PredWindows; window++) begin
        bp1_differs = bp1_differs || (bp1_end_onehot[window]
            && |(bp1_pick[window].onehot & bp1_way_differs[window]));
      end
    end
    if (!bp1_q.tables_valid) begin
      bp1_differs = 1'b0;
    end
  end

  assign bp1_override = bp1_q.valid && !restart && !bp2_override && bp1_differs;
  assign bp1_next_ghist = (bp1_q.ghist << (bp1_end.window + 1'b1)) | GhistWidth'(bp1_end.taken);

  // The engine's indirect write waits for a cycle in which BP1 has no
  // indirect way, because the end itself is found too late to gate the
  // table enables.
  always_comb begin
    ind_may_read = 1'b0;
    for (int window = 0; window < PredWindows; window++) begin
      for (int way = 0; way < BtbWays; way++) begin
        ind_may_read = ind_may_read || (bp1_way_valid[window][way]
                                        && is_indirect(btb_set[window][way].cf));
      end
    end
    ind_may_read = ind_may_read && bp1_q.valid && bp1_q.ind_on && !restart && !ind_steal;
  end

  // Indirect lookup for the end found here
  assign ind_read   = bp1_q.valid && bp1_q.tables_valid && bp1_q.ind_on && !restart && !ind_steal
      && bp1_end.taken && is_indirect(
      bp1_end.cf
  );
  assign ind_window = window_at(bp1_window, bp1_end.window);
  assign ind_parcel = bp1_end.parcel;
  assign ind_ghist = bp1_q.ghist << bp1_end.window;

  // Entry pointers of the three windows, ahead of the late end select
  ftq_ptr_t bp1_window_ftq[PredWindows];

  for (genvar window = 0; window < PredWindows; window++) begin : g_bp1_ftq
    assign bp1_window_ftq[window] = ftq_inc(bp1_q.ftq, (FtqIdxWidth + 1)'(window));
  end

  always_comb begin
    bp1_update_valid_o = bp1_override;
    bp1_update_o = '0;
    bp1_update_o.ftq = ftq_at(bp1_window_ftq, bp1_end.window);
    bp1_update_o.window.pc = (bp1_end.window == '0) ? bp1_q.pc :
        window_base(window_at(bp1_window, bp1_end.window));
    bp1_update_o.window.end_parcel = bp1_end.parcel;
    bp1_update_o.window.taken = bp1_end.taken;
    bp1_update_o.window.cf = bp1_end.cf;
    bp1_update_o.window.target = bp1_end.target;
    bp1_update_o.overrides = 1'b1;
    bp1_update_o.ckpt.ghist = bp1_q.ghist << bp1_end.window;
    bp1_update_o.ckpt.ras_ptr = ras_ptr;
    bp1_update_o.ckpt.ras_top = ras_top;
  end

  // The final direction is known here, so the first taken way of every
  // window under it is found in BP1 and only masked by the group in BP2.
  // This keeps the search off the BP2 override.
  way_pick_t                  final_pick       [PredWindows];

  for (genvar window = 0; window < PredWindows; window++) begin : g_final_pick
    assign final_pick[window] = first_taken(
        btb_set[window],
        bp1_way_valid[window],
        bp1_q.tage_on ? tage_taken[window] : bim_taken[window]
    );
  end

  // --------------------------------------------------------------------------
  // BP2: TAGE, indirect target, final entries
  // --------------------------------------------------------------------------

  logic [Parcels-1:0] bp1_strong[PredWindows];
  vaddr_t             bp2_target;
  ghist_t             bp2_next_ghist;

  always_comb begin
    bp2_d       = bp1_q;
    bp2_d.valid = bp1_q.valid && !restart && !bp2_override;
    bp2_d.last  = bp1_end.window;
    bp2_d.pred  = bp1_end;
  end

  for (genvar window = 0; window < PredWindows; window++) begin : g_strong
    assign bp1_strong[window] = bp1_q.tage_on ? tage_strong[window] : bim_strong[window];
  end

  flu_bpu_bp2 u_bp2 (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .bp1_valid_i        (bp1_q.valid),
      .group_i            (bp2_d),
      .set_i              (btb_set),
      .pick_i             (final_pick),
      .tage_hit_i         (tage_hit),
      .strong_i           (bp1_strong),
      .ind_window_i       (bp1_end.window),
      .ind_parcel_i       (bp1_end.parcel),
      .ind_read_i         (ind_read),
      .restart_i          (restart),
      .ras_ptr_i          (ras_ptr),
      .ras_top_i          (ras_top),
      .ind_hit_i          (ind_hit),
      .ind_target_i       (ind_target),
      .bp2_update_valid_o (bp2_update_valid_o),
      .bp2_update_o       (bp2_update_o),
      .override_o         (bp2_override),
      .target_o           (bp2_target),
      .next_ghist_o       (bp2_next_ghist),
      .ras_push_o         (ras_push),
      .ras_pop_o          (ras_pop),
      .ras_push_addr_o    (ras_push_addr),
      .l0_inval_valid_o   (l0_inval_q),
      .l0_inval_window_o  (l0_inval_window_q),
      .l0_inval_parcel_o  (l0_inval_parcel_q),
      .l0_install_valid_o (l0_install_q),
      .l0_install_window_o(l0_install_window_q),
      .l0_install_end_o   (l0_install_end_q)
  );

  // --------------------------------------------------------------------------
  // Pipeline state
  // --------------------------------------------------------------------------

  // The history of a fired group is shifted at its next read. Only the
  // shift and the bit to insert are registered, because the L0 hit window
  // that sets the shift arrives late and would reach all 64 history bits.
  assign ghist = (ghist_base_q << ghist_shift_q) | GhistWidth'(ghist_taken_q);

  always_comb begin
    active_d      = active_q || restart;
    pc_d          = bp0_pc;
    stale_start_d = bp0_stale && !fire;
    ghist_base_d  = bp0_ghist;
    ghist_shift_d = '0;
    ghist_taken_d = 1'b0;
    if (bp2_override) begin
      pc_d          = bp2_target;
      stale_start_d = 1'b0;
      ghist_base_d  = bp2_next_ghist;
    end else if (bp1_override) begin
      pc_d          = bp1_end.target;
      stale_start_d = 1'b0;
      ghist_base_d  = bp1_next_ghist;
    end else if (fire) begin
      pc_d          = bp0_end.target;
      ghist_shift_d = ShiftWidth'(bp0_last) + 1'b1;
      ghist_taken_d = bp0_end.taken;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      pc_q           <= '0;
      stale_start_q  <= 1'b0;
      ghist_base_q   <= '0;
      ghist_shift_q  <= '0;
      ghist_taken_q  <= 1'b0;
      bp1_q          <= '0;
    end else begin
      active_q       <= active_d;
      pc_q           <= pc_d;
      stale_start_q  <= stale_start_d;
      ghist_base_q   <= ghist_base_d;
      ghist_shift_q  <= ghist_shift_d;
      ghist_taken_q  <= ghist_taken_d;
      bp1_q          <= bp1_d;
    end
  end

  assign bp1_override_o = bp1_override;
  assign bp2_override_o = bp2_override;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.uop_cache_off, cfg_i.loop_buffer_off, cfg_i.fusion_off,
                           cfg_i.sp_tracker_off, cfg_i.prefetch_off, cfg_i.fuse_pair_off,
                           bp_restart_i.next_ftq, head_meta, train_meta, l0_install_end_q.window,
                           l0_install_end_q.taken};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(AllocContiguous_A, ((bp_alloc_valid_o + 1'b1) & bp_alloc_valid_o) == '0)
  `FLU_ASSERT(AllocNeedsReady_A, |bp_alloc_valid_o |-> bp_alloc_ready_i)
  `FLU_ASSERT(Bp1OverridesOnly_A, bp1_update_valid_o |-> bp1_update_o.overrides)
  `FLU_ASSERT(NoAllocWhileOverride_A, (bp1_override || bp2_override) |-> !(|bp_alloc_valid_o))
  `FLU_ASSERT(IdleUntilRestart_A, !active_q |-> !(|bp_alloc_valid_o) || restart)
  `FLU_ASSERT(TrainCountInRange_A, train_count_q <= (TrainPtrWidth + 1)'(TrainDepth))
  `FLU_ASSERT(TrainPopNeedsEntry_A, train_pop |-> (train_count_q != '0))
  `FLU_ASSERT(StealOnlyWhenFull_A, steal |-> train_full)
  `FLU_ASSERT(AllocKnown_A, |bp_alloc_valid_o |-> !$isunknown(bp_alloc_o[0]))
  `FLU_ASSERT(RestartKnown_A, restart |-> !$isunknown(bp_restart_i.pc))
  `FLU_ASSERT(RestartPointer_A,
              (restart && |bp_alloc_valid_o) |-> (bp_alloc_ftq_i == bp_restart_i.next_ftq))
  `FLU_ASSERT(Bp1CompareMatches_A, bp1_q.valid |-> (bp1_differs == end_differs(bp1_end, bp1_q.pred)))
  `FLU_ASSERT(GhistTakenShifts_A, ghist_taken_q |-> (ghist_shift_q != '0))
  `FLU_ASSERT(StaleStartBp0_A,
              (fire && bp0_stale)
              |-> !(bp0_end.taken && (bp0_end.window == '0)
                    && (bp0_end.parcel == bp0_pc[WindowLsb-1:1])))
  `FLU_ASSERT(FirstParcelBp1_A,
              (bp1_q.valid && bp1_end.taken && (bp1_end.window == '0))
              |-> ({1'b0, bp1_end.parcel} >= bp1_q.first_parcel))
  `FLU_COVER(Bp1Override_C, bp1_override)
  `FLU_COVER(Bp2Override_C, bp2_override)
  `FLU_COVER(Steal_C, steal)

endmodule
