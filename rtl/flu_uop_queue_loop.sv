// ============================================================================
// flu_uop_queue_loop.sv
// Loop detection, locked entries and replay control
// ============================================================================

module flu_uop_queue_loop
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
#(
    localparam int unsigned PtrWidth   = $clog2(UqDepth),
    localparam int unsigned CountWidth = PtrWidth + 1,
    localparam int unsigned BankLog    = $clog2(DeliverWidth)
) (
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Control
    // --------------------------------------------------------------------------
    input logic         flush_all_i,
    input logic         decode_redirect_i,
    input logic         path_idle_i,
    input logic         disable_i,
    input lb_fuse_off_t fuse_off_i,
    input logic         single_step_i,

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
    input logic        [ CountWidth-1:0] queue_used_i,

    // --------------------------------------------------------------------------
    // Queue load
    // --------------------------------------------------------------------------
    input  logic                       load_i,
    output logic                       detect_cut_o,
    output logic                       backward_cut_o,
    output logic                       hold_o,
    output logic                       lock_o,
    output logic                       replay_o,
    output logic                       replay_next_o,
    output logic                       block_writes_o,
    output logic     [RenameWidth-1:0] replay_valid_o,
    output logic     [    BankLog-1:0] replay_bank_o    [ RenameWidth],
    output logic     [RenameWidth-1:0] replay_port_b_o,
    output ftq_ptr_t                   replay_ftq_o     [ RenameWidth],
    output logic     [   PtrWidth-1:0] replay_base_o,
    output logic     [ UqRowWidth-1:0] replay_row_next_o[DeliverWidth],
    output logic                       start_o,

    // --------------------------------------------------------------------------
    // FTQ side
    // --------------------------------------------------------------------------
    output logic                       lb_lock_valid_o,
    output ftq_ptr_t                   lb_lock_ftq_o,
    output vstate_t                    lb_lock_vstate_o,
    output sp_delta_t                  lb_lock_sp_delta_o,
    input  logic      [LoopStream-1:0] lb_entry_valid_i,
    input  lb_entry_t                  lb_entry_i      [LoopStream],
    output logic      [           1:0] lb_entry_take_o,
    output logic                       lb_exit_valid_o,
    output lb_exit_t                   lb_exit_o,
    output logic                       lb_active_o
);

  `include "flu_assert.svh"

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [LoopEntryWidth-1:0] entry_idx_t;
  typedef logic [LoopEntryWidth:0] entry_count_t;
  typedef logic [LoopUopWidth-1:0] body_idx_t;
  typedef logic [LoopLenWidth-1:0] body_len_t;
  typedef logic [2:0] slot_count_t;

  // Room for one partial group past the body limit
  localparam int unsigned IterWidth = LoopLenWidth + 1;
  typedef logic [IterWidth-1:0] iter_count_t;

  typedef enum logic [2:0] {
    LB_IDLE,
    LB_RECORD,
    LB_COMPARE,
    LB_REPLAY,
    LB_EXIT
  } lb_state_e;

  lb_state_e                      state_q;
  lb_state_e                      state_d;

  // The replay flag drives the queue's selects, so it is a flop of its own
  logic                           replay_q;

  // --------------------------------------------------------------------------
  // Transfer stage
  // --------------------------------------------------------------------------

  // The uops that transfer to rename are reduced to a few flags and the
  // fields of their entries, and detection works on them in the next cycle.
  // Its lock decision is therefore one cycle after the closing transfer.
  logic         [           63:0] head_now;
  logic                           arm_now;
  logic                           arm;
  logic         [           63:0] arm_target;
  logic                           enabled;
  logic         [RenameWidth-1:0] held_taken;

  logic         [           63:0] head_pc_q;
  logic                           refused_q;
  vstate_t                        start_vstate_q;
  sp_delta_t                      start_delta_q;
  iter_count_t                    uops_q;
  entry_count_t                   entries_q;
  lb_window_t                     last_window_q;
  logic                           last_lead_q;
  logic                           last_final_q;
  vstate_t                        last_vstate_q;
  sp_delta_t                      last_delta_q;

  logic         [RenameWidth-1:0] seen_xfer;
  logic         [RenameWidth-1:0] seen_taken;
  logic         [RenameWidth-1:0] closing;
  logic                           group_closing;
  logic                           arm_last;
  logic                           arm_other;
  vstate_t                        arm_vstate;
  sp_delta_t                      arm_delta;
  vstate_t                        closing_vstate;
  sp_delta_t                      closing_delta;
  ftq_ptr_t                       closing_ftq;
  logic         [RenameWidth-1:0] seen_forbidden;
  logic         [RenameWidth-1:0] seen_fixed;
  logic         [RenameWidth-1:0] seen_change;
  logic         [RenameWidth-1:0] seen_gap;
  logic         [RenameWidth-1:0] seen_skip;
  logic         [RenameWidth-1:0] seen_carried;
  logic         [RenameWidth-1:0] seen_final;
  logic         [           63:0] seen_arm_target;
  lb_window_t                     seen_window     [RenameWidth];
  vstate_t                        seen_vstate     [RenameWidth];
  sp_delta_t                      seen_delta      [RenameWidth];
  ptr_t                           seen_pos        [RenameWidth];

  // A head found in this cycle is compared at once
  assign head_now = arm_now ? arm_target : head_pc_q;

  flu_uop_queue_xfer u_xfer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fuse_off_i       (fuse_off_i),
      .out_valid_i      (out_valid_i),
      .out_xfer_i       (out_xfer_i),
      .out_uop_i        (out_uop_i),
      .out_window_i     (out_window_i),
      .out_final_i      (out_final_i),
      .out_rom_i        (out_rom_i),
      .out_replayed_i   (out_replayed_i),
      .out_pos_i        (out_pos_i),
      .head_i           (head_now),
      .held_taken_o     (held_taken),
      .seen_xfer_o      (seen_xfer),
      .seen_taken_o     (seen_taken),
      .arm_o            (arm),
      .arm_last_o       (arm_last),
      .arm_other_o      (arm_other),
      .arm_vstate_o     (arm_vstate),
      .arm_delta_o      (arm_delta),
      .closing_o        (closing),
      .closing_vstate_o (closing_vstate),
      .closing_delta_o  (closing_delta),
      .closing_ftq_o    (closing_ftq),
      .seen_forbidden_o (seen_forbidden),
      .seen_fixed_o     (seen_fixed),
      .seen_change_o    (seen_change),
      .seen_gap_o       (seen_gap),
      .seen_skip_o      (seen_skip),
      .seen_carried_o   (seen_carried),
      .seen_final_o     (seen_final),
      .seen_arm_target_o(seen_arm_target),
      .seen_window_o    (seen_window),
      .seen_vstate_o    (seen_vstate),
      .seen_delta_o     (seen_delta),
      .seen_pos_o       (seen_pos)
  );

  // --------------------------------------------------------------------------
  // Detection view
  // --------------------------------------------------------------------------

  logic [RenameWidth-1:0] taken_end;
  logic [RenameWidth-1:0] forbidden;
  logic [RenameWidth-1:0] boundary;
  logic [RenameWidth-1:0] entry_start;
  logic [RenameWidth-1:0] gap;
  logic [RenameWidth-1:0] lead;
  logic [RenameWidth-1:0] slot_lead;
  logic                   any_xfer;

  assign any_xfer  = |seen_xfer;
  assign taken_end = seen_xfer & seen_taken;
  assign forbidden = seen_xfer & seen_forbidden;

  // An FTQ pointer that skips one entry, with a carried-in first uop,
  // follows an entry without uops. The first entry of an iteration is
  // checked against the closing branch of the one before.
  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_detect
    assign entry_start[slot] = seen_xfer[slot] && seen_change[slot];
    assign boundary[slot] = entry_start[slot] && ((slot != 0) || (uops_q != '0));
    assign gap[slot] = entry_start[slot] && seen_gap[slot];
    assign lead[slot] = entry_start[slot] && seen_skip[slot];
  end

  // Entry of each slot follows an entry without uops
  always_comb begin
    logic current;
    current = last_lead_q;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (entry_start[slot]) begin
        current = seen_skip[slot];
      end
      slot_lead[slot] = current;
    end
  end

  // --------------------------------------------------------------------------
  // Entry closes of one group
  // --------------------------------------------------------------------------

  // Close 0 is the last uop of the previous group, closes 1 to 6 are the
  // slots. A close ends an entry at that uop.
  localparam int unsigned Closes = RenameWidth + 1;

  logic         [Closes-1:0] close;
  lb_locked_t                close_entry   [     Closes];
  logic         [Closes-1:0] close_final;
  entry_count_t              close_idx     [     Closes];
  iter_count_t               close_body_idx[     Closes];
  iter_count_t               slot_body_idx [RenameWidth];
  slot_count_t               xfer_count;
  entry_count_t              close_count;

  always_comb begin
    close[0]                   = boundary[0];
    close_entry[0].window      = last_window_q;
    close_entry[0].after_empty = last_lead_q;
    close_entry[0].carry_out   = seen_carried[0] && !seen_skip[0];
    close_entry[0].vstate      = last_vstate_q;
    close_entry[0].sp_delta    = last_delta_q;
    close_final[0]             = last_final_q;
    close_body_idx[0]          = uops_q - iter_count_t'(1);

    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (slot < RenameWidth - 1) begin
        close[slot+1] = boundary[slot+1] || closing[slot];
        close_entry[slot+1].carry_out = boundary[slot+1] && !closing[slot] &&
                                        seen_carried[slot+1] && !seen_skip[slot+1];
      end else begin
        close[slot+1]                 = closing[slot];
        close_entry[slot+1].carry_out = 1'b0;
      end
      close_entry[slot+1].window      = seen_window[slot];
      close_entry[slot+1].after_empty = slot_lead[slot];
      close_entry[slot+1].vstate      = seen_vstate[slot];
      close_entry[slot+1].sp_delta    = seen_delta[slot];
      close_final[slot+1]             = seen_final[slot];
    end

    xfer_count = '0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      slot_body_idx[slot]    = uops_q + iter_count_t'(xfer_count);
      close_body_idx[slot+1] = slot_body_idx[slot];
      if (seen_xfer[slot]) begin
        xfer_count = xfer_count + 1'b1;
      end
    end

    close_count = '0;
    for (int index = 0; index < Closes; index++) begin
      close_idx[index] = entries_q + close_count;
      if (close[index]) begin
        close_count = close_count + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Locked entries
  // --------------------------------------------------------------------------

  entry_count_t                   table_count_q;
  body_len_t                      body_len_q;
  logic         [LoopMaxUops-1:0] end_mask_q;
  logic         [LoopMaxUops-1:0] lead_mask_q;
  ptr_t                           head_pos_q;
  ptr_t                           head_pos_d;

  logic         [     Closes-1:0] close_match;
  logic         [     Closes-1:0] close_in_range;
  logic         [     Closes-1:0] table_match;
  lb_locked_t                     locked_row     [TableBanks];
  lb_locked_t                     locked_head    [ TableHead];
  logic         [LoopEntries-1:0] after_empty;
  entry_idx_t                     stream_base;
  entry_idx_t                     table_read_base;
  entry_idx_t                     pick_idx;
  lb_locked_t                     pick;

  for (genvar index = 0; index < Closes; index++) begin : g_compare
    assign close_in_range[index] = close_idx[index] < entry_count_t'(LoopEntries);
    assign close_match[index]    = table_match[index] && (close_idx[index] < table_count_q);
  end

  // Compare reads the rows of the entries it checks, the replay those of the
  // stream entries that follow
  assign table_read_base = (state_q == LB_COMPARE) ? entry_idx_t'(entries_q) : stream_base;

  flu_uop_queue_table u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      ((state_q == LB_RECORD) && any_xfer),
      .base_i       (entries_q),
      .entry_valid_i(close & close_in_range),
      .entry_idx_i  (close_idx),
      .entry_i      (close_entry),
      .entry_match_o(table_match),
      .read_base_i  (table_read_base),
      .row_o        (locked_row),
      .head_o       (locked_head),
      .after_empty_o(after_empty),
      .pick_idx_i   (pick_idx),
      .pick_o       (pick)
  );

  // --------------------------------------------------------------------------
  // Iteration checks
  // --------------------------------------------------------------------------

  logic group_bad;
  logic group_mismatch;

  assign group_closing = |closing;

  assign arm_target = seen_arm_target;
  assign arm_now    = (state_q == LB_IDLE) && arm && enabled && !refused_q;
  iter_count_t  iter_uops;
  entry_count_t iter_entries;
  logic         state_equal;
  logic         room;

  // A fusion disable bit that turns on stops the loop buffer as the disable
  // bit does, until detection is idle again, because the body can hold that
  // pair fused. The stop is registered, since an entry allocated in the
  // cycle of the change reaches the stream a cycle later.
  lb_fuse_off_t fuse_off_q;
  logic         fuse_stop_q;
  logic         stop;

  assign stop    = disable_i || fuse_stop_q;
  assign enabled = !stop && !single_step_i;

  always_comb begin
    group_bad      = 1'b0;
    group_mismatch = 1'b0;

    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (forbidden[slot] || gap[slot]) begin
        group_bad = 1'b1;
      end
    end

    for (int index = 0; index < Closes; index++) begin
      if (close[index] && (!close_in_range[index] || !close_final[index])) begin
        group_bad = 1'b1;
      end
      if (close[index] && !close_match[index]) begin
        group_mismatch = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Carry chains
  // --------------------------------------------------------------------------

  // The replay loads an entry with a carry-out only when the rest of its
  // chain and the entry that ends the chain are among the LoopStream entries
  // it compares, so a body with a longer chain is never locked. An entry
  // without uops counts as an entry with a carry-out.
  localparam int unsigned ChainWidth = $clog2(LoopStream);
  typedef logic [ChainWidth-1:0] chain_t;
  localparam chain_t ChainMax = chain_t'(LoopStream - 1);

  chain_t chain_q;
  chain_t chain_d;
  logic   chain_long;

  always_comb begin
    chain_d    = chain_q;
    chain_long = 1'b0;
    for (int index = 0; index < Closes; index++) begin
      if (close[index]) begin
        if (close_entry[index].after_empty) begin
          chain_long = chain_long || (chain_d == ChainMax);
          chain_d    = (chain_d == ChainMax) ? ChainMax : chain_d + chain_t'(1);
        end
        if (close_entry[index].carry_out) begin
          chain_long = chain_long || (chain_d == ChainMax);
          chain_d    = (chain_d == ChainMax) ? ChainMax : chain_d + chain_t'(1);
        end else begin
          chain_d = '0;
        end
      end
    end
  end

  assign iter_uops    = uops_q + iter_count_t'(xfer_count);
  assign iter_entries = entries_q + close_count;
  assign state_equal  = (closing_vstate == start_vstate_q) && (closing_delta == start_delta_q);
  assign room         = (queue_used_i + CountWidth'(iter_uops)) <= CountWidth'(UqDepth);

  // --------------------------------------------------------------------------
  // Refused head
  // --------------------------------------------------------------------------

  // A body that every pass would refuse again keeps its head in head_pc_q,
  // and arming and the rename cut stay off while branches to it repeat.
  // Another arming branch, a redirect or a mode change drops it. No uop
  // count does, because a body of more than 64 uops shows no branch to its
  // head within 64 uops. A state change is refused only from a known vtype,
  // because a vtype that resolves changes the state once. An iteration with a
  // backward branch to another target holds an inner loop, and is not
  // refused, so that the inner loop's next branch arms at once.
  logic refuse;
  logic refuse_record;
  logic refused_end;
  logic inner_q;

  assign refuse_record = !group_bad && (chain_long || (iter_uops > iter_count_t'(LoopMaxUops)) ||
                                        (group_closing && !state_equal && !start_vstate_q.unknown));
  assign refuse        = any_xfer && !inner_q && !arm_other &&
                         (((state_q == LB_RECORD) && refuse_record) ||
                          ((state_q inside {LB_RECORD, LB_COMPARE}) && (|(seen_xfer & seen_fixed))));
  assign refused_end = any_xfer && arm_other;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  logic           lock_now;
  logic           lock_pulse_q;
  ftq_ptr_t       lock_ftq_q;
  logic     [1:0] lock_age_q;
  logic           drained_q;
  ftq_ptr_t       body_ftq;
  logic           exit_now;

  // First entry after the closing branch, where the replay starts
  assign body_ftq = ftq_inc(closing_ftq, 1);

  // Storage position of the body head, from the compared iteration
  always_comb begin
    head_pos_d = head_pos_q;
    if ((state_q == LB_COMPARE) && any_xfer && (uops_q == '0)) begin
      head_pos_d = seen_pos[0];
    end
  end

  assign lock_now = (state_q == LB_COMPARE) && any_xfer && group_closing &&
                    !group_bad && !group_mismatch && state_equal && enabled && room &&
                    !flush_all_i && !decode_redirect_i &&
                    (iter_uops == iter_count_t'(body_len_q)) && (iter_entries == table_count_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LB_IDLE: begin
        if (any_xfer && arm && arm_last && enabled && !refused_q) begin
          state_d = LB_RECORD;
        end
      end
      LB_RECORD: begin
        if (any_xfer && (group_bad || chain_long || (iter_uops > iter_count_t'(LoopMaxUops)))) begin
          state_d = LB_IDLE;
        end else if (any_xfer && group_closing) begin
          state_d = state_equal ? LB_COMPARE : LB_IDLE;
        end
      end
      LB_COMPARE: begin
        if (lock_now) begin
          state_d = LB_REPLAY;
        end else if (any_xfer && (group_bad || group_mismatch || group_closing ||
                                  (iter_uops > iter_count_t'(body_len_q)))) begin
          state_d = LB_IDLE;
        end
      end
      LB_REPLAY: begin
        if (exit_now) begin
          state_d = LB_EXIT;
        end
      end
      LB_EXIT: begin
        if (drained_q) begin
          state_d = LB_IDLE;
        end
      end
      default: begin
        state_d = LB_IDLE;
      end
    endcase

    // Detection restarts on anything that changes the path or the mode
    if ((state_q inside {LB_RECORD, LB_COMPARE}) && (decode_redirect_i || !enabled)) begin
      state_d = LB_IDLE;
    end
    if (flush_all_i) begin
      state_d = LB_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LB_IDLE;
      uops_q        <= '0;
      entries_q     <= '0;
      chain_q       <= '0;
      table_count_q <= '0;
      body_len_q    <= '0;
      head_pos_q    <= '0;
      lock_pulse_q  <= 1'b0;
      lock_age_q    <= '0;
      drained_q     <= 1'b0;
      end_mask_q    <= '0;
      lead_mask_q   <= '0;
      replay_q      <= 1'b0;
      fuse_off_q    <= '0;
      fuse_stop_q   <= 1'b0;
      refused_q     <= 1'b0;
      inner_q       <= 1'b0;
    end else begin
      if (flush_all_i || decode_redirect_i || !enabled || (refused_q && refused_end)) begin
        refused_q <= 1'b0;
      end else if (refuse) begin
        refused_q <= 1'b1;
      end

      if (state_q == LB_IDLE) begin
        inner_q <= 1'b0;
      end else if (any_xfer && arm_other) begin
        inner_q <= 1'b1;
      end

      state_q      <= state_d;
      fuse_off_q   <= fuse_off_i;
      fuse_stop_q  <= ((fuse_off_i & ~fuse_off_q) != '0) ||
                      (fuse_stop_q && (state_q != LB_IDLE));
      replay_q     <= state_d == LB_REPLAY;
      lock_pulse_q <= lock_now;

      // Iteration counters, restarted at every branch to the head
      if (flush_all_i || (state_q == LB_IDLE) || (any_xfer && group_closing)) begin
        uops_q    <= '0;
        entries_q <= '0;
        chain_q   <= '0;
      end else if (any_xfer) begin
        uops_q    <= iter_uops;
        entries_q <= iter_entries;
        chain_q   <= chain_d;
      end

      if ((state_q == LB_RECORD) && (state_d == LB_COMPARE)) begin
        table_count_q <= iter_entries;
        body_len_q    <= body_len_t'(iter_uops);
        end_mask_q    <= '0;
        lead_mask_q   <= '0;
      end

      // Body head and entry ends, from the compared iteration
      head_pos_q <= head_pos_d;
      if ((state_q == LB_COMPARE) && any_xfer) begin
        for (int index = 0; index < Closes; index++) begin
          if (close[index] && (close_body_idx[index] < iter_count_t'(LoopMaxUops))) begin
            end_mask_q[body_idx_t'(close_body_idx[index])] <= 1'b1;
          end
        end
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (lead[slot] && (slot_body_idx[slot] < iter_count_t'(LoopMaxUops))) begin
            lead_mask_q[body_idx_t'(slot_body_idx[slot])] <= 1'b1;
          end
        end
      end

      // The dropped path drains before the exit restarts it
      if (!(state_q inside {LB_REPLAY, LB_EXIT})) begin
        lock_age_q <= '0;
        drained_q  <= 1'b0;
      end else begin
        if (lock_age_q != 2'd3) begin
          lock_age_q <= lock_age_q + 2'd1;
        end
        if ((lock_age_q == 2'd3) && path_idle_i) begin
          drained_q <= 1'b1;
        end
      end
    end
  end

  // Payload registers are qualified by the state
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (seen_xfer[slot]) begin
        last_window_q <= seen_window[slot];
        last_lead_q   <= slot_lead[slot];
        last_final_q  <= seen_final[slot];
        last_vstate_q <= seen_vstate[slot];
        last_delta_q  <= seen_delta[slot];
      end
    end

    if ((state_q == LB_IDLE) && any_xfer && arm && !refused_q) begin
      head_pc_q <= arm_target;
    end

    if (state_q == LB_IDLE) begin
      start_vstate_q <= arm_vstate;
      start_delta_q  <= arm_delta;
    end

    if (state_q == LB_COMPARE) begin
      lock_ftq_q <= body_ftq;
    end
  end

  // --------------------------------------------------------------------------
  // Replay
  // --------------------------------------------------------------------------

  logic compare;

  assign compare = state_q == LB_COMPARE;

  flu_uop_queue_replay u_replay (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .replay_i         (replay_q),
      .start_i          (lock_pulse_q),
      .setup_ftq_valid_i(compare),
      .setup_ftq_i      (body_ftq),
      .locked_row_i     (locked_row),
      .locked_head_i    (locked_head),
      .after_empty_i    (after_empty),
      .pick_i           (pick),
      .pick_idx_o       (pick_idx),
      .stream_base_o    (stream_base),
      .locked_count_i   (table_count_q),
      .body_len_i       (body_len_q),
      .end_mask_i       (end_mask_q),
      .lead_mask_i      (lead_mask_q),
      .head_pos_i       (head_pos_q),
      .head_pos_next_i  (head_pos_d),
      .load_i           (load_i),
      .disable_i        (stop),
      .replay_valid_o   (replay_valid_o),
      .replay_bank_o    (replay_bank_o),
      .replay_port_b_o  (replay_port_b_o),
      .replay_ftq_o     (replay_ftq_o),
      .replay_base_o    (replay_base_o),
      .replay_row_next_o(replay_row_next_o),
      .lb_entry_valid_i (lb_entry_valid_i),
      .lb_entry_i       (lb_entry_i),
      .lb_entry_take_o  (lb_entry_take_o),
      .exit_o           (exit_now),
      .exit_record_o    (lb_exit_o)
  );

  assign start_o = lock_pulse_q;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign detect_cut_o = state_q inside {LB_RECORD, LB_COMPARE};
  assign backward_cut_o = (state_q == LB_IDLE) && enabled && !refused_q;
  // A short compared iteration can close before the state has left record,
  // so nothing is loaded while a taken end is held or in the transfer stage
  assign hold_o = (state_q inside {LB_RECORD, LB_COMPARE}) && ((|held_taken) || (|taken_end));
  assign lock_o = lock_now;
  assign replay_o = replay_q;
  assign replay_next_o = state_d == LB_REPLAY;
  assign block_writes_o = (state_q == LB_REPLAY) || ((state_q == LB_EXIT) && !drained_q);
  assign lb_lock_valid_o = lock_pulse_q && !flush_all_i;
  assign lb_lock_ftq_o = lock_ftq_q;
  // The state after the closing branch, equal to the state at the arming one
  assign lb_lock_vstate_o = start_vstate_q;
  assign lb_lock_sp_delta_o = start_delta_q;
  assign lb_exit_valid_o = (state_q == LB_EXIT) && drained_q && !flush_all_i;
  assign lb_active_o = state_q inside {LB_REPLAY, LB_EXIT};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(
      LockedBodyInLimits_A,
      (state_q inside {LB_COMPARE, LB_REPLAY, LB_EXIT}) |-> ((body_len_q != '0) && (body_len_q <= body_len_t'(LoopMaxUops)) && (table_count_q != '0) && (table_count_q <= entry_count_t'(LoopEntries))))
  `FLU_ASSERT(LockFromCompare_A, lock_now |-> (state_q == LB_COMPARE) && hold_o)
  `FLU_ASSERT(ExitOnce_A, lb_exit_valid_o |=> !lb_exit_valid_o)
  `FLU_ASSERT(ExitNotCarried_A, lb_exit_valid_o |-> !lb_exit_o.carry_out)
  `FLU_ASSERT(LockPulse_A, lb_lock_valid_o |-> lb_active_o)
  `FLU_ASSERT(ReplayFlagMatches_A, replay_q == (state_q == LB_REPLAY))
  `FLU_ASSERT(RefusedIdle_A, refused_q |-> (state_q == LB_IDLE))
  `FLU_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
