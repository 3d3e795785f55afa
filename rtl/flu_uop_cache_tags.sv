// ============================================================================
// flu_uop_cache_tags.sv
// Uop cache tags, lookups, delivery checks and victims
// ============================================================================

module flu_uop_cache_tags
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  context_t                            context_i,
    input  logic                                lookup_enable_i,
    input  logic            [UcLookupPorts-1:0] lookup_valid_i,
    input  uc_lookup_t                          lookup_i           [UcLookupPorts],
    output logic            [UcLookupPorts-1:0] lookup_resp_valid_o,
    output uc_lookup_resp_t                     lookup_resp_o      [UcLookupPorts],
    input  uc_req_t                             check_i            [   UcReqPorts],
    output uc_check_t                           check_o            [   UcReqPorts],
    input  logic                                bcast_valid_i,
    input  ic_ref_t                             bcast_i,
    input  logic                                clear_all_i,
    input  logic                                victim_valid_i,
    input  uc_set_t                             victim_set_i,
    input  uc_window_id_t                       window_i,
    output uc_way_t         [    UcMaxWays-1:0] victims_o,
    input  logic                                commit_pending_i,
    input  logic                                commit_valid_i,
    input  uc_commit_t                          commit_i,
    input  logic                                drop_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // Only the valid bits are reset; a tag is read only behind its valid bit.
  uc_way_mask_t                 valid_q   [UcSets];
  uc_way_mask_t                 valid_d   [UcSets];
  uc_tag_t                      tag_q     [UcSets] [UcWays];

  uc_way_mask_t                 recent_q;
  uc_way_mask_t                 recent_d;
  uc_way_mask_t                 last_q;
  uc_way_mask_t                 last_d;
  uc_way_t                      rotate_q;
  uc_way_t                      rotate_d;

  uc_way_t      [UcMaxWays-1:0] victims_q;
  uc_way_t      [UcMaxWays-1:0] victims_d;

  // --------------------------------------------------------------------------
  // Broadcast match
  // --------------------------------------------------------------------------

  uc_way_mask_t                 bcast_hit [UcSets];
  uc_way_mask_t                 live      [UcSets];

  always_comb begin
    for (int set = 0; set < UcSets; set++) begin
      for (int way = 0; way < UcWays; way++) begin
        bcast_hit[set][way] = bcast_valid_i &&
            ((tag_q[set][way].win.ic == bcast_i) ||
             (tag_q[set][way].win.carried && (tag_q[set][way].win.carried_ic == bcast_i)));
      end
      live[set] = clear_all_i ? '0 : (valid_q[set] & ~bcast_hit[set]);
    end
  end

  // --------------------------------------------------------------------------
  // Commit ways
  // --------------------------------------------------------------------------

  // The commit writes the registered victims and clears every other way of
  // its set that holds the same window, entry parcel and context (DR-7).
  // Those ways are compared one cycle ahead, against the entry that the
  // fill buffer holds or loads, and a commit of that cycle is taken into
  // account, so the commit cycle only applies registered masks.
  uc_way_mask_t chosen;
  uc_way_mask_t same_d;
  uc_way_mask_t same_q;
  uc_way_mask_t clear_same;

  always_comb begin
    chosen = '0;
    for (int part = 0; part < UcMaxWays; part++) begin
      if (uc_part_t'(part) <= commit_i.win.last_part) begin
        chosen[victims_q[part]] = 1'b1;
      end
    end
    clear_same = same_q & ~chosen;

    for (int way = 0; way < UcWays; way++) begin
      same_d[way] = valid_q[window_i.set][way] && uc_same_window(
        tag_q[window_i.set][way].win,
        window_i.addr,
        window_i.start,
        window_i.ctx,
        window_i.global_page
      );
    end
    if (commit_pending_i && (commit_i.set == window_i.set)) begin
      same_d = same_d & ~chosen;
      if (uc_same_window(
              commit_i.win, window_i.addr, window_i.start, window_i.ctx, window_i.global_page
          )) begin
        same_d = same_d | chosen;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    same_q <= same_d;
  end

  // --------------------------------------------------------------------------
  // Lookups
  // --------------------------------------------------------------------------

  // The response register holds the compare and the fields of the head way,
  // and the range rule runs on the registered fields.
  uc_ctx_t                            ctx;
  logic           [UcLookupPorts-1:0] resp_valid_d;
  logic           [UcLookupPorts-1:0] resp_valid_q;
  uc_lookup_raw_t                     resp_d       [UcLookupPorts];
  uc_lookup_raw_t                     resp_q       [UcLookupPorts];

  assign ctx = uc_ctx_of(context_i);

  for (genvar port = 0; port < UcLookupPorts; port++) begin : g_lookup
    uc_set_t                      set;
    uc_tag_addr_t                 addr;
    uc_way_mask_t                 match;
    uc_way_mask_t                 vec_ok;
    uc_way_mask_t                 part_hit[UcMaxWays];
    logic         [UcMaxWays-1:0] found;

    // Only the range fields of the head way are registered
    /* verilator lint_off UNUSEDSIGNAL */
    uc_window_t                   head;
    /* verilator lint_on UNUSEDSIGNAL */

    assign set  = lookup_i[port].window[UcSetWidth-1:0];
    assign addr = lookup_i[port].window[WindowAddrWidth-1:UcSetWidth];

    always_comb begin
      for (int way = 0; way < UcWays; way++) begin
        vec_ok[way] = !tag_q[set][way].win.vec ||
            (!lookup_i[port].vstate.unknown &&
             (tag_q[set][way].win.entry_vtype == lookup_i[port].vstate.vtype));
        match[way] = live[set][way] && vec_ok[way] &&
            (uc_same_window(tag_q[set][way].win, addr, lookup_i[port].start, ctx, 1'b0) ||
             ((lookup_i[port].start == '0) &&
              uc_same_window(tag_q[set][way].win, addr, UcCarriedStart, ctx, 1'b0)));
      end

      // Ways by part, and the head way's window fields
      head = '0;
      resp_d[port] = '0;
      resp_d[port].ftq = lookup_i[port].ftq;
      for (int part = 0; part < UcMaxWays; part++) begin
        for (int way = 0; way < UcWays; way++) begin
          part_hit[part][way] = match[way] && (tag_q[set][way].part == uc_part_t'(part));
        end
        found[part] = (part_hit[part] != '0);
        for (int way = 0; way < UcWays; way++) begin
          if (part_hit[part][way]) begin
            resp_d[port].ways[part] = uc_way_t'(way);
          end
        end
      end
      // Every way of a window holds the same window fields
      for (int way = 0; way < UcWays; way++) begin
        if (match[way]) begin
          head = head | tag_q[set][way].win;
        end
      end

      resp_d[port].complete = lookup_enable_i && !context_i.single_step && found[0];
      for (int part = 1; part < UcMaxWays; part++) begin
        if ((uc_part_t'(part) <= head.last_part) && !found[part]) begin
          resp_d[port].complete = 1'b0;
        end
      end
      resp_d[port].carried    = (head.start == UcCarriedStart);
      resp_d[port].last_part  = head.last_part;
      resp_d[port].cached_end = head.end_parcel;
      resp_d[port].cf_mask    = head.cf_mask;
      resp_d[port].jump_mask  = head.jump_mask;
      resp_d[port].iend_mask  = head.iend_mask;
      resp_d[port].end_parcel = lookup_i[port].end_parcel;
      resp_d[port].taken      = lookup_i[port].taken;
      resp_valid_d[port]      = lookup_valid_i[port] && !drop_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= '0;
    end else begin
      resp_valid_q <= resp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < UcLookupPorts; port++) begin
      if (resp_valid_d[port]) begin
        resp_q[port] <= resp_d[port];
      end
    end
  end

  always_comb begin
    uc_window_t head;
    for (int port = 0; port < UcLookupPorts; port++) begin
      head = '0;
      head.end_parcel = resp_q[port].cached_end;
      head.cf_mask = resp_q[port].cf_mask;
      head.jump_mask = resp_q[port].jump_mask;
      head.iend_mask = resp_q[port].iend_mask;
      lookup_resp_o[port] = '0;
      lookup_resp_o[port].ftq = resp_q[port].ftq;
      lookup_resp_o[port].hit = resp_q[port].complete &&
          uc_range_hit(head, resp_q[port].end_parcel, resp_q[port].taken);
      if (lookup_resp_o[port].hit) begin
        lookup_resp_o[port].carried   = resp_q[port].carried;
        lookup_resp_o[port].last_part = resp_q[port].last_part;
        lookup_resp_o[port].ways      = resp_q[port].ways;
      end
    end
  end

  assign lookup_resp_valid_o = resp_valid_q;

  // --------------------------------------------------------------------------
  // Delivery checks
  // --------------------------------------------------------------------------

  // Each request finds its ways among the tags of this cycle. A way cleared
  // by a broadcast, fence.i or sfence.vma in the cycle, and a way that the
  // commit of the cycle writes or clears, do not count. The match mask of
  // every way of the window is ready early for the take and the bank reads.
  for (genvar port = 0; port < UcReqPorts; port++) begin : g_check
    uc_set_t                      set;
    uc_tag_addr_t                 addr;
    uc_way_mask_t                 usable;
    uc_way_mask_t                 match;
    uc_way_mask_t                 part_hit [UcMaxWays];
    logic         [UcMaxWays-1:0] found;
    uc_count_t    [   UcWays-1:0] way_kept;
    uc_window_t                   win;
    logic                         complete;

    assign set  = check_i[port].window[UcSetWidth-1:0];
    assign addr = check_i[port].window[WindowAddrWidth-1:UcSetWidth];

    always_comb begin
      usable = live[set];
      if (commit_pending_i && (commit_i.set == set)) begin
        usable = usable & ~(chosen | same_q);
      end
      for (int way = 0; way < UcWays; way++) begin
        match[way] = usable[way] &&
            uc_same_window(tag_q[set][way].win, addr, check_i[port].start, ctx, 1'b0);
      end

      // Kept uops of every way of the set, counted beside the compare from
      // the stored instruction ends. A way past the end keeps none, because
      // the ends rise in program order, and no uop ends past the cached end,
      // so an end that is not final needs no cut here.
      for (int way = 0; way < UcWays; way++) begin
        way_kept[way] = '0;
        for (int slot = 0; slot < UcUopsPerWay; slot++) begin
          if ((uc_count_t'(slot) < tag_q[set][way].count) &&
              (tag_q[set][way].ends[slot] <= check_i[port].end_parcel)) begin
            way_kept[way] = way_kept[way] + uc_count_t'(1);
          end
        end
      end

      check_o[port] = '0;
      check_o[port].match = match;
      for (int part = 0; part < UcMaxWays; part++) begin
        for (int way = 0; way < UcWays; way++) begin
          part_hit[part][way] = match[way] && (tag_q[set][way].part == uc_part_t'(part));
        end
        found[part] = (part_hit[part] != '0);
        for (int way = 0; way < UcWays; way++) begin
          if (part_hit[part][way]) begin
            check_o[port].ways[part] = check_o[port].ways[part] | uc_way_t'(way);
            check_o[port].kept[part] = check_o[port].kept[part] | way_kept[way];
          end
        end
      end

      // Every way of a window holds the same window fields
      win = '0;
      for (int way = 0; way < UcWays; way++) begin
        if (match[way]) begin
          win = win | tag_q[set][way].win;
        end
      end

      complete = found[0];
      for (int part = 1; part < UcMaxWays; part++) begin
        if ((uc_part_t'(part) <= win.last_part) && !found[part]) begin
          complete = 1'b0;
        end
      end
      check_o[port].complete = complete;
      check_o[port].win = win;
      check_o[port].found = found;
    end
  end

  // --------------------------------------------------------------------------
  // Victims
  // --------------------------------------------------------------------------

  // Victims are picked when a fill's first chunk names its set, and are
  // registered for its commit. Free ways come first, then ways outside the
  // last two commits and the neighbouring windows, so three consecutive
  // windows sit in different banks.
  // The valid bits are those at the start of the cycle with a commit of the
  // cycle added, so a way broadcast in the cycle still counts as taken.
  // Each way is ranked by its class and its place after the rotating
  // pointer, and the three best ranks are the victims in order.
  localparam int unsigned KeyWidth = 2 + UcWayWidth;

  typedef logic [KeyWidth-1:0] victim_key_t;

  localparam int unsigned NeighbourReach = 2;

  uc_way_mask_t victim_taken;
  uc_way_mask_t victim_recent;
  uc_way_mask_t victim_neighbour;
  victim_key_t victim_key[UcWays];
  int unsigned victim_rank[UcWays];

  // Ways that hold the windows up to two before and after the fill's window
  // in the same 2 KiB region, which lie in the neighbouring sets, so that a
  // loop filled out of order still gets three banks
  always_comb begin
    int      neighbour;
    uc_set_t neighbour_set;

    victim_neighbour = '0;
    for (int offset = 1; offset <= NeighbourReach; offset++) begin
      for (int side = 0; side < 2; side++) begin
        neighbour = (side == 0) ? int'(victim_set_i) - offset : int'(victim_set_i) + offset;
        neighbour_set = uc_set_t'(neighbour);
        if ((neighbour >= 0) && (neighbour < UcSets)) begin
          for (int way = 0; way < UcWays; way++) begin
            if (valid_q[neighbour_set][way] &&
                (tag_q[neighbour_set][way].win.addr == window_i.addr)) begin
              victim_neighbour[way] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    logic [1:0] level;

    victim_taken  = valid_q[victim_set_i];
    victim_recent = recent_q | victim_neighbour;
    if (commit_pending_i) begin
      victim_recent = chosen | last_q | victim_neighbour;
      if (commit_i.set == victim_set_i) begin
        victim_taken = victim_taken | chosen;
      end
    end

    for (int way = 0; way < UcWays; way++) begin
      if (!victim_taken[way] && !victim_recent[way]) begin
        level = 2'd0;
      end else if (!victim_taken[way]) begin
        level = 2'd1;
      end else if (!victim_recent[way]) begin
        level = 2'd2;
      end else begin
        level = 2'd3;
      end
      victim_key[way] = {level, uc_way_t'(uc_way_t'(way) - rotate_q)};
    end

    for (int way = 0; way < UcWays; way++) begin
      victim_rank[way] = 0;
      for (int other = 0; other < UcWays; other++) begin
        if ((other != way) && (victim_key[other] < victim_key[way])) begin
          victim_rank[way]++;
        end
      end
    end

    victims_d = '0;
    for (int part = 0; part < UcMaxWays; part++) begin
      for (int way = 0; way < UcWays; way++) begin
        if (victim_rank[way] == part) begin
          victims_d[part] = uc_way_t'(way);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (victim_valid_i) begin
      victims_q <= victims_d;
    end
  end

  assign victims_o = victims_q;

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------

  always_comb begin
    for (int set = 0; set < UcSets; set++) begin
      valid_d[set] = live[set];
    end
    recent_d = recent_q;
    last_d   = last_q;
    rotate_d = rotate_q;
    if (commit_valid_i) begin
      valid_d[commit_i.set] = (live[commit_i.set] & ~clear_same) | chosen;
      last_d = chosen;
      recent_d = chosen | last_q;
      rotate_d = rotate_q + uc_way_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < UcSets; set++) begin
        valid_q[set] <= '0;
      end
      recent_q <= '0;
      last_q   <= '0;
      rotate_q <= '0;
    end else begin
      valid_q  <= valid_d;
      recent_q <= recent_d;
      last_q   <= last_d;
      rotate_q <= rotate_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit_i.win.last_part) begin
          tag_q[commit_i.set][victims_q[part]] <= '{
              win: commit_i.win,
              part: uc_part_t'(part),
              count: commit_i.count[part],
              ends: commit_i.ends[part]
          };
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(LookupValidKnown_A, lookup_valid_i)
  `FLU_ASSERT_KNOWN(CommitValidKnown_A, commit_valid_i)
  `FLU_ASSERT(CommitNoClear_A, commit_valid_i |-> !clear_all_i)
  `FLU_ASSERT(CommitWaysDistinct_A, commit_valid_i |-> ($countones(chosen)
                                    == int'(commit_i.win.last_part) + 1))

  // One valid way per window, entry parcel and part in the last set written
  uc_set_t last_set_q;

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      last_set_q <= commit_i.set;
    end
  end

  for (genvar way = 0; way < UcWays; way++) begin : g_unique
    for (genvar other = way + 1; other < UcWays; other++) begin : g_other
      `FLU_ASSERT(UniqueWindowPart_A,
                  $past(
                      commit_valid_i
                  ) |-> !(valid_q[last_set_q][way] && valid_q[last_set_q][other] &&
                          (tag_q[last_set_q][way].win.addr == tag_q[last_set_q][other].win.addr) &&
                          (tag_q[last_set_q][way].win.start == tag_q[last_set_q][other].win.start)
                          && (tag_q[last_set_q][way].win.ctx == tag_q[last_set_q][other].win.ctx) &&
                          (tag_q[last_set_q][way].part == tag_q[last_set_q][other].part)))
    end
  end

endmodule
