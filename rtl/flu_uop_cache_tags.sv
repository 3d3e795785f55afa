// ============================================================================
// flu_uop_cache_tags.sv
// Uop cache tags, lookups, delivery check and victims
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
    input  logic                                check_valid_i,
    input  uc_dlv_req_t                         check_i,
    output logic                                check_hit_o,
    output uc_part_t                            check_needed_o,
    output uc_tag_t         [    UcMaxWays-1:0] check_tags_o,
    input  logic                                bcast_valid_i,
    input  ic_ref_t                             bcast_i,
    input  logic                                clear_all_i,
    input  logic                                commit_valid_i,
    input  uc_commit_t                          commit_i,
    input  uc_way_mask_t                        commit_avoid_i,
    output uc_way_t         [    UcMaxWays-1:0] commit_ways_o,
    input  logic                                drop_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // Only the valid bits are reset; a tag is read only behind its valid bit.
  uc_way_mask_t valid_q  [UcSets];
  uc_way_mask_t valid_d  [UcSets];
  uc_tag_t      tag_q    [UcSets] [UcWays];

  uc_way_mask_t recent_q;
  uc_way_mask_t recent_d;
  uc_way_mask_t last_q;
  uc_way_mask_t last_d;
  uc_way_t      rotate_q;
  uc_way_t      rotate_d;

  // --------------------------------------------------------------------------
  // Broadcast match
  // --------------------------------------------------------------------------

  uc_way_mask_t bcast_hit[UcSets];
  uc_way_mask_t live     [UcSets];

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
  // Lookups
  // --------------------------------------------------------------------------

  uc_ctx_t                             ctx;
  logic            [UcLookupPorts-1:0] resp_valid_d;
  logic            [UcLookupPorts-1:0] resp_valid_q;
  uc_lookup_resp_t                     resp_d       [UcLookupPorts];
  uc_lookup_resp_t                     resp_q       [UcLookupPorts];

  assign ctx = uc_ctx_of(context_i);

  for (genvar port = 0; port < UcLookupPorts; port++) begin : g_lookup
    uc_set_t                      set;
    uc_tag_addr_t                 addr;
    uc_way_mask_t                 match;
    uc_way_mask_t                 vec_ok;
    uc_way_mask_t                 part_hit [UcMaxWays];
    logic         [UcMaxWays-1:0] found;
    uc_window_t                   head;
    logic                         complete;

    assign set  = lookup_i[port].window[UcSetWidth-1:0];
    assign addr = lookup_i[port].window[WindowAddrWidth-1:UcSetWidth];

    always_comb begin
      for (int way = 0; way < UcWays; way++) begin
        vec_ok[way] = !tag_q[set][way].win.vec ||
            (!lookup_i[port].vstate.unknown &&
             (tag_q[set][way].win.entry_vtype == lookup_i[port].vstate.vtype));
        match[way] = live[set][way] && vec_ok[way] &&
            uc_same_window(tag_q[set][way].win, addr, lookup_i[port].start, ctx, 1'b0);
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
      for (int way = 0; way < UcWays; way++) begin
        if (part_hit[0][way]) begin
          head = tag_q[set][way].win;
        end
      end

      complete = found[0];
      for (int part = 1; part < UcMaxWays; part++) begin
        if ((uc_part_t'(part) <= head.last_part) && !found[part]) begin
          complete = 1'b0;
        end
      end

      resp_d[port].hit = lookup_enable_i && !context_i.single_step && complete &&
          uc_range_hit(head, lookup_i[port].end_parcel, lookup_i[port].taken);
      resp_d[port].last_part = resp_d[port].hit ? head.last_part : '0;
      if (!resp_d[port].hit) begin
        resp_d[port].ways = '0;
      end
      resp_valid_d[port] = lookup_valid_i[port] && !drop_i;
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

  assign lookup_resp_valid_o = resp_valid_q;
  assign lookup_resp_o       = resp_q;

  // --------------------------------------------------------------------------
  // Delivery check
  // --------------------------------------------------------------------------

  // The hinted ways are checked against the tags of this cycle, after its
  // broadcast, so a way cleared in the read cycle fails the check.
  uc_set_t      check_set;
  uc_tag_addr_t check_addr;
  logic         check_ok;

  logic         unused_check_ftq;

  assign unused_check_ftq = ^check_i.ftq;
  assign check_set = check_i.window[UcSetWidth-1:0];
  assign check_addr = check_i.window[WindowAddrWidth-1:UcSetWidth];

  always_comb begin
    check_ok = check_valid_i;
    for (int part = 0; part < UcMaxWays; part++) begin
      check_tags_o[part] = tag_q[check_set][check_i.ways[part]];
      if (uc_part_t'(part) <= check_i.last_part) begin
        if (!live[check_set][check_i.ways[part]]) begin
          check_ok = 1'b0;
        end else if (!uc_same_window(
                check_tags_o[part].win, check_addr, check_i.start, ctx, 1'b0
            ) || (check_tags_o[part].part != uc_part_t'(part)) ||
                (check_tags_o[part].win.last_part != check_i.last_part)) begin
          check_ok = 1'b0;
        end
      end
    end
    if (check_ok && !uc_range_hit(check_tags_o[0].win, check_i.end_parcel, check_i.taken)) begin
      check_ok = 1'b0;
    end
    check_hit_o = check_ok;
    check_needed_o = check_ok ?
        uc_parts_needed(check_tags_o, check_i.last_part, check_i.end_parcel) : '0;
  end

  // --------------------------------------------------------------------------
  // Victims
  // --------------------------------------------------------------------------

  // Free ways (invalid, or holding the same window) come first, then ways
  // not written by the last two commits. Banks read by delivery in this
  // cycle are never chosen, so a commit never meets a read.
  uc_way_mask_t same;
  uc_way_mask_t chosen;
  uc_way_mask_t classes[4];
  uc_way_mask_t rotated;
  uc_way_mask_t clear_same;

  always_comb begin
    uc_way_mask_t open_ways;
    logic         picked;

    for (int way = 0; way < UcWays; way++) begin
      same[way] = valid_q[commit_i.set][way] && uc_same_window(
        tag_q[commit_i.set][way].win,
        commit_i.win.addr,
        commit_i.win.start,
        commit_i.win.ctx,
        commit_i.win.global_page
      );
    end
    open_ways = ~commit_avoid_i;
    classes[0] = (~live[commit_i.set] | same) & open_ways & ~recent_q;
    classes[1] = (~live[commit_i.set] | same) & open_ways;
    classes[2] = open_ways & ~recent_q;
    classes[3] = open_ways;

    chosen = '0;
    commit_ways_o = '0;
    for (int part = 0; part < UcMaxWays; part++) begin
      picked = 1'b0;
      for (int level = 0; level < 4; level++) begin
        for (int step = 0; step < UcWays; step++) begin
          rotated[step] = classes[level][uc_way_t'(step + int'(rotate_q))] &&
              !chosen[uc_way_t'(step + int'(rotate_q))];
        end
        for (int step = UcWays - 1; step >= 0; step--) begin
          if (!picked && rotated[step]) begin
            commit_ways_o[part] = uc_way_t'(step + int'(rotate_q));
          end
        end
        if (!picked && (rotated != '0)) begin
          picked = 1'b1;
        end
      end
      if (uc_part_t'(part) <= commit_i.win.last_part) begin
        chosen[commit_ways_o[part]] = 1'b1;
      end
    end
    clear_same = same & ~chosen;
  end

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
          tag_q[commit_i.set][commit_ways_o[part]] <= '{
              win: commit_i.win,
              part: uc_part_t'(part),
              count: commit_i.count[part],
              first_end: commit_i.first_end[part]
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
  `FLU_ASSERT(CommitAvoidsReads_A, commit_valid_i |-> ((chosen & commit_avoid_i) == '0))
  `FLU_ASSERT(CommitWaysDistinct_A, commit_valid_i |-> ($countones(chosen)
                                    == int'(commit_i.win.last_part) + 1))
  `FLU_ASSERT(CheckPartsInRange_A, check_valid_i |-> (int'(check_i.last_part) < UcMaxWays))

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
