// ============================================================================
// flu_uop_cache_tags.sv
// Uop cache flop tags, lookups, commit compare and victims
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
    input  logic            [UcLookupPorts-1:0] lookup_quiet_i,
    output uc_rec_t                             now_rec_o          [UcLookupPorts],
    output logic            [UcLookupPorts-1:0] lookup_resp_valid_o,
    output uc_lookup_resp_t                     lookup_resp_o      [UcLookupPorts],
    output uc_rec_t                             lookup_rec_o       [UcLookupPorts],
    input  uc_kill_t                            kill_i,
    input  logic                                clear_all_i,
    input  logic                                victim_valid_i,
    input  uc_set_t                             victim_set_i,
    input  uc_window_id_t                       window_i,
    output uc_way_t         [    UcMaxWays-1:0] victims_o,
    input  logic                                commit_pending_i,
    input  logic                                commit_valid_i,
    input  uc_commit_t                          commit_i,
    output logic                                commit_write_o,
    output logic                                commit_may_write_o,
    output uc_way_mask_t                        commit_ways_o,
    input  logic                                drop_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // Only the valid bits are reset; a tag is read only behind its valid bit.
  uc_way_mask_t                 valid_q  [UcSets];
  uc_way_mask_t                 valid_d  [UcSets];
  uc_tag_t                      tag_q    [UcSets] [UcWays];

  uc_way_mask_t                 recent_q;
  uc_way_mask_t                 recent_d;
  uc_way_mask_t                 last_q;
  uc_way_mask_t                 last_d;
  uc_way_t                      rotate_q;
  uc_way_t                      rotate_d;

  uc_way_t      [UcMaxWays-1:0] victims_q;
  uc_way_t      [UcMaxWays-1:0] victims_d;

  // --------------------------------------------------------------------------
  // Broadcast in place
  // --------------------------------------------------------------------------

  // The registered broadcast is compared with the small reference fields of
  // every way. The I-cache set of a reference follows from the window, so
  // only the sets of the line's own two windows and the first window of the
  // next line can match.
  uc_way_mask_t bcast_hit[UcSets];
  uc_way_mask_t live     [UcSets];

  always_comb begin
    window_addr_t window;
    for (int set = 0; set < UcSets; set++) begin
      for (int way = 0; way < UcWays; way++) begin
        window = uc_window_of(tag_q[set][way].addr, uc_set_t'(set));
        bcast_hit[set][way] = kill_i.bcast &&
            (((uc_line_set(window) == kill_i.bcast_ref.set) &&
              (tag_q[set][way].ic_way == kill_i.bcast_ref.way)) ||
             (tag_q[set][way].carried && (uc_carried_set(window) == kill_i.bcast_ref.set) &&
              (tag_q[set][way].carried_way == kill_i.bcast_ref.way)));
      end
      live[set] = clear_all_i ? '0 : (valid_q[set] & ~bcast_hit[set]);
    end
  end

  // --------------------------------------------------------------------------
  // Commit ways
  // --------------------------------------------------------------------------

  // The commit writes the registered victims and clears every other way of
  // its set that holds the same window, entry parcel and context (DR-7).
  // A valid copy that covers the new entry makes the commit write nothing.
  // Both are compared one cycle ahead against the entry that the fill buffer
  // loads or holds, with a commit of that cycle taken into account.
  uc_way_mask_t chosen;
  uc_way_mask_t same_d;
  uc_way_mask_t same_q;
  logic         cover_d;
  logic         cover_q;
  uc_way_mask_t clear_same;
  logic         covered;
  logic         may_write;
  logic         commit_write;

  function automatic logic covers(logic vec, vtype_t entry_vtype, parcel_t end_parcel,
                                  logic carry_out, logic new_vec, vtype_t new_vtype,
                                  parcel_t new_end, logic new_carry_out);
    return (vec == new_vec) && (!vec || (entry_vtype == new_vtype)) &&
        ((end_parcel > new_end) || ((end_parcel == new_end) && (carry_out || !new_carry_out)));
  endfunction

  always_comb begin
    chosen = '0;
    for (int part = 0; part < UcMaxWays; part++) begin
      if (uc_part_t'(part) <= commit_i.tag.last_part) begin
        chosen[victims_q[part]] = 1'b1;
      end
    end
    clear_same = same_q & ~chosen;
    covered = cover_q && ((same_q & bcast_hit[commit_i.set]) == '0);
    may_write = commit_pending_i && !covered;
    commit_write = commit_valid_i && !covered;
  end

  always_comb begin
    uc_set_t                      set;
    uc_way_mask_t                 kept;
    logic    [UcMaxWays-1:0]      found;
    uc_tag_t                      head;
    logic                         complete;

    set = window_i.set;
    for (int way = 0; way < UcWays; way++) begin
      same_d[way] = live[set][way] && uc_same_window(
          tag_q[set][way], window_i.addr, window_i.start, window_i.ctx, window_i.global_page
      );
    end
    kept = same_d;
    if (commit_write && (commit_i.set == set)) begin
      kept = same_d & ~(chosen | clear_same);
    end

    head = '0;
    found = '0;
    for (int way = 0; way < UcWays; way++) begin
      if (kept[way]) begin
        head = head | tag_q[set][way];
        for (int part = 0; part < UcMaxWays; part++) begin
          if (tag_q[set][way].part == uc_part_t'(part)) begin
            found[part] = 1'b1;
          end
        end
      end
    end
    complete = found[0];
    for (int part = 1; part < UcMaxWays; part++) begin
      if ((uc_part_t'(part) <= head.last_part) && !found[part]) begin
        complete = 1'b0;
      end
    end
    cover_d = complete &&
        covers(head.vec, head.entry_vtype, head.end_parcel, head.carry_out, window_i.vec,
               window_i.entry_vtype, window_i.end_parcel, window_i.carry_out);
    same_d = kept;

    // A commit of the same window in this cycle
    if (commit_write && (commit_i.set == set) && uc_same_window(
            commit_i.tag, window_i.addr, window_i.start, window_i.ctx, window_i.global_page
        )) begin
      same_d  = kept | chosen;
      cover_d = covers(commit_i.tag.vec, commit_i.tag.entry_vtype, commit_i.tag.end_parcel,
                       commit_i.tag.carry_out, window_i.vec, window_i.entry_vtype,
                       window_i.end_parcel, window_i.carry_out);
    end
  end

  always_ff @(posedge clk_i) begin
    same_q  <= same_d;
    cover_q <= cover_d;
  end

  assign commit_write_o     = commit_write;
  assign commit_may_write_o = may_write;
  assign commit_ways_o  = chosen | clear_same;

  // --------------------------------------------------------------------------
  // Lookups
  // --------------------------------------------------------------------------

  // Each port compares the ways of one set. A request without a record takes
  // the compare of the port of its own index, which looks up its window in
  // the same cycle and gives no response, because the request's end is not
  // final. The compare leaves out the ways that a broadcast, a
  // clear or the commit of the cycle touch, and the response stage fails the
  // records of lookups that such an event of the lookup cycle touched.
  uc_ctx_t ctx;

  logic [UcLookupPorts-1:0] resp_valid_d;
  logic [UcLookupPorts-1:0] resp_valid_q;
  uc_lookup_t               resp_lookup_q[UcLookupPorts];
  uc_rec_t                  resp_rec_q   [UcLookupPorts];
  uc_rec_t                  compare_rec  [UcLookupPorts];
  logic                     resp_enable_q;

  assign ctx = uc_ctx_of(context_i);

  for (genvar port = 0; port < UcLookupPorts; port++) begin : g_lookup
    window_addr_t                 window;
    offset_t                      start;
    logic                         carried_too;
    uc_set_t                      set;
    uc_tag_addr_t                 addr;
    uc_way_mask_t                 usable;
    uc_way_mask_t                 exact;
    uc_way_mask_t                 carried_match;
    uc_way_mask_t                 match;
    logic         [UcMaxWays-1:0] found;
    uc_tag_t                      head;

    assign window = lookup_i[port].window;
    assign start = lookup_i[port].start;
    assign carried_too = (lookup_i[port].start == '0);
    assign set = window[UcSetWidth-1:0];
    assign addr = window[WindowAddrWidth-1:UcSetWidth];

    always_comb begin
      usable = live[set];
      if (may_write && (commit_i.set == set)) begin
        usable = usable & ~(chosen | same_q);
      end
      // A window start takes the carried-in version only when the set holds
      // no version that starts at the window start
      for (int way = 0; way < UcWays; way++) begin
        exact[way] = usable[way] && uc_same_window(tag_q[set][way], addr, start, ctx, 1'b0);
        carried_match[way] = usable[way] && carried_too &&
            uc_same_window(tag_q[set][way], addr, UcCarriedStart, ctx, 1'b0);
      end
      match = (exact != '0) ? exact : carried_match;

      compare_rec[port] = '0;
      head = '0;
      found = '0;
      for (int way = 0; way < UcWays; way++) begin
        if (match[way]) begin
          head = head | tag_q[set][way];
        end
        for (int part = 0; part < UcMaxWays; part++) begin
          if (match[way] && (tag_q[set][way].part == uc_part_t'(part))) begin
            found[part] = 1'b1;
            compare_rec[port].ways[part] = compare_rec[port].ways[part] | uc_way_t'(way);
            compare_rec[port].counts[part] = compare_rec[port].counts[part] |
                tag_q[set][way].count;
          end
        end
      end

      compare_rec[port].hit = found[0];
      for (int part = 1; part < UcMaxWays; part++) begin
        if ((uc_part_t'(part) <= head.last_part) && !found[part]) begin
          compare_rec[port].hit = 1'b0;
        end
      end
      compare_rec[port].set             = set;
      compare_rec[port].start           = head.start;
      compare_rec[port].last_part       = head.last_part;
      compare_rec[port].ic.set          = uc_line_set(window);
      compare_rec[port].ic.way          = head.ic_way;
      compare_rec[port].carried         = head.carried;
      compare_rec[port].carried_ic.set  = uc_carried_set(window);
      compare_rec[port].carried_ic.way  = head.carried_way;
      compare_rec[port].vec             = head.vec;
      compare_rec[port].entry_vtype     = head.entry_vtype;
      compare_rec[port].end_parcel      = head.end_parcel;
      compare_rec[port].carry_out       = head.carry_out;
      resp_valid_d[port] = lookup_valid_i[port] && !lookup_quiet_i[port] && !drop_i;
    end

    assign now_rec_o[port] = compare_rec[port];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= '0;
    end else begin
      resp_valid_q <= resp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    resp_enable_q <= lookup_enable_i && !context_i.single_step;
    for (int port = 0; port < UcLookupPorts; port++) begin
      if (resp_valid_d[port]) begin
        resp_lookup_q[port] <= lookup_i[port];
        resp_rec_q[port]    <= compare_rec[port];
      end
    end
  end

  // The range rule of the lookup needs only the cached end. The mask checks
  // read the data row at delivery. A context change does not fail these
  // records, because their lookups already used the new context.
  always_comb begin
    for (int port = 0; port < UcLookupPorts; port++) begin
      lookup_rec_o[port] = resp_rec_q[port];
      lookup_rec_o[port].hit = resp_rec_q[port].hit && resp_enable_q &&
          (resp_lookup_q[port].end_parcel <= resp_rec_q[port].end_parcel) &&
          !uc_killed(kill_i, resp_rec_q[port], 1'b0);
      lookup_resp_o[port] = '0;
      lookup_resp_o[port].ftq = resp_lookup_q[port].ftq;
      lookup_resp_o[port].hit = lookup_rec_o[port].hit;
      if (lookup_rec_o[port].hit) begin
        lookup_resp_o[port].carried   = (resp_rec_q[port].start == UcCarriedStart);
        lookup_resp_o[port].last_part = resp_rec_q[port].last_part;
        lookup_resp_o[port].ways      = resp_rec_q[port].ways;
      end
    end
  end

  assign lookup_resp_valid_o = resp_valid_q;

  // --------------------------------------------------------------------------
  // Victims
  // --------------------------------------------------------------------------

  // Victims are picked when a fill's first chunk names its set, and are
  // registered for its commit. Free ways come first, then ways outside the
  // last two commits and the ways of neighbouring windows, so three
  // consecutive windows sit in different banks. The neighbours come from a
  // short list of recent commits rather than from the tags, so the victim
  // choice reads only the valid bits of its set.
  localparam int unsigned KeyWidth = 2 + UcWayWidth;
  localparam int unsigned NeighbourReach = 2;
  localparam int unsigned RecentCommits = 8;

  typedef logic [KeyWidth-1:0] victim_key_t;
  typedef logic [$clog2(RecentCommits)-1:0] recent_idx_t;

  logic         [RecentCommits-1:0] history_valid_q;
  window_addr_t                     history_window_q [RecentCommits];
  uc_way_mask_t                     history_ways_q   [RecentCommits];
  recent_idx_t                      history_next_q;

  uc_way_mask_t                     victim_taken;
  uc_way_mask_t                     victim_recent;
  uc_way_mask_t                     victim_neighbour;
  victim_key_t                      victim_key       [UcWays];
  int unsigned                      victim_rank      [UcWays];

  always_comb begin
    int distance;

    victim_neighbour = '0;
    for (int entry = 0; entry < RecentCommits; entry++) begin
      distance = int'(history_window_q[entry][UcSetWidth-1:0]) - int'(victim_set_i);
      if (history_valid_q[entry] &&
          (history_window_q[entry][WindowAddrWidth-1:UcSetWidth] ==
           window_i.addr) &&
          (distance != 0) && (distance >= -int'(NeighbourReach)) &&
          (distance <= int'(NeighbourReach))) begin
        victim_neighbour = victim_neighbour | history_ways_q[entry];
      end
    end
  end

  always_comb begin
    logic [1:0] level;

    victim_taken  = valid_q[victim_set_i];
    victim_recent = recent_q | victim_neighbour;
    if (commit_write) begin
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
    if (commit_write) begin
      history_window_q[history_next_q] <= uc_window_of(commit_i.tag.addr, commit_i.set);
      history_ways_q[history_next_q]   <= chosen;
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
    if (commit_write) begin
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
      recent_q        <= '0;
      last_q          <= '0;
      rotate_q        <= '0;
      history_valid_q <= '0;
      history_next_q  <= '0;
    end else begin
      valid_q  <= valid_d;
      recent_q <= recent_d;
      last_q   <= last_d;
      rotate_q <= rotate_d;
      if (commit_write) begin
        history_valid_q[history_next_q] <= 1'b1;
        history_next_q <= history_next_q + recent_idx_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_write) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit_i.tag.last_part) begin
          tag_q[commit_i.set][victims_q[part]] <= '{
              addr: commit_i.tag.addr,
              start: commit_i.tag.start,
              ctx: commit_i.tag.ctx,
              global_page: commit_i.tag.global_page,
              vec: commit_i.tag.vec,
              entry_vtype: commit_i.tag.entry_vtype,
              end_parcel: commit_i.tag.end_parcel,
              carry_out: commit_i.tag.carry_out,
              part: uc_part_t'(part),
              last_part: commit_i.tag.last_part,
              count: commit_i.count[part],
              ic_way: commit_i.tag.ic_way,
              carried: commit_i.tag.carried,
              carried_way: commit_i.tag.carried_way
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
                                    == int'(commit_i.tag.last_part) + 1))

  // One valid way per window, entry parcel and part in the last set written
  uc_set_t last_set_q;

  always_ff @(posedge clk_i) begin
    if (commit_write) begin
      last_set_q <= commit_i.set;
    end
  end

  for (genvar way = 0; way < UcWays; way++) begin : g_unique
    for (genvar other = way + 1; other < UcWays; other++) begin : g_other
      `FLU_ASSERT(UniqueWindowPart_A,
                  $past(
                      commit_write
                  ) |-> !(valid_q[last_set_q][way] && valid_q[last_set_q][other] &&
                          (tag_q[last_set_q][way].addr == tag_q[last_set_q][other].addr) &&
                          (tag_q[last_set_q][way].start == tag_q[last_set_q][other].start) &&
                          (tag_q[last_set_q][way].ctx == tag_q[last_set_q][other].ctx) &&
                          (tag_q[last_set_q][way].part == tag_q[last_set_q][other].part)))
    end
  end

endmodule
