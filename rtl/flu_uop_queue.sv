// ============================================================================
// flu_uop_queue.sv
// Banked uop queue and rename output stage
// ============================================================================

module flu_uop_queue
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Write side
    // --------------------------------------------------------------------------
    input  logic    [DeliverWidth-1:0] uq_valid_i,
    input  uq_uop_t                    uq_i      [DeliverWidth],
    output logic                       uq_ready_o,

    input logic     flush_all_i,
    input logic     decode_redirect_i,
    input logic     path_idle_i,
    input context_t context_i,
    input cfg_t     cfg_i,

    // --------------------------------------------------------------------------
    // Rename
    // --------------------------------------------------------------------------
    output logic        [RenameWidth-1:0] rename_valid_o,
    output rename_uop_t                   rename_uop_o  [RenameWidth],
    input  logic                          rename_ready_i,

    // --------------------------------------------------------------------------
    // FTQ read for the PC rebuild
    // --------------------------------------------------------------------------
    output ftq_ptr_t  out_info_ptr_o[RenameWidth],
    input  ftq_info_t out_info_i    [RenameWidth],

    // --------------------------------------------------------------------------
    // Loop buffer and FTQ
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
    output logic                       lb_active_o,

    // --------------------------------------------------------------------------
    // Events
    // --------------------------------------------------------------------------
    output logic [3:0] uops_decoder_o,
    output logic [3:0] uops_rom_o,
    output logic [3:0] uops_uop_cache_o,
    output logic [3:0] uops_loop_o,
    output logic [2:0] rename_empty_slots_o
);

  `include "flu_assert.svh"

  localparam int unsigned Banks = DeliverWidth;
  localparam int unsigned BankLog = $clog2(Banks);
  localparam int unsigned Rows = UqDepth / Banks;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned PtrWidth = $clog2(UqDepth);
  localparam int unsigned CountWidth = PtrWidth + 1;
  localparam int unsigned EntryWidth = $bits(uq_uop_t);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BankLog-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  ptr_t                       read_ptr_q;
  ptr_t                       read_ptr_d;
  ptr_t                       write_ptr_q;
  ptr_t                       write_ptr_d;
  count_t                     count_q;
  count_t                     count_d;
  logic                       active_q;

  logic                       accept;
  count_t                     write_count;

  // Loop buffer control
  logic                       lb_cut;
  logic                       lb_cut_backward;
  logic                       lb_hold;
  logic                       lb_lock;
  logic                       lb_start;
  logic                       lb_replay;
  logic                       lb_block_writes;
  logic     [RenameWidth-1:0] replay_valid;
  bank_t                      replay_bank     [RenameWidth];
  logic     [RenameWidth-1:0] replay_port_b;
  ftq_ptr_t                   replay_ftq      [RenameWidth];
  ptr_t                       replay_base;
  logic                       replay_next;
  row_t                       replay_row_next [      Banks];

  // Writes are taken and dropped while the loop replays, because only
  // items of the dropped path can arrive then. While a loop is detected,
  // writes wait above half the depth, so that a body of up to 64 uops is
  // still in the storage at the lock when the uop cache runs ahead of rename.
  assign uq_ready_o = active_q && (count_q <= count_t'(UqDepth - DeliverWidth)) &&
                      !(lb_cut && (count_q > count_t'(UqDepth - LoopMaxUops - DeliverWidth)));
  assign accept     = uq_ready_o && !flush_all_i && uq_valid_i[0] && !lb_block_writes;

  always_comb begin
    write_count = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (accept && uq_valid_i[slot]) begin
        write_count = write_count + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // Input slot k goes to position write_ptr + k, so the eight slots of one
  // cycle always land in eight different banks.
  logic [EntryWidth-1:0] bank_rdata  [        Banks];
  ptr_t                  read_base;

  // Port A reads from the queue head or the replay cursor. The rows of port A
  // are picked for the next cycle and registered, so that the read starts at
  // a flop and the replay flag is off the path's read.
  row_t                  port_a_row_q[        Banks];
  row_t                  path_row_d  [        Banks];
  row_t                  ahead_row   [RenameWidth+1] [Banks];

  // Position of port A's first slot, which the row checks below use
  assign read_base = lb_replay ? replay_base : read_ptr_q;

  for (genvar step = 0; step <= RenameWidth; step++) begin : g_ahead_row
    for (genvar bank = 0; bank < Banks; bank++) begin : g_row
      assign ahead_row[step][bank] = bank_row(read_ptr_q + ptr_t'(step), bank_t'(bank));
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    bank_t                  write_slot;
    row_t                   write_row;
    row_t                   read_row;
    logic  [  RowWidth-1:0] read_addr      [1];
    logic  [EntryWidth-1:0] read_data      [1];

    bank_t                  read_slot;
    ptr_t                   write_position;
    ptr_t                   read_position;

    assign write_slot     = bank_t'(bank) - write_ptr_q[BankLog-1:0];
    assign read_slot      = bank_t'(bank) - read_base[BankLog-1:0];
    assign write_position = write_ptr_q + ptr_t'(write_slot);
    assign read_position  = read_base + ptr_t'(read_slot);
    assign write_row      = write_position[PtrWidth-1:BankLog];
    assign read_row       = port_a_row_q[bank];
    assign read_addr[0]   = read_row;

    `FLU_ASSERT(WriteBankMatches_A, write_position[BankLog-1:0] == bank_t'(bank))
    `FLU_ASSERT(ReadBankMatches_A, read_position[BankLog-1:0] == bank_t'(bank))
    `FLU_ASSERT(ReadRowMatches_A, read_row == read_position[PtrWidth-1:BankLog])
    assign bank_rdata[bank] = read_data[0];

    flu_ram_flop #(
        .Depth    (Rows),
        .Width    (EntryWidth),
        .ReadPorts(1)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (accept && uq_valid_i[write_slot]),
        .waddr_i(write_row),
        .wdata_i(uq_i[write_slot]),
        .raddr_i(read_addr),
        .rdata_o(read_data)
    );
  end

  // Body head
  // The slots past the loop's wrap read the first eight body uops from a
  // copy, bank by bank. Port A reads them in the cycle of the lock pulse,
  // when its rows point at the body head and the replay loads nothing, and
  // the storage is not written while the loop replays.
  logic [EntryWidth-1:0] head_data_q[Banks];

  always_ff @(posedge clk_i) begin
    if (lb_start) begin
      head_data_q <= bank_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Output candidates
  // --------------------------------------------------------------------------

  // The first count_q uops come from storage and the rest straight from the
  // write port, which is the bypass of an empty queue.
  uq_uop_t                   port_a_uop      [RenameWidth];
  uq_uop_t                   path_uop        [RenameWidth];
  uq_uop_t                   candidate       [RenameWidth];
  logic    [RenameWidth-1:0] candidate_valid;
  logic    [RenameWidth-1:0] queue_valid;
  logic    [RenameWidth-1:0] path_valid;
  count_t                    path_load_count;
  logic                      load;
  logic                      path_load;
  count_t                    load_count;

  always_comb begin
    for (int slot = 0; slot < RenameWidth; slot++) begin
      bank_t bank;

      // Port A's bank select is shared by the path and the replay
      bank              = read_ptr_q[BankLog-1:0] + bank_t'(slot);
      if (lb_replay) begin
        bank = replay_bank[slot];
      end
      port_a_uop[slot]  = bank_rdata[bank];
      path_uop[slot]    = port_a_uop[slot];
      queue_valid[slot] = count_q > count_t'(slot);
      for (int input_slot = 0; input_slot < RenameWidth; input_slot++) begin
        if (count_t'(slot) == count_q + count_t'(input_slot)) begin
          path_uop[slot]    = uq_i[input_slot];
          queue_valid[slot] = accept && uq_valid_i[input_slot];
        end
      end

      // Replay reads the body by its own cursor and takes the new entry
      candidate[slot] = path_uop[slot];
      if (lb_replay) begin
        candidate[slot]     = replay_port_b[slot] ? head_data_q[replay_bank[slot]] :
                                                    port_a_uop[slot];
        candidate[slot].ftq = replay_ftq[slot];
      end
    end
  end

  assign load = !(|rename_valid_o) || flush_all_i || rename_ready_i;

  // The queue pointers count only the path's uops, which keeps the replay
  // select out of the pointer update
  always_comb begin
    load_count      = '0;
    path_load_count = '0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (load && candidate_valid[slot]) begin
        load_count = load_count + 1'b1;
      end
      if (path_load && path_valid[slot]) begin
        path_load_count = path_load_count + 1'b1;
      end
    end
  end


  // --------------------------------------------------------------------------
  // Rename cut
  // --------------------------------------------------------------------------

  // A stack-pointer sync uop carries the offset of the instruction after it
  function automatic logic is_sync(uop_class_e cls, logic [OpWidth-1:0] op);
    return (cls == CLS_ALU) && (op == OP_SP_SYNC);
  endfunction

  // The last uop of an instruction that ends at the entry's end parcel. The
  // vtype state, stack delta and FTQ pointer are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ends_entry(uq_uop_t candidate_uop, parcel_t entry_end_parcel);
    parcel_t end_parcel;
    end_parcel = (candidate_uop.uop.fuse != FUSE_NONE) ?
        parcel_t'(candidate_uop.uop.offset2) + parcel_t'(candidate_uop.uop.len32_2) :
        parcel_t'(candidate_uop.uop.offset) + parcel_t'(candidate_uop.uop.len32);
    return candidate_uop.uop.last && !is_sync(
        candidate_uop.uop.cls, candidate_uop.uop.op
    ) && (end_parcel == entry_end_parcel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [63:0] extend(vaddr_t addr, logic untranslated);
    return untranslated ? {{(64 - VaWidth) {1'b0}}, addr} :
                          {{(64 - VaWidth) {addr[VaWidth-1]}}, addr};
  endfunction

  logic bare;

  // Fetch is untranslated under Bare and in M mode
  assign bare = (context_i.satp.mode == SATP_BARE) || (context_i.priv == PRIV_M);

  // While the loop buffer is on and not replaying, a group ends at its
  // first control transfer, so that every backward taken end, and every
  // iteration of a loop being detected, ends a group. Detection turns the
  // cut off while it holds a refused loop head. The cut is judged from the
  // uop alone, so that no FTQ read lies between the write port's bypass and
  // the pointer update.
  logic [RenameWidth-1:0] path_cut;

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_cut
    assign path_cut[slot] = path_uop[slot].uop.last && (path_uop[slot].uop.cf != CF_NONE) &&
                            (lb_cut || lb_cut_backward);
  end

  always_comb begin
    logic taken_before;
    taken_before = 1'b0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      path_valid[slot]      = queue_valid[slot] && !lb_hold && !taken_before;
      candidate_valid[slot] = lb_replay ? replay_valid[slot] : path_valid[slot];
      if (queue_valid[slot] && path_cut[slot]) begin
        taken_before = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------

  logic        [RenameWidth-1:0] out_valid_q;
  logic        [RenameWidth-1:0] out_loop_q;
  logic                          out_bare_q;
  uq_uop_t                       out_q        [RenameWidth];
  ptr_t                          out_pos_q    [RenameWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else if (flush_all_i) begin
      out_valid_q <= '0;
    end else if (load) begin
      for (int slot = 0; slot < RenameWidth; slot++) begin
        out_valid_q[slot] <= count_t'(slot) < load_count;
      end
    end
  end

  // Payload is qualified by out_valid_q
  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q      <= candidate;
      out_bare_q <= bare;
      out_loop_q <= {RenameWidth{lb_replay}};
      for (int slot = 0; slot < RenameWidth; slot++) begin
        out_pos_q[slot] <= read_ptr_q + ptr_t'(slot);
      end
    end
  end

  // The flush arrives one cycle after the back end's redirect transfer, and
  // from that cycle on only new-path uops may be shown
  assign rename_valid_o = flush_all_i ? '0 : out_valid_q;

  // A flush resets the pointers on its own, so their count leaves it out
  assign path_load = !(|out_valid_q) || rename_ready_i;

  // --------------------------------------------------------------------------
  // PC and prediction rebuild
  // --------------------------------------------------------------------------

  // The FTQ is read for the held group, so no FTQ read lies on the load. An
  // offset of minus one takes the window before the entry's.
  logic        [RenameWidth-1:0] out_rom;
  logic        [RenameWidth-1:0] out_uc;
  logic        [RenameWidth-1:0] out_final;
  lb_window_t                    out_window  [RenameWidth];

  // Rename sees a group unchanged while it waits, but decode can still cut
  // the entry of a held uop. The fields read in the first cycle of a group
  // are therefore kept and shown until it transfers.
  logic                          out_first_q;
  uq_rebuilt_t                   rebuilt     [RenameWidth];
  uq_rebuilt_t                   rebuilt_q   [RenameWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_first_q <= 1'b0;
    end else begin
      out_first_q <= load;
    end
  end

  // Payload is qualified by out_valid_q
  always_ff @(posedge clk_i) begin
    if (out_first_q) begin
      rebuilt_q <= rebuilt;
    end
  end

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_pc
    window_addr_t window;
    uq_rebuilt_t  shown;

    assign out_info_ptr_o[slot] = out_q[slot].ftq;
    assign window = out_info_i[slot].window -
                    window_addr_t'(out_q[slot].uop.offset[OffsetWidth-1]);
    assign rebuilt[slot].pc = {window, out_q[slot].uop.offset[ParcelWidth-1:0], 1'b0};
    assign rebuilt[slot].entry_end = ends_entry(out_q[slot], out_info_i[slot].end_parcel);
    assign rebuilt[slot].pred_taken = rebuilt[slot].entry_end && out_info_i[slot].taken;
    assign rebuilt[slot].pred_target = out_info_i[slot].target;
    assign shown = out_first_q ? rebuilt[slot] : rebuilt_q[slot];

    // Compared with a registered copy, because a sampled past value of this
    // combinational select differs between simulators
    uq_rebuilt_t shown_q;

    always_ff @(posedge clk_i) begin
      shown_q <= shown;
    end

    `FLU_ASSERT(RebuiltHeld_A,
                (rename_valid_o[slot] && !rename_ready_i && !flush_all_i) |=>
                    flush_all_i || (shown == shown_q))

    always_comb begin
      rename_uop_o[slot]             = '0;
      rename_uop_o[slot].uop         = out_q[slot].uop;
      rename_uop_o[slot].ftq         = out_q[slot].ftq;
      rename_uop_o[slot].pc          = extend(shown.pc, out_bare_q);
      rename_uop_o[slot].entry_end   = shown.entry_end;
      rename_uop_o[slot].pred_taken  = shown.pred_taken;
      rename_uop_o[slot].pred_target = extend(shown.pred_target, out_bare_q);
      rename_uop_o[slot].vstate      = out_q[slot].vstate;
      rename_uop_o[slot].sp_delta    = out_q[slot].sp_delta;
    end

    assign out_rom[slot]               = out_q[slot].from_rom;
    assign out_uc[slot]                = out_q[slot].from_uop_cache;
    assign out_final[slot]             = out_info_i[slot].final_end;
    assign out_window[slot].window     = out_info_i[slot].window;
    assign out_window[slot].start      = out_info_i[slot].start;
    assign out_window[slot].end_parcel = out_info_i[slot].end_parcel;
    assign out_window[slot].taken      = out_info_i[slot].taken;
    assign out_window[slot].target     = out_info_i[slot].target;
  end

  // --------------------------------------------------------------------------
  // Pointer update
  // --------------------------------------------------------------------------

  // A replay leaves the queue pointers alone. The lock drops the uops
  // behind the body, which belong to the entries that will be replayed.
  always_comb begin
    if (lb_replay) begin
      read_ptr_d  = read_ptr_q;
      write_ptr_d = write_ptr_q;
      count_d     = count_q;
    end else begin
      read_ptr_d  = read_ptr_q + ptr_t'(path_load_count);
      write_ptr_d = write_ptr_q + ptr_t'(write_count);
      count_d     = count_q + write_count - path_load_count;
    end
  end

  // Rows follow the read pointer. A lock cycle and a replay load no path
  // uop, so the count keeps the rows there as it keeps the pointer.
  always_comb begin
    path_row_d = ahead_row[0];
    for (int count = 1; count <= RenameWidth; count++) begin
      if (path_load_count == count_t'(count)) begin
        path_row_d = ahead_row[count];
      end
    end
    if (flush_all_i) begin
      path_row_d = '{default: '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_a_row_q <= '{default: '0};
    end else if (replay_next && !flush_all_i) begin
      port_a_row_q <= replay_row_next;
    end else begin
      port_a_row_q <= path_row_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      active_q    <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (flush_all_i) begin
        read_ptr_q  <= '0;
        write_ptr_q <= '0;
        count_q     <= '0;
      end else if (lb_lock) begin
        write_ptr_q <= read_ptr_q;
        count_q     <= '0;
      end else begin
        read_ptr_q  <= read_ptr_d;
        write_ptr_q <= write_ptr_d;
        count_q     <= count_d;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Loop buffer
  // --------------------------------------------------------------------------

  logic   [RenameWidth-1:0] out_xfer;
  count_t                   queue_used;
  lb_fuse_off_t             fuse_off;

  // The writes of a lock cycle are left out of the body check. A write is
  // accepted during detection only with at most 56 uops held, so with them
  // a body of up to 64 uops fits whenever it fits without them.
  assign queue_used = count_q;

  assign out_xfer   = rename_ready_i ? rename_valid_o : '0;
  assign fuse_off   = cfg_i.fuse_pair_off | {LoopFusePairs{cfg_i.fusion_off}};

  flu_uop_queue_loop u_loop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_all_i      (flush_all_i),
      .decode_redirect_i(decode_redirect_i),
      .path_idle_i      (path_idle_i),
      .disable_i        (cfg_i.loop_buffer_off),
      .fuse_off_i       (fuse_off),
      .single_step_i    (context_i.single_step),
      .out_valid_i      (out_valid_q),
      .out_xfer_i       (out_xfer),
      .out_uop_i        (rename_uop_o),
      .out_window_i     (out_window),
      .out_final_i      (out_final),
      .out_rom_i        (out_rom),
      .out_replayed_i   (out_loop_q[0]),
      .out_pos_i        (out_pos_q),
      .queue_used_i     (queue_used),
      .load_i           (load),
      .detect_cut_o     (lb_cut),
      .backward_cut_o   (lb_cut_backward),
      .hold_o           (lb_hold),
      .lock_o           (lb_lock),
      .replay_o         (lb_replay),
      .replay_next_o    (replay_next),
      .block_writes_o   (lb_block_writes),
      .replay_valid_o   (replay_valid),
      .replay_bank_o    (replay_bank),
      .replay_port_b_o  (replay_port_b),
      .replay_ftq_o     (replay_ftq),
      .replay_base_o    (replay_base),
      .replay_row_next_o(replay_row_next),
      .start_o          (lb_start),
      .lb_lock_valid_o  (lb_lock_valid_o),
      .lb_lock_ftq_o    (lb_lock_ftq_o),
      .lb_lock_vstate_o (lb_lock_vstate_o),
      .lb_lock_sp_delta_o(lb_lock_sp_delta_o),
      .lb_entry_valid_i (lb_entry_valid_i),
      .lb_entry_i       (lb_entry_i),
      .lb_entry_take_o  (lb_entry_take_o),
      .lb_exit_valid_o  (lb_exit_valid_o),
      .lb_exit_o        (lb_exit_o),
      .lb_active_o      (lb_active_o)
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  logic [3:0] events_rom_q;
  logic [3:0] events_uc_q;
  logic [3:0] events_decoder_q;
  logic [3:0] events_loop_q;
  logic [2:0] events_empty_q;
  logic [3:0] delivered_rom;
  logic [3:0] delivered_uc;
  logic [3:0] delivered_decoder;
  logic [3:0] delivered_loop;
  logic [2:0] empty_slots;

  always_comb begin
    delivered_rom     = '0;
    delivered_uc      = '0;
    delivered_decoder = '0;
    delivered_loop    = '0;
    empty_slots       = 3'(RenameWidth);
    for (int slot = 0; slot < RenameWidth; slot++) begin
      if (rename_valid_o[slot]) begin
        empty_slots = empty_slots - 3'd1;
        if (out_loop_q[slot]) begin
          delivered_loop = delivered_loop + 4'd1;
        end else if (out_rom[slot]) begin
          delivered_rom = delivered_rom + 4'd1;
        end else if (out_uc[slot]) begin
          delivered_uc = delivered_uc + 4'd1;
        end else begin
          delivered_decoder = delivered_decoder + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_rom_q     <= '0;
      events_uc_q      <= '0;
      events_decoder_q <= '0;
      events_loop_q    <= '0;
      events_empty_q   <= '0;
    end else begin
      events_rom_q     <= rename_ready_i ? delivered_rom : '0;
      events_uc_q      <= rename_ready_i ? delivered_uc : '0;
      events_decoder_q <= rename_ready_i ? delivered_decoder : '0;
      events_loop_q    <= rename_ready_i ? delivered_loop : '0;
      events_empty_q   <= rename_ready_i ? empty_slots : '0;
    end
  end

  assign uops_rom_o           = events_rom_q;
  assign uops_decoder_o       = events_decoder_q;
  assign uops_uop_cache_o     = events_uc_q;
  assign uops_loop_o          = events_loop_q;
  assign rename_empty_slots_o = events_empty_q;

  // ASID and privilege changes arrive with a back-end flush, which drops
  // the loop buffer
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.l0_btb_off, cfg_i.tage_off, cfg_i.ind_off, cfg_i.ras_off,
                           cfg_i.uop_cache_off, cfg_i.sp_tracker_off, cfg_i.prefetch_off,
                           context_i.satp.asid, context_i.satp.ppn};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(WriteValidContiguous_A, ((uq_valid_i + DeliverWidth'(1)) & uq_valid_i) == '0)
  `FLU_ASSERT(RenameValidContiguous_A, ((rename_valid_o + RenameWidth'(1)) & rename_valid_o) == '0)
  `FLU_ASSERT(CountInRange_A, count_q <= count_t'(UqDepth))
  `FLU_ASSERT(CountMatchesPointers_A, ptr_t'(write_ptr_q - read_ptr_q) == ptr_t'(count_q))
  `FLU_ASSERT(
      RenameHeld_A,
      ((|rename_valid_o) && !rename_ready_i && !flush_all_i) |=> (flush_all_i || (rename_valid_o == $past
      (rename_valid_o))))
  `FLU_ASSERT(NotReadyInReset_A, !active_q |-> !uq_ready_o)
  `FLU_ASSERT(ReplayKeepsStorage_A,
              lb_replay |-> (write_count == '0) && (read_ptr_d == read_ptr_q) && (count_q == '0))
  `FLU_ASSERT(LockEndsGroup_A, lb_lock |-> (load_count == '0) && (path_load_count == '0))
  `FLU_ASSERT(LockKeepsBody_A,
              lb_lock |-> (write_count == '0) ||
                          (count_q + write_count <= count_t'(UqDepth - LoopMaxUops)))
  `FLU_ASSERT(ReplayLoadsNoPath_A, lb_replay |-> (path_valid == '0))
  `FLU_ASSERT(ReplayOnlyFromBuffer_A, (lb_replay && load) |-> (candidate_valid == replay_valid))
  `FLU_ASSERT(LoopEventsOnlyReplayed_A, (|(rename_valid_o & out_loop_q)) |-> (out_loop_q == '1))
  `FLU_ASSERT_KNOWN(RenameValidKnown_A, rename_valid_o)

endmodule
