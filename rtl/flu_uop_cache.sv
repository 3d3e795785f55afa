// ============================================================================
// flu_uop_cache.sv
// Decoded uop cache with way banks and delivery
// ============================================================================

module flu_uop_cache
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  cfg_t                                cfg_i,
    input  context_t                            context_i,
    input  logic            [UcLookupPorts-1:0] lookup_valid_i,
    input  uc_lookup_t                          lookup_i           [UcLookupPorts],
    output logic            [UcLookupPorts-1:0] lookup_resp_valid_o,
    output uc_lookup_resp_t                     lookup_resp_o      [UcLookupPorts],
    input  logic                                dlv_req_valid_i,
    input  uc_dlv_req_t                         dlv_req_i,
    output logic                                dlv_req_ready_o,
    output logic                                dlv_valid_o,
    output uc_dlv_t                             dlv_o,
    input  logic                                dlv_ready_i,
    input  logic                                fill_valid_i,
    input  uc_fill_t                            fill_i,
    input  logic                                ic_evict_valid_i,
    input  ic_ref_t                             ic_evict_i,
    input  logic                                ic_flush_all_i,
    input  logic                                fence_i_i,
    input  logic                                sfence_valid_i,
    input  logic                                flush_all_i,
    input  fetch_flush_t                        fetch_flush_i,
    output logic                                uop_cache_miss_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Flush helpers
  // --------------------------------------------------------------------------

  logic clear_all;

  assign clear_all = ic_flush_all_i || fence_i_i || sfence_valid_i;

  function automatic logic flushed(ftq_ptr_t ftq);
    return flush_all_i ||
        (fetch_flush_i.valid && (fetch_flush_i.all || !ftq_older(ftq, fetch_flush_i.from)));
  endfunction

  // --------------------------------------------------------------------------
  // Fill buffer and tags
  // --------------------------------------------------------------------------

  logic                         commit_valid;
  uc_commit_t                   commit;
  uc_row_t      [UcMaxWays-1:0] commit_rows;
  uc_way_t      [UcMaxWays-1:0] commit_ways;
  uc_way_mask_t                 read_mask;
  logic                         check_hit;
  uc_part_t                     check_needed;
  uc_tag_t      [UcMaxWays-1:0] check_tags;
  logic                         req_take;

  flu_uop_cache_fill u_fill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fill_enable_i (!cfg_i.uop_cache_off),
      .fill_valid_i  (fill_valid_i),
      .fill_i        (fill_i),
      .bcast_valid_i (ic_evict_valid_i),
      .bcast_i       (ic_evict_i),
      .clear_all_i   (clear_all),
      .commit_valid_o(commit_valid),
      .commit_o      (commit),
      .commit_rows_o (commit_rows)
  );

  flu_uop_cache_tags u_tags (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .context_i          (context_i),
      .lookup_enable_i    (!cfg_i.uop_cache_off),
      .lookup_valid_i     (lookup_valid_i),
      .lookup_i           (lookup_i),
      .lookup_resp_valid_o(lookup_resp_valid_o),
      .lookup_resp_o      (lookup_resp_o),
      .check_valid_i      (req_take),
      .check_i            (dlv_req_i),
      .check_hit_o        (check_hit),
      .check_needed_o     (check_needed),
      .check_tags_o       (check_tags),
      .bcast_valid_i      (ic_evict_valid_i),
      .bcast_i            (ic_evict_i),
      .clear_all_i        (clear_all),
      .commit_valid_i     (commit_valid),
      .commit_i           (commit),
      .commit_avoid_i     (read_mask),
      .commit_ways_o      (commit_ways),
      .drop_i             (flush_all_i)
  );

  // --------------------------------------------------------------------------
  // Read stage
  // --------------------------------------------------------------------------

  // One delivery per cycle reads up to two ways; a third way is read in the
  // next cycle from the pending register.
  typedef struct packed {
    logic      valid;
    uc_way_t   way;
    uc_count_t count;
    logic      last;
  } lane_t;

  typedef struct packed {
    logic        valid;
    ftq_ptr_t    ftq;
    logic        hit;
    logic        first;
    lane_t [1:0] lanes;
    uc_window_t  win;
    parcel_t     end_parcel;
  } read_op_t;

  typedef struct packed {
    logic       valid;
    ftq_ptr_t   ftq;
    uc_set_t    set;
    lane_t      lane;
    uc_window_t win;
    parcel_t    end_parcel;
  } pending_t;

  read_op_t                      op1;
  read_op_t                      op2;
  read_op_t                      op_d;
  read_op_t                      op_q;
  read_op_t                      op_data_q;
  logic                          op_valid_q;
  pending_t                      pending_d;
  pending_t                      pending_q;
  pending_t                      pending_data_q;
  logic                          pending_valid_q;
  uc_set_t                       req_set;
  uc_set_t                       read_set;
  logic                          pending_go;
  int unsigned                   beats_free;
  logic        [UcBeatWidth-1:0] fifo_count_q;
  logic        [            1:0] op_beats_q;

  assign req_set         = dlv_req_i.window[UcSetWidth-1:0];
  assign beats_free      = UcBeats - int'(fifo_count_q) - int'(op_beats_q);

  assign dlv_req_ready_o = !pending_q.valid && (beats_free >= 2);
  assign req_take        = dlv_req_valid_i && dlv_req_ready_o;
  assign pending_go      = pending_q.valid && (beats_free >= 1) && !flushed(pending_q.ftq);

  always_comb begin
    op1            = '0;
    op1.valid      = req_take && !flushed(dlv_req_i.ftq);
    op1.ftq        = dlv_req_i.ftq;
    op1.hit        = check_hit;
    op1.first      = 1'b1;
    op1.end_parcel = dlv_req_i.end_parcel;
    if (check_hit) begin
      op1.win = check_tags[0].win;
      for (int lane = 0; lane < 2; lane++) begin
        op1.lanes[lane].valid = (uc_part_t'(lane) <= check_needed);
        op1.lanes[lane].way   = dlv_req_i.ways[lane];
        op1.lanes[lane].count = check_tags[lane].count;
        op1.lanes[lane].last  = (uc_part_t'(lane) == check_needed);
      end
    end

    pending_d = pending_q;
    if (pending_go || flushed(pending_q.ftq)) begin
      pending_d.valid = 1'b0;
    end
    if (op1.valid && check_hit && (check_needed == uc_part_t'(2))) begin
      pending_d.valid      = 1'b1;
      pending_d.ftq        = dlv_req_i.ftq;
      pending_d.set        = req_set;
      pending_d.lane.valid = 1'b1;
      pending_d.lane.way   = dlv_req_i.ways[2];
      pending_d.lane.count = check_tags[2].count;
      pending_d.lane.last  = 1'b1;
      pending_d.win        = check_tags[0].win;
      pending_d.end_parcel = dlv_req_i.end_parcel;
    end

    op2            = '0;
    op2.valid      = pending_go;
    op2.ftq        = pending_q.ftq;
    op2.hit        = 1'b1;
    op2.lanes[0]   = pending_q.lane;
    op2.win        = pending_q.win;
    op2.end_parcel = pending_q.end_parcel;

    op_d           = pending_q.valid ? op2 : op1;
    read_set       = pending_q.valid ? pending_q.set : req_set;

    // Banks a commit must avoid: every way the accepted request may read,
    // and the pending way
    read_mask      = '0;
    if (req_take) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= dlv_req_i.last_part) begin
          read_mask[dlv_req_i.ways[part]] = 1'b1;
        end
      end
    end
    if (pending_q.valid) begin
      read_mask[pending_q.lane.way] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
      op_valid_q      <= 1'b0;
    end else begin
      pending_valid_q <= pending_d.valid;
      op_valid_q      <= op_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_d.valid) begin
      pending_data_q <= pending_d;
    end
    if (op_d.valid) begin
      op_data_q <= op_d;
    end
  end

  always_comb begin
    pending_q       = pending_data_q;
    pending_q.valid = pending_valid_q;
    op_q            = op_data_q;
    op_q.valid      = op_valid_q;
  end

  // --------------------------------------------------------------------------
  // Way banks
  // --------------------------------------------------------------------------

  uc_row_t      bank_rdata [UcWays];
  uc_way_mask_t bank_write;

  always_comb begin
    bank_write = '0;
    if (commit_valid) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit.win.last_part) begin
          bank_write[commit_ways[part]] = 1'b1;
        end
      end
    end
  end

  for (genvar way = 0; way < UcWays; way++) begin : g_bank
    logic    bank_read;
    uc_row_t bank_wdata;

    assign bank_read = op_d.valid && op_d.hit &&
        ((op_d.lanes[0].valid && (op_d.lanes[0].way == uc_way_t'(way))) ||
         (op_d.lanes[1].valid && (op_d.lanes[1].way == uc_way_t'(way))));

    always_comb begin
      bank_wdata = '0;
      for (int part = 0; part < UcMaxWays; part++) begin
        if (commit_ways[part] == uc_way_t'(way)) begin
          bank_wdata = commit_rows[part];
        end
      end
    end

    flu_ram_sp #(
        .Depth(UcSets),
        .Width(UcRowBits)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read || bank_write[way]),
        .we_i   (!bank_read),
        .addr_i (bank_read ? read_set : commit.set),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[way])
    );

    `FLU_ASSERT(ReadWriteApart_A, !(bank_read && bank_write[way]))
  end

  // --------------------------------------------------------------------------
  // Beat stage
  // --------------------------------------------------------------------------

  // The second stage keeps the uops of each way that end at or before the
  // requested end and carries the last vtype setter across ways.
  uc_dlv_t       beat         [2];
  logic    [1:0] beat_valid;
  logic          scan_found_q;
  logic          scan_found_d;
  vtype_t        scan_vtype_q;
  vtype_t        scan_vtype_d;

  always_comb begin
    logic   [UcUopsPerWay-1:0] keep;
    logic                      found;
    vtype_t                    vtype;
    logic                      shortened;

    keep       = '0;
    found      = op_q.first ? 1'b0 : scan_found_q;
    vtype      = scan_vtype_q;
    shortened  = (op_q.end_parcel != op_q.win.end_parcel);
    beat_valid = '0;
    for (int lane = 0; lane < 2; lane++) begin
      beat[lane]       = '0;
      beat[lane].ftq   = op_q.ftq;
      beat[lane].hit   = op_q.hit;
      beat[lane].first = op_q.first && (lane == 0);
      if (op_q.lanes[lane].valid) begin
        beat_valid[lane] = 1'b1;
        for (int slot = 0; slot < UcUopsPerWay; slot++) begin
          beat[lane].uops[slot] =
              uop_t'(bank_rdata[op_q.lanes[lane].way][slot*UcSlotBits+:$bits(uop_t)]);
          keep[slot] = (uc_count_t'(slot) < op_q.lanes[lane].count) &&
              (uc_inst_end(beat[lane].uops[slot]) <= op_q.end_parcel);
          if (!keep[slot]) begin
            beat[lane].uops[slot] = '0;
          end
          if (keep[slot] && uc_sets_vtype(beat[lane].uops[slot])) begin
            found = 1'b1;
            vtype = uc_vtype_of(beat[lane].uops[slot]);
          end
        end
        beat[lane].valid = keep;
        if (op_q.lanes[lane].last) begin
          beat[lane].last        = 1'b1;
          beat[lane].entry_end   = keep & ~(keep >> 1);
          beat[lane].start       = op_q.win.start;
          beat[lane].vec         = op_q.win.vec;
          beat[lane].entry_vtype = op_q.win.entry_vtype;
          beat[lane].carry_out   = op_q.win.carry_out && !shortened;
          if (!shortened) begin
            beat[lane].exit_vtype = op_q.win.exit_vtype;
          end else begin
            beat[lane].exit_vtype = found ? vtype : op_q.win.entry_vtype;
          end
        end
      end
    end

    // A failed check gives one empty beat
    if (!op_q.hit) begin
      beat_valid[0] = 1'b1;
      beat[0].first = 1'b1;
      beat[0].last  = 1'b1;
    end

    if (!op_q.valid || flushed(op_q.ftq)) begin
      beat_valid = '0;
    end
    scan_found_d = found;
    scan_vtype_d = vtype;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_found_q <= 1'b0;
      scan_vtype_q <= '0;
    end else if (op_q.valid) begin
      scan_found_q <= scan_found_d;
      scan_vtype_q <= scan_vtype_d;
    end
  end

  // --------------------------------------------------------------------------
  // Beat buffer
  // --------------------------------------------------------------------------

  typedef logic [$clog2(UcBeats)-1:0] beat_idx_t;

  uc_dlv_t                     fifo_q       [UcBeats];
  beat_idx_t                   head_q;
  beat_idx_t                   head_d;
  logic      [UcBeatWidth-1:0] fifo_count_d;
  logic      [            1:0] op_beats_d;
  logic                        pop;

  assign pop = dlv_valid_o && dlv_ready_i;

  always_comb begin
    int unsigned kept;
    logic        stop;

    stop   = 1'b0;
    head_d = head_q + beat_idx_t'(pop);
    kept   = int'(fifo_count_q) - int'(pop);
    if (flush_all_i) begin
      kept = 0;
    end else if (fetch_flush_i.valid) begin
      for (int index = 0; index < UcBeats; index++) begin
        if ((index < kept) && !stop && flushed(fifo_q[head_d+beat_idx_t'(index)].ftq)) begin
          kept = index;
          stop = 1'b1;
        end
      end
    end
    fifo_count_d = (UcBeatWidth)'(kept) + (UcBeatWidth)'(beat_valid[0]) +
        (UcBeatWidth)'(beat_valid[1]);
    op_beats_d = 2'(op_d.valid) + 2'(op_d.valid && op_d.hit && op_d.lanes[1].valid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      fifo_count_q <= '0;
      op_beats_q   <= '0;
    end else begin
      head_q       <= head_d;
      fifo_count_q <= fifo_count_d;
      op_beats_q   <= op_beats_d;
    end
  end

  beat_idx_t tail;

  assign tail = head_d + beat_idx_t'(fifo_count_d - (UcBeatWidth)'(beat_valid[0]) -
                                     (UcBeatWidth)'(beat_valid[1]));

  always_ff @(posedge clk_i) begin
    if (beat_valid[0]) begin
      fifo_q[tail] <= beat[0];
    end
    if (beat_valid[1]) begin
      fifo_q[tail+beat_idx_t'(beat_valid[0])] <= beat[1];
    end
  end

  assign dlv_valid_o      = (fifo_count_q != '0);
  assign dlv_o            = fifo_q[head_q];
  assign uop_cache_miss_o = req_take && !check_hit;

  // Only the disable bit of the configuration applies here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.l0_btb_off, cfg_i.tage_off, cfg_i.ind_off, cfg_i.ras_off,
                        cfg_i.loop_buffer_off, cfg_i.fusion_off, cfg_i.sp_tracker_off,
                        cfg_i.prefetch_off, cfg_i.fuse_pair_off};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(ReqValidKnown_A, dlv_req_valid_i)
  `FLU_ASSERT_KNOWN(DlvValidKnown_A, dlv_valid_o)
  `FLU_ASSERT_KNOWN(DlvBeatKnown_A, dlv_valid_o ? dlv_o : '0)
  `FLU_ASSERT(BufferNoOverflow_A, int'(fifo_count_q) <= UcBeats)
  `FLU_ASSERT(
      DlvStable_A,
      dlv_valid_o && !dlv_ready_i && !flush_all_i && !fetch_flush_i.valid |=> dlv_valid_o && $stable
      (dlv_o))
  `FLU_ASSERT(
      ReqStable_A,
      dlv_req_valid_i && !dlv_req_ready_o && !flush_all_i && !fetch_flush_i.valid |=> dlv_req_valid_i)
  `FLU_ASSERT(ValidContiguous_A, dlv_valid_o |-> ((dlv_o.valid & (dlv_o.valid + 1'b1)) == '0))
  `FLU_ASSERT(ClearNoCommit_A, clear_all |-> !commit_valid)

endmodule
