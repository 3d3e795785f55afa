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
    output logic                                  uop_cache_miss_o,
    output logic            [       FtqDepth-1:0] record_live_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Flush helpers
  // --------------------------------------------------------------------------

  // Fusion turned off for a pair clears every way as fence.i does, because
  // the cached windows may hold that pair fused. A fill that holds a pair
  // whose fusion is off is dropped.
  uc_fuse_off_t fuse_off;
  uc_fuse_off_t fuse_off_q;
  logic         fuse_off_rise;

  assign fuse_off      = cfg_i.fuse_pair_off | {UcFusePairs{cfg_i.fusion_off}};
  assign fuse_off_rise = (fuse_off & ~fuse_off_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fuse_off_q <= '0;
    end else begin
      fuse_off_q <= fuse_off;
    end
  end

  logic clear_all;
  logic any_flush;

  assign clear_all = ic_flush_all_i || fence_i_i || sfence_valid_i || fuse_off_rise;
  assign any_flush = flush_all_i || fetch_flush_i.valid;

  // --------------------------------------------------------------------------
  // Fill buffer and tags
  // --------------------------------------------------------------------------

  logic                          victim_valid;
  uc_set_t                       victim_set;
  uc_window_id_t                 fill_window;
  logic                          compare_valid;
  logic                          compare_grant;
  uc_way_t       [UcMaxWays-1:0] victims;
  logic                          commit_pending;
  logic                          commit_valid;
  logic                          commit_write;
  logic                          commit_may_write;
  uc_way_mask_t                  commit_ways;
  uc_commit_t                    commit;
  uc_row_t       [UcMaxWays-1:0] commit_rows;
  uc_kill_t                      kill_d;
  uc_kill_t                      kill_q;
  uc_ctx_t                       ctx_q;
  logic          [UcLookupPorts-1:0] now_valid;
  uc_lookup_t                    now_lookup     [UcLookupPorts];
  uc_rec_t                       now_rec        [UcLookupPorts];
  uc_rec_t                       lookup_rec     [UcLookupPorts];
  uc_rec_t                       table_rec      [UcReqPorts];
  ftq_ptr_t                      read_ftq       [UcReqPorts];
  uc_check_t                     check          [UcReqPorts];

  flu_uop_cache_fill u_fill (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fill_enable_i   (!cfg_i.uop_cache_off),
      .fuse_off_i      (fuse_off),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .bcast_valid_i   (ic_evict_valid_i),
      .bcast_i         (ic_evict_i),
      .clear_all_i     (clear_all),
      .victim_valid_o  (victim_valid),
      .victim_set_o    (victim_set),
      .window_o        (fill_window),
      .compare_valid_o (compare_valid),
      .compare_grant_i (compare_grant),
      .commit_pending_o(commit_pending),
      .commit_valid_o  (commit_valid),
      .commit_o        (commit),
      .commit_rows_o   (commit_rows)
  );

  // A request with now is compared from its own fields, which equal those
  // of its lookup, so the look-ahead lookups that share the port stay off
  // the compare path
  for (genvar port = 0; port < UcLookupPorts; port++) begin : g_now
    if (port < UcReqPorts) begin : g_port
      assign now_valid[port] = req_i[port].now;
      always_comb begin
        now_lookup[port]            = '0;
        now_lookup[port].ftq        = req_i[port].ftq;
        now_lookup[port].window     = req_i[port].window;
        now_lookup[port].start      = req_i[port].start;
        now_lookup[port].end_parcel = req_i[port].end_parcel;
      end
    end else begin : g_none
      assign now_valid[port]  = 1'b0;
      assign now_lookup[port] = '0;
    end
  end

  flu_uop_cache_tags u_tags (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .context_i          (context_i),
      .lookup_enable_i    (!cfg_i.uop_cache_off),
      .lookup_valid_i     (lookup_valid_i),
      .lookup_i           (lookup_i),
      .lookup_quiet_i     (now_valid),
      .now_lookup_i       (now_lookup),
      .now_rec_o          (now_rec),
      .lookup_resp_valid_o(lookup_resp_valid_o),
      .lookup_resp_o      (lookup_resp_o),
      .lookup_rec_o       (lookup_rec),
      .kill_i             (kill_q),
      .clear_all_i        (clear_all),
      .victim_valid_i     (victim_valid),
      .victim_set_i       (victim_set),
      .window_i           (fill_window),
      .victims_o          (victims),
      .compare_valid_i    (compare_valid),
      .compare_grant_o    (compare_grant),
      .commit_pending_i   (commit_pending),
      .commit_valid_i     (commit_valid),
      .commit_i           (commit),
      .commit_write_o     (commit_write),
      .commit_may_write_o (commit_may_write),
      .commit_ways_o      (commit_ways),
      .drop_i             (flush_all_i),
      .fetch_flush_i      (fetch_flush_i)
  );

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  // Every event that can make a record stale is registered and fails the
  // records in the next cycle: those kept for the FTQ entries, those in the
  // lookup response stage and those of the requests in cycles 1 and 2. A
  // lookup in the event's own cycle leaves its way out of the compare.
  always_comb begin
    kill_d             = '0;
    kill_d.bcast       = ic_evict_valid_i;
    kill_d.bcast_ref   = ic_evict_i;
    kill_d.commit      = commit_write;
    kill_d.commit_set  = commit.set;
    kill_d.commit_ways = commit_ways;
    kill_d.clear       = clear_all;
    kill_d.ctx_change  = (uc_ctx_of(context_i) != ctx_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q <= '0;
      ctx_q  <= '0;
    end else begin
      kill_q <= kill_d;
      ctx_q  <= uc_ctx_of(context_i);
    end
  end

  ftq_ptr_t lookup_ftq[UcLookupPorts];

  for (genvar port = 0; port < UcLookupPorts; port++) begin : g_lookup_ftq
    assign lookup_ftq[port] = lookup_resp_o[port].ftq;
  end

  for (genvar port = 0; port < UcReqPorts; port++) begin : g_read_ftq
    assign read_ftq[port] = req_i[port].ftq;
  end

  flu_uop_cache_records u_records (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(lookup_resp_valid_o),
      .write_ftq_i  (lookup_ftq),
      .write_rec_i  (lookup_rec),
      .kill_i       (kill_q),
      .read_ftq_i   (read_ftq),
      .read_rec_o   (table_rec),
      .live_o       (record_live_o)
  );

  // --------------------------------------------------------------------------
  // Checks in cycle 1
  // --------------------------------------------------------------------------

  // A request reads the ways of its record. The parts of the check that
  // need no data are formed here and registered: the record's flag, a
  // registered event against it, the start and the cached end. An entry
  // without uops reads no bank, so that the empty entry of a restart target
  // in parcel 15 does not hold back the carried-in window behind it in the
  // same way bank. The pack stage gives such an entry its plain description.
  always_comb begin
    uc_rec_t rec;
    for (int port = 0; port < UcReqPorts; port++) begin
      rec = req_i[port].now ? now_rec[port] : table_rec[port];
      check[port] = '0;
      check[port].rec = rec;
      if (rec.hit && !uc_rec_empty(rec)) begin
        check[port].match = uc_rec_ways(rec);
        for (int part = 0; part < UcMaxWays; part++) begin
          check[port].found[part] = (uc_part_t'(part) <= rec.last_part);
        end
      end
      if (req_i[port].end_final) begin
        check[port].end_parcel = req_i[port].end_parcel;
        check[port].taken      = req_i[port].taken;
      end else begin
        check[port].end_parcel = (req_i[port].end_parcel < rec.end_parcel) ?
            req_i[port].end_parcel : rec.end_parcel;
        check[port].taken_cf   = (req_i[port].end_parcel >= rec.end_parcel);
      end
      check[port].short_end = rec.hit && (check[port].end_parcel < rec.end_parcel);
      check[port].ok = rec.hit && (req_i[port].start == rec.start) &&
          (req_i[port].end_parcel <= rec.end_parcel || !req_i[port].end_final) &&
          (req_i[port].now || !uc_killed(kill_q, rec, 1'b1));
    end
  end

  // --------------------------------------------------------------------------
  // Take
  // --------------------------------------------------------------------------

  // Requests are taken in order while the ways of their windows fit in three
  // lanes, their banks are not read by an older request of the cycle nor
  // written by the commit, and the pack buffer has room for eight uops a
  // lane. A request that keeps fewer uops than its record counts is the last
  // of its cycle, because its count is known only from the data row. A
  // failed check, found in the pack stage, drops that entry and the younger
  // ones of its cycle, and no request is taken after it until a flush covers
  // it.
  logic           [     UcPackWidth-1:0] room_uops;
  logic           [UcPackEntryWidth-1:0] room_entries;
  uc_way_mask_t                          commit_banks;
  logic           [      UcReqPorts-1:0] take;
  logic                                  stage_failed;
  ftq_ptr_t                              stage_fail_ftq;
  uc_way_mask_t                          read_banks;
  uc_set_t                               read_set       [     UcWays];
  uc_read_entry_t                        read_entries   [ UcReqPorts];
  uc_lane_t                              read_lanes     [UcReadLanes];
  logic                                  poisoned_q;
  logic                                  poisoned_d;
  ftq_ptr_t                              poison_ftq_q;

  always_comb begin
    commit_banks = '0;
    if (commit_may_write) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit.tag.last_part) begin
          commit_banks[victims[part]] = 1'b1;
        end
      end
    end
  end

  // Each request's conditions are formed in parallel from its match mask
  // and those of the older requests, so the take is a short chain. Because
  // the banks of taken requests differ, the lanes of the first k requests
  // are the ways set in the union of their masks, and the lane limit is a
  // test for too many set bits rather than a count.
  function automatic logic more_than(uc_way_mask_t ways, int unsigned limit);
    logic over;
    over = 1'b0;
    for (int first = 0; first < UcWays; first++) begin
      for (int second = first + 1; second < UcWays; second++) begin
        if (limit == 0) begin
          over = over || ways[first];
        end else if (limit == 1) begin
          over = over || (ways[first] && ways[second]);
        end else begin
          for (int third = second + 1; third < UcWays; third++) begin
            if (limit == 2) begin
              over = over || (ways[first] && ways[second] && ways[third]);
            end else begin
              for (int fourth = third + 1; fourth < UcWays; fourth++) begin
                over = over || (ways[first] && ways[second] && ways[third] && ways[fourth]);
              end
            end
          end
        end
      end
    end
    if ((limit == 0) && ways[UcWays-1]) begin
      over = 1'b1;
    end
    return over;
  endfunction

  int unsigned                  lane_room;
  logic        [UcReqPorts-1:0] fits;

  always_comb begin
    uc_way_mask_t older_banks;
    uc_way_mask_t union_banks;
    logic         older_short;
    logic         all_fit;

    lane_room = int'(room_uops) / UcUopsPerWay;
    if (lane_room > UcReadLanes) begin
      lane_room = UcReadLanes;
    end

    older_banks = commit_banks;
    union_banks = '0;
    older_short = 1'b0;
    for (int port = 0; port < UcReqPorts; port++) begin
      union_banks = union_banks | check[port].match;
      fits[port] = req_valid_i[port] && !more_than(union_banks, lane_room) &&
          ((check[port].match & older_banks) == '0) && (port < int'(room_entries)) &&
          !older_short;
      older_banks = older_banks | check[port].match;
      older_short = older_short || check[port].short_end;
    end

    all_fit = !poisoned_q && !stage_failed && !any_flush;
    for (int port = 0; port < UcReqPorts; port++) begin
      all_fit    = all_fit && fits[port];
      take[port] = all_fit;
    end

    // The bank address follows the oldest request that matches the way,
    // taken or not, because the taken requests are the oldest ones and a
    // bank of the commit is never read.
    read_banks = '0;
    for (int port = 0; port < UcReqPorts; port++) begin
      if (take[port]) begin
        read_banks = read_banks | check[port].match;
      end
    end
    for (int way = 0; way < UcWays; way++) begin
      read_set[way] = commit.set;
      if (!commit_banks[way]) begin
        for (int port = UcReqPorts - 1; port >= 0; port--) begin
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

  // Lanes follow the ways of each offered request by part. A request whose
  // window is complete has one matching way a part, so its lanes start after
  // the matching ways of the older requests. The take is a prefix of the
  // offered requests, so the lanes of the taken ones come first, and the
  // pack stage ignores the lanes of requests not taken or not complete.
  always_comb begin
    int unsigned first_lane;

    for (int port = 0; port < UcReqPorts; port++) begin
      read_entries[port]            = '0;
      read_entries[port].valid      = take[port];
      read_entries[port].ftq        = req_i[port].ftq;
      read_entries[port].enable     = !cfg_i.uop_cache_off && !context_i.single_step;
      read_entries[port].now        = req_i[port].now;
      read_entries[port].ok         = check[port].ok;
      read_entries[port].short_end  = check[port].short_end;
      read_entries[port].end_parcel = check[port].end_parcel;
      read_entries[port].taken      = check[port].taken;
      read_entries[port].taken_cf   = check[port].taken_cf;
      read_entries[port].rec        = check[port].rec;
    end

    for (int lane = 0; lane < UcReadLanes; lane++) begin
      read_lanes[lane] = '0;
      first_lane = 0;
      for (int port = 0; port < UcReqPorts; port++) begin
        for (int part = 0; part < UcMaxWays; part++) begin
          if (req_valid_i[port] && (first_lane + part == lane)) begin
            read_lanes[lane].valid = check[port].found[part];
            read_lanes[lane].way   = check[port].rec.ways[part];
            read_lanes[lane].entry = uc_req_idx_t'(port);
            read_lanes[lane].part  = uc_part_t'(part);
          end
        end
        if (req_valid_i[port]) begin
          first_lane = first_lane + $countones(check[port].match);
        end
      end
    end
  end

  // The range rule of the taken requests is applied in the pack stage in
  // cycle 2. A failed check there stops the take of that cycle and poisons
  // the unit until a flush covers the failed entry, unless a flush of the
  // same cycle already does.
  function automatic logic covers(ftq_ptr_t ftq);
    return flush_all_i ||
        (fetch_flush_i.valid && (fetch_flush_i.all || !ftq_older(ftq, fetch_flush_i.from)));
  endfunction

  always_comb begin
    poisoned_d = poisoned_q;
    if (poisoned_q && covers(poison_ftq_q)) begin
      poisoned_d = 1'b0;
    end
    if (stage_failed && !covers(stage_fail_ftq)) begin
      poisoned_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= 1'b0;
    end else begin
      poisoned_q <= poisoned_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_failed) begin
      poison_ftq_q <= stage_fail_ftq;
    end
  end

  assign uop_cache_miss_o = stage_failed;

  // --------------------------------------------------------------------------
  // Way banks
  // --------------------------------------------------------------------------

  // The commit owns its banks in its cycle, and no read enters them.
  uc_row_t      bank_rdata [UcWays];
  uc_way_mask_t bank_read;
  uc_way_mask_t bank_write;
  uc_set_t      bank_set   [UcWays];

  // A bank is read for every offered request whose record names it, taken
  // or not, so that its enable does not wait for the take. The taken
  // requests are the oldest, so the address of a bank they use is theirs.
  always_comb begin
    bank_read = '0;
    for (int port = 0; port < UcReqPorts; port++) begin
      if (req_valid_i[port]) begin
        bank_read = bank_read | check[port].match;
      end
    end
    bank_read  = bank_read & ~commit_banks;
    bank_write = '0;
    for (int way = 0; way < UcWays; way++) begin
      bank_set[way] = read_set[way];
    end
    if (commit_write) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit.tag.last_part) begin
          bank_write[victims[part]] = 1'b1;
        end
      end
    end
  end

  for (genvar way = 0; way < UcWays; way++) begin : g_bank
    uc_row_t bank_wdata;

    // Only the parts of the window name their victims. With fewer ways than
    // parts, a victim past the last part repeats a way in use.
    always_comb begin
      bank_wdata = '0;
      for (int part = 0; part < UcMaxWays; part++) begin
        if ((uc_part_t'(part) <= commit.tag.last_part) && (victims[part] == uc_way_t'(way))) begin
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
      .kill_i        (kill_q),
      .read_lanes_i  (read_lanes),
      .bank_rdata_i  (bank_rdata),
      .flush_all_i   (flush_all_i),
      .fetch_flush_i (fetch_flush_i),
      .room_uops_o   (room_uops),
      .room_entries_o(room_entries),
      .failed_o      (stage_failed),
      .failed_ftq_o  (stage_fail_ftq),
      .dlv_valid_o   (dlv_valid_o),
      .dlv_o         (dlv_o),
      .dlv_ready_i   (dlv_ready_i)
  );

  // Only the uop-cache and fusion disable bits apply here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.l0_btb_off, cfg_i.tage_off, cfg_i.ind_off, cfg_i.ras_off,
                        cfg_i.loop_buffer_off, cfg_i.sp_tracker_off, cfg_i.prefetch_off};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(ReqValidKnown_A, req_valid_i)
  `FLU_ASSERT(NowOnlyValid_A, (UcReqPorts'(now_valid) & ~req_valid_i) == '0)

  // A request without a record comes with the lookup of its own window
  for (genvar port = 0; port < UcReqPorts; port++) begin : g_now_check
    `FLU_ASSERT(NowLookedUp_A, now_valid[port] |-> (lookup_valid_i[port] &&
                (lookup_i[port].window == req_i[port].window) &&
                (lookup_i[port].start == req_i[port].start)))
  end
  `FLU_ASSERT(ReqContiguous_A, (req_valid_i & (req_valid_i + 1'b1)) == '0)
  `FLU_ASSERT(LanesWithinLimit_A, $countones(read_banks) <= UcReadLanes)
  `FLU_ASSERT(TakeWithinValid_A, (take & ~req_valid_i) == '0)
  `FLU_ASSERT(TakeInOrder_A, (take & (take + 1'b1)) == '0)
  `FLU_ASSERT(CommitAvoidsReads_A, (bank_read & commit_banks) == '0)
  `FLU_ASSERT(NoTakeWhilePoisoned_A, poisoned_q |-> (take == '0))
  `FLU_ASSERT(ClearNoCommit_A, clear_all |-> !commit_valid)

endmodule
