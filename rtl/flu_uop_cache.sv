// ============================================================================
// flu_uop_cache.sv
// Decoded uop cache with way banks and delivery
// ============================================================================

module flu_uop_cache
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  cfg_t                                  cfg_i,
    input  context_t                              context_i,
    input  logic            [  UcLookupPorts-1:0] lookup_valid_i,
    input  uc_lookup_t                            lookup_i           [UcLookupPorts],
    output logic            [  UcLookupPorts-1:0] lookup_resp_valid_o,
    output uc_lookup_resp_t                       lookup_resp_o      [UcLookupPorts],
    input  logic            [     UcReqPorts-1:0] req_valid_i,
    input  uc_req_t                               req_i              [   UcReqPorts],
    output logic            [UcReqCountWidth-1:0] req_take_o,
    output logic                                  dlv_valid_o,
    output uc_beat_t                              dlv_o,
    input  logic                                  dlv_ready_i,
    input  logic                                  fill_valid_i,
    input  uc_fill_t                              fill_i,
    input  logic                                  ic_evict_valid_i,
    input  ic_ref_t                               ic_evict_i,
    input  logic                                  ic_flush_all_i,
    input  logic                                  fence_i_i,
    input  logic                                  sfence_valid_i,
    input  logic                                  flush_all_i,
    input  fetch_flush_t                          fetch_flush_i,
    output logic                                  uop_cache_miss_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Flush helpers
  // --------------------------------------------------------------------------

  logic clear_all;
  logic any_flush;

  assign clear_all = ic_flush_all_i || fence_i_i || sfence_valid_i;
  assign any_flush = flush_all_i || fetch_flush_i.valid;

  // --------------------------------------------------------------------------
  // Fill buffer and tags
  // --------------------------------------------------------------------------

  logic                           victim_valid;
  uc_set_t                        victim_set;
  uc_window_id_t                  fill_window;
  uc_way_t       [UcMaxWays-1:0] victims;
  logic                           commit_pending;
  logic                           commit_valid;
  uc_commit_t                     commit;
  uc_row_t       [UcMaxWays-1:0] commit_rows;
  uc_check_t                      check        [UcReqPorts];

  flu_uop_cache_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fill_enable_i   (!cfg_i.uop_cache_off),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .bcast_valid_i   (ic_evict_valid_i),
      .bcast_i         (ic_evict_i),
      .clear_all_i     (clear_all),
      .victim_valid_o  (victim_valid),
      .victim_set_o    (victim_set),
      .window_o        (fill_window),
      .commit_pending_o(commit_pending),
      .commit_valid_o  (commit_valid),
      .commit_o        (commit),
      .commit_rows_o   (commit_rows)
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
      .check_enable_i     (!cfg_i.uop_cache_off && !context_i.single_step),
      .check_i            (req_i),
      .check_o            (check),
      .bcast_valid_i      (ic_evict_valid_i),
      .bcast_i            (ic_evict_i),
      .clear_all_i        (clear_all),
      .victim_valid_i     (victim_valid),
      .victim_set_i       (victim_set),
      .window_i           (fill_window),
      .victims_o          (victims),
      .commit_pending_i   (commit_pending),
      .commit_valid_i     (commit_valid),
      .commit_i           (commit),
      .drop_i             (flush_all_i)
  );

  // --------------------------------------------------------------------------
  // Take
  // --------------------------------------------------------------------------

  // Requests are taken in order while the ways of their windows fit in three
  // lanes, their banks are not read by an older request of the cycle nor
  // written by the commit, and the pack buffer has room for eight uops a
  // lane. The take uses only the early match masks. A failed check, found
  // late in the cycle, drops that entry and the younger ones of the cycle,
  // and no request is taken after it until a flush covers it.
  logic           [    UcPackWidth-1:0] room_uops;
  logic           [UcPackEntryWidth-1:0] room_entries;
  uc_way_mask_t                         commit_banks;
  logic           [     UcReqPorts-1:0] take;
  logic                                 take_failed;
  uc_way_mask_t                         read_banks;
  uc_set_t                              read_set     [     UcWays];
  uc_read_entry_t                       read_entries [ UcReqPorts];
  uc_lane_t                             read_lanes   [UcReadLanes];
  logic                                 poisoned_q;
  logic                                 poisoned_d;
  ftq_ptr_t                             poison_ftq_q;
  ftq_ptr_t                             poison_ftq_d;
  logic                                 miss_q;

  always_comb begin
    commit_banks = '0;
    if (commit_pending) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit.win.last_part) begin
          commit_banks[victims[part]] = 1'b1;
        end
      end
    end
  end

  // Each request's conditions are formed in parallel from its match mask
  // and those of the older requests, so the take is a short chain.
  int unsigned lane_room;
  int unsigned own_lanes [UcReqPorts];
  logic        [UcReqPorts-1:0] fits;

  always_comb begin
    int unsigned  lanes;
    uc_way_mask_t older_banks;
    logic         all_fit;

    lane_room = int'(room_uops) / UcUopsPerWay;
    if (lane_room > UcReadLanes) begin
      lane_room = UcReadLanes;
    end

    lanes       = 0;
    older_banks = commit_banks;
    for (int port = 0; port < UcReqPorts; port++) begin
      own_lanes[port] = $countones(check[port].match);
      lanes = lanes + own_lanes[port];
      fits[port] = req_valid_i[port] && (lanes <= lane_room) &&
          ((check[port].match & older_banks) == '0) && (port < int'(room_entries));
      older_banks = older_banks | check[port].match;
    end

    all_fit = !poisoned_q && !any_flush;
    for (int port = 0; port < UcReqPorts; port++) begin
      all_fit    = all_fit && fits[port];
      take[port] = all_fit;
    end

    read_banks = '0;
    for (int way = 0; way < UcWays; way++) begin
      read_set[way] = '0;
    end
    for (int port = 0; port < UcReqPorts; port++) begin
      if (take[port]) begin
        read_banks = read_banks | check[port].match;
        for (int way = 0; way < UcWays; way++) begin
          if (check[port].match[way]) begin
            read_set[way] = req_i[port].window[UcSetWidth-1:0];
          end
        end
      end
    end
  end

  always_comb begin
    req_take_o = '0;
    for (int port = 0; port < UcReqPorts; port++) begin
      if (take[port]) begin
        req_take_o = (UcReqCountWidth)'(port + 1);
      end
    end
  end

  // Lanes follow the ways of each taken request by part. The first failed
  // check of the cycle poisons the unit.
  always_comb begin
    int unsigned lanes;

    lanes        = 0;
    take_failed  = 1'b0;
    poison_ftq_d = poison_ftq_q;
    for (int lane = 0; lane < UcReadLanes; lane++) begin
      read_lanes[lane] = '0;
    end

    for (int port = UcReqPorts - 1; port >= 0; port--) begin
      if (take[port] && !check[port].hit) begin
        take_failed  = 1'b1;
        poison_ftq_d = req_i[port].ftq;
      end
    end

    for (int port = 0; port < UcReqPorts; port++) begin
      read_entries[port]            = '0;
      read_entries[port].valid      = take[port];
      read_entries[port].ftq        = req_i[port].ftq;
      read_entries[port].hit        = check[port].hit;
      read_entries[port].kept       = check[port].kept;
      read_entries[port].win        = check[port].win;
      read_entries[port].end_parcel = check[port].end_parcel;
      if (take[port]) begin
        for (int part = 0; part < UcMaxWays; part++) begin
          if (check[port].found[part] && (lanes < UcReadLanes)) begin
            read_lanes[lanes].valid = 1'b1;
            read_lanes[lanes].way   = check[port].ways[part];
            read_lanes[lanes].entry = uc_req_idx_t'(port);
            read_lanes[lanes].part  = uc_part_t'(part);
            lanes++;
          end
        end
      end
    end
  end

  // A failed check stops delivery until a flush covers the failed entry
  always_comb begin
    poisoned_d = poisoned_q;
    if (poisoned_q && (flush_all_i || (fetch_flush_i.valid &&
        (fetch_flush_i.all || !ftq_older(poison_ftq_q, fetch_flush_i.from))))) begin
      poisoned_d = 1'b0;
    end
    if (take_failed) begin
      poisoned_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= 1'b0;
      miss_q     <= 1'b0;
    end else begin
      poisoned_q <= poisoned_d;
      miss_q     <= take_failed;
    end
  end

  always_ff @(posedge clk_i) begin
    poison_ftq_q <= poison_ftq_d;
  end

  assign uop_cache_miss_o = miss_q;

  // --------------------------------------------------------------------------
  // Way banks
  // --------------------------------------------------------------------------

  // The commit owns its banks in its cycle, and the take above keeps reads
  // out of them.
  uc_row_t      bank_rdata [UcWays];
  uc_way_mask_t bank_read;
  uc_way_mask_t bank_write;
  uc_set_t      bank_set   [UcWays];

  always_comb begin
    bank_read  = read_banks;
    bank_write = '0;
    for (int way = 0; way < UcWays; way++) begin
      bank_set[way] = bank_read[way] ? read_set[way] : commit.set;
    end
    if (commit_valid) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit.win.last_part) begin
          bank_write[victims[part]] = 1'b1;
        end
      end
    end
  end

  for (genvar way = 0; way < UcWays; way++) begin : g_bank
    uc_row_t bank_wdata;

    always_comb begin
      bank_wdata = '0;
      for (int part = 0; part < UcMaxWays; part++) begin
        if (victims[part] == uc_way_t'(way)) begin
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
        .req_i  (bank_read[way] || bank_write[way]),
        .we_i   (!bank_read[way]),
        .addr_i (bank_set[way]),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[way])
    );

    `FLU_ASSERT(ReadWriteApart_A, !(bank_read[way] && bank_write[way]))
  end

  // --------------------------------------------------------------------------
  // Pack and delivery
  // --------------------------------------------------------------------------

  flu_uop_cache_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_entries_i(read_entries),
      .read_lanes_i  (read_lanes),
      .bank_rdata_i  (bank_rdata),
      .flush_all_i   (flush_all_i),
      .fetch_flush_i (fetch_flush_i),
      .room_uops_o   (room_uops),
      .room_entries_o(room_entries),
      .dlv_valid_o   (dlv_valid_o),
      .dlv_o         (dlv_o),
      .dlv_ready_i   (dlv_ready_i)
  );

  // Only the disable bit of the configuration applies here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.l0_btb_off, cfg_i.tage_off, cfg_i.ind_off, cfg_i.ras_off,
                        cfg_i.loop_buffer_off, cfg_i.fusion_off, cfg_i.sp_tracker_off,
                        cfg_i.prefetch_off, cfg_i.fuse_pair_off};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i)
  `FLU_ASSERT(ReqContiguous_A, (req_valid_i & (req_valid_i + 1'b1)) == '0)
  `FLU_ASSERT(LanesWithinLimit_A, $countones(read_banks) <= UcReadLanes)
  `FLU_ASSERT(TakeWithinValid_A, (take & ~req_valid_i) == '0)
  `FLU_ASSERT(TakeInOrder_A, (take & (take + 1'b1)) == '0)
  `FLU_ASSERT(CommitAvoidsReads_A, (bank_read & commit_banks) == '0)
  `FLU_ASSERT(NoTakeWhilePoisoned_A, poisoned_q |-> (take == '0))
  `FLU_ASSERT(ClearNoCommit_A, clear_all |-> !commit_valid)

endmodule
