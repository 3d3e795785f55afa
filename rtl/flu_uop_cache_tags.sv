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
    input  uc_lookup_t                          now_lookup_i       [UcLookupPorts],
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
    input  logic                                compare_valid_i,
    output logic                                compare_grant_o,
    input  logic                                commit_pending_i,
    input  logic                                commit_valid_i,
    input  uc_commit_t                          commit_i,
    output logic                                commit_write_o,
    output logic                                commit_may_write_o,
    output uc_way_mask_t                        commit_ways_o,
    input  logic                                drop_i,
    input  fetch_flush_t                        fetch_flush_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // Only the valid bits are reset; a tag is read only behind its valid bit.
  uc_way_mask_t                 valid_q  [UcSets];
  uc_way_mask_t                 valid_d  [UcSets];
  uc_way_tag_t                  tag_q    [UcSets] [UcWays];

  // Page table. Its valid bits and pointers are reset.
  uc_page_mask_t                page_valid_q;
  uc_page_t                     page_q   [UcPages];
  uc_page_idx_t                 page_next_q;
  uc_page_idx_t                 commit_page_q;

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
  // every way. The I-cache set of a reference follows from the window bits
  // below the page number, so only the sets of the line's own two windows
  // and the first window of the next line can match.
  uc_way_mask_t bcast_hit [UcSets];
  uc_way_mask_t page_clear[UcSets];
  uc_way_mask_t live      [UcSets];

  always_comb begin
    window_addr_t window;
    for (int set = 0; set < UcSets; set++) begin
      for (int way = 0; way < UcWays; way++) begin
        window = window_addr_t'({tag_q[set][way].mid, uc_set_t'(set)});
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
  // Both come from the commit's compare, which reads the set in the cycle
  // before the write.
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

  assign commit_write_o     = commit_write;
  assign commit_may_write_o = may_write;
  assign commit_ways_o      = chosen | clear_same;

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------

  // Requests of a cycle: the lookups of requests with now, the look-ahead
  // lookup of each port (a held one before a staged one) and the commit's
  // compare. A new look-ahead lookup is registered on its port and reads in
  // the next cycle at the earliest, so the allocation path that drives the
  // ports never reaches the bank choice. A staged lookup that loses its bank
  // is held on its port and reads in a later cycle. A staged lookup that
  // finds its port still holding one takes the hold when the held one leaves
  // it, and otherwise answers a miss.
  localparam int unsigned Ports = UcLookupPorts;
  localparam int unsigned HeldReq = Ports;
  localparam int unsigned StagedReq = 2 * Ports;
  localparam int unsigned CommitReq = 3 * Ports;
  localparam int unsigned Requests = CommitReq + 1;
  localparam int unsigned Classes = 6;

  typedef logic [$clog2(Classes)-1:0] read_class_t;

  logic         [Ports-1:0] held_valid_q;
  logic         [Ports-1:0] held_valid_d;
  logic         [Ports-1:0] held_late_q;
  logic         [Ports-1:0] held_late_d;
  uc_lookup_t               held_q        [Ports];
  uc_lookup_t               held_d        [Ports];
  logic         [Ports-1:0] staged_valid_q;
  logic         [Ports-1:0] staged_valid_d;
  uc_lookup_t               staged_q      [Ports];
  logic         [      1:0] compare_wait_q;

  logic         [Ports-1:0] now_valid;
  logic         [Ports-1:0] arrive;
  logic         [Ports-1:0] new_valid;
  logic         [Ports-1:0] look_valid;
  uc_lookup_t               look          [Ports];

  logic         [Requests-1:0] read_valid;
  window_addr_t                read_window  [Requests];
  offset_t                     read_start   [Requests];
  read_class_t                 read_class   [Requests];
  logic         [Requests-1:0] read_served;

  // The compare is not granted in a flush cycle, so no commit writes in the
  // cycle of a restart's first requests and takes a bank they need. The
  // flush only drops the grant, so the ports' flushes stay out of the bank
  // choice, and a bank that the compare wins in that cycle reads for none.
  logic restart;

  assign restart = drop_i || fetch_flush_i.valid;

  function automatic logic flushed(ftq_ptr_t ftq);
    return drop_i ||
        (fetch_flush_i.valid && (fetch_flush_i.all || !ftq_older(ftq, fetch_flush_i.from)));
  endfunction

  // Requests 0 to 2 are the lookups of requests with now, whose fields come
  // from the requests. Requests 3 to 5 are the held lookups and requests 6
  // to 8 the staged lookups of ports that hold none, all from registers.
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      now_valid[port]             = lookup_quiet_i[port];
      read_valid[port]            = now_valid[port];
      read_window[port]           = now_lookup_i[port].window;
      read_start[port]            = now_lookup_i[port].start;
      read_class[port]            = read_class_t'(0);
      read_valid[HeldReq+port]    = held_valid_q[port];
      read_window[HeldReq+port]   = held_q[port].window;
      read_start[HeldReq+port]    = held_q[port].start;
      read_class[HeldReq+port]    = held_late_q[port] ? read_class_t'(2) : read_class_t'(3);
      read_valid[StagedReq+port]  = staged_valid_q[port] && !held_valid_q[port];
      read_window[StagedReq+port] = staged_q[port].window;
      read_start[StagedReq+port]  = staged_q[port].start;
      read_class[StagedReq+port]  = read_class_t'(4);
    end
    read_valid[CommitReq]  = compare_valid_i;
    read_window[CommitReq] = uc_window_of(window_i.addr, window_i.set);
    read_start[CommitReq]  = window_i.start;
    read_class[CommitReq]  = (compare_wait_q >= 2'd2) ? read_class_t'(1) : read_class_t'(5);
  end

  // A new lookup equal to a staged or held one is dropped, and the older
  // one answers for both. The FTQ repeats the lookup of an entry without a
  // mark every cycle, and a repeat that replaced the older lookup would keep
  // it from ever answering.
  logic [Ports-1:0] repeated;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      repeated[port] = 1'b0;
      for (int other = 0; other < Ports; other++) begin
        if ((held_valid_q[other] && (held_q[other] == lookup_i[port])) ||
            (staged_valid_q[other] && (staged_q[other] == lookup_i[port]))) begin
          repeated[port] = 1'b1;
        end
      end
    end
  end

  // A new lookup of the FTQ slot of a staged or held one replaces it: the
  // older one gives no response and leaves its register, so that a
  // response never follows the allocation of its slot and two responses of
  // one cycle never write one record. A flush drops the staged lookups it
  // covers in the cycle they read.
  logic [Ports-1:0] staged_replaced;
  logic [Ports-1:0] held_replaced;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      arrive[port] = lookup_valid_i[port] && !lookup_quiet_i[port] && !repeated[port];
    end

    for (int port = 0; port < Ports; port++) begin
      staged_replaced[port] = 1'b0;
      for (int other = 0; other < Ports; other++) begin
        if (staged_valid_q[port] && arrive[other] &&
            (lookup_i[other].ftq.idx == staged_q[port].ftq.idx)) begin
          staged_replaced[port] = 1'b1;
        end
      end
      new_valid[port] = staged_valid_q[port] && !staged_replaced[port] &&
          !flushed(staged_q[port].ftq);
    end

    for (int port = 0; port < Ports; port++) begin
      held_replaced[port] = 1'b0;
      for (int other = 0; other < Ports; other++) begin
        if (held_valid_q[port] &&
            ((new_valid[other] && (staged_q[other].ftq.idx == held_q[port].ftq.idx)) ||
             (arrive[other] && (lookup_i[other].ftq.idx == held_q[port].ftq.idx)))) begin
          held_replaced[port] = 1'b1;
        end
      end
    end
  end

  // The look-ahead lookup of a port that reads in a cycle: the held one, or
  // else the staged one
  logic [Ports-1:0] look_read;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      look_valid[port] = held_valid_q[port] || new_valid[port];
      look[port]       = held_valid_q[port] ? held_q[port] : staged_q[port];
      look_read[port]  = held_valid_q[port] ? read_served[HeldReq+port] :
          (new_valid[port] && read_served[StagedReq+port]);
    end
  end

  // --------------------------------------------------------------------------
  // Tag banks
  // --------------------------------------------------------------------------

  // Each bank reads one set a cycle and compares its eight ways with the
  // winner of its requests. The other lookups of the same window and start
  // take the same compare. The compare leaves out the ways that a
  // broadcast, a clear or the commit of the cycle touch, and the response
  // stage fails the records of lookups that such an event of the read cycle
  // touched.
  uc_ctx_t ctx;

  assign ctx = uc_ctx_of(context_i);

  // Page entries that hold the page number of each request
  uc_page_mask_t read_page_num_eq[Requests];

  always_comb begin
    for (int req = 0; req < Requests; req++) begin
      for (int page = 0; page < UcPages; page++) begin
        read_page_num_eq[req][page] = (page_q[page].num == uc_page_num(read_window[req]));
      end
    end
  end

  // A lookup matches the page entries of its page number whose context
  // fits the current one, the commit's compare those that fit the fill's
  // context and global bit.
  uc_page_mask_t ctx_pages;
  uc_page_mask_t fill_pages;

  always_comb begin
    for (int page = 0; page < UcPages; page++) begin
      ctx_pages[page] = page_valid_q[page] && uc_page_ctx_ok(page_q[page], ctx, 1'b0);
      fill_pages[page] = page_valid_q[page] &&
          uc_page_ctx_ok(page_q[page], window_i.ctx, window_i.global_page);
    end
  end

  uc_rec_t                     bank_rec        [UcTagBanks];
  uc_way_mask_t                bank_match      [UcTagBanks];
  logic         [Requests-1:0] read_served_bank[UcTagBanks];

  for (genvar bank = 0; bank < UcTagBanks; bank++) begin : g_bank
    logic         [Requests-1:0]  candidate;
    logic         [Requests-1:0]  rest_grant;
    logic         [Requests-1:0]  grant;
    logic                         now_any;
    window_addr_t                 now_window;
    offset_t                      now_start;
    window_addr_t                 rest_window;
    offset_t                      rest_start;
    window_addr_t                 window;
    offset_t                      start;
    logic                         is_commit;
    uc_set_t                      set;
    uc_page_mask_t                pages;
    uc_way_tag_t                  row       [UcWays];
    uc_way_mask_t                 usable;
    uc_way_mask_t                 exact;
    uc_way_mask_t                 carried_match;
    uc_way_mask_t                 match;
    logic         [UcMaxWays-1:0] found;
    uc_way_tag_t                  head;
    logic                         carried_too;

    // Lookups of requests with now win by port. The other requests, all
    // from registers, choose their winner by class and then by index on
    // their own, and the bank takes it only when no lookup with now names
    // the bank. The row select then waits for the requests with now through
    // one select, and the registered requests stay off their path.
    always_comb begin
      for (int req = 0; req < Requests; req++) begin
        candidate[req] = read_valid[req] &&
            (uc_tag_bank(read_window[req][UcSetWidth-1:0]) == uc_tag_bank_t'(bank));
      end

      // With now
      now_any    = 1'b0;
      now_window = '0;
      now_start  = '0;
      rest_grant = '0;
      for (int port = 0; port < Ports; port++) begin
        grant[port] = candidate[port] && !now_any;
        now_window  = now_window | (grant[port] ? read_window[port] : '0);
        now_start   = now_start | (grant[port] ? read_start[port] : '0);
        now_any     = now_any || candidate[port];
      end

      // Held, staged and the compare
      for (int req = Ports; req < Requests; req++) begin
        rest_grant[req] = candidate[req];
        for (int other = Ports; other < Requests; other++) begin
          if ((other != req) && candidate[other] &&
              ((read_class[other] < read_class[req]) ||
               ((read_class[other] == read_class[req]) && (other < req)))) begin
            rest_grant[req] = 1'b0;
          end
        end
        grant[req] = rest_grant[req] && !now_any;
      end
      rest_window = '0;
      rest_start  = '0;
      for (int req = Ports; req < Requests; req++) begin
        rest_window = rest_window | (rest_grant[req] ? read_window[req] : '0);
        rest_start  = rest_start | (rest_grant[req] ? read_start[req] : '0);
      end

      window    = now_any ? now_window : rest_window;
      start     = now_any ? now_start : rest_start;
      is_commit = grant[CommitReq];
    end

    // Page entries of the winner's page number and context
    always_comb begin
      pages = '0;
      for (int req = 0; req < Requests; req++) begin
        if (grant[req]) begin
          pages = pages | (((req == CommitReq) ? fill_pages : ctx_pages) &
                           read_page_num_eq[req]);
        end
      end
    end

    // The bank's own bits of the set are constant, so each bank selects from
    // its sixteen sets only
    if (UcTagBanks > 1) begin : g_set
      assign set = {window[UcSetWidth-1:UcTagBankWidth], uc_tag_bank_t'(bank)};
    end else begin : g_set_one
      assign set = window[UcSetWidth-1:0];
    end

    always_comb begin
      for (int way = 0; way < UcWays; way++) begin
        row[way] = tag_q[set][way];
      end
      carried_too = !is_commit && (start == '0);

      usable = live[set];
      if ((commit_i.set == set) && (is_commit ? commit_write : may_write)) begin
        usable = usable & ~(chosen | same_q);
      end

      // A window start takes the carried-in version only when the set holds
      // no version that starts at the window start
      for (int way = 0; way < UcWays; way++) begin
        exact[way] = usable[way] && uc_way_same(row[way], pages, uc_mid(window), start);
        carried_match[way] = usable[way] && carried_too &&
            uc_way_same(row[way], pages, uc_mid(window), UcCarriedStart);
      end
      match = (exact != '0) ? exact : carried_match;

      bank_rec[bank] = '0;
      head = '0;
      found = '0;
      for (int way = 0; way < UcWays; way++) begin
        if (match[way]) begin
          head = head | row[way];
        end
        for (int part = 0; part < UcMaxWays; part++) begin
          if (match[way] && (row[way].part == uc_part_t'(part))) begin
            found[part] = 1'b1;
            bank_rec[bank].ways[part] = bank_rec[bank].ways[part] | uc_way_t'(way);
            bank_rec[bank].counts[part] = bank_rec[bank].counts[part] | row[way].count;
          end
        end
      end

      bank_rec[bank].hit = found[0];
      for (int part = 1; part < UcMaxWays; part++) begin
        if ((uc_part_t'(part) <= head.last_part) && !found[part]) begin
          bank_rec[bank].hit = 1'b0;
        end
      end
      bank_rec[bank].set         = set;
      bank_rec[bank].start       = head.start;
      bank_rec[bank].last_part   = head.last_part;
      bank_rec[bank].ic.way      = head.ic_way;
      bank_rec[bank].carried     = head.carried;
      bank_rec[bank].carried_ic.way = head.carried_way;
      bank_rec[bank].vec         = head.vec;
      bank_rec[bank].entry_vtype = head.entry_vtype;
      bank_rec[bank].end_parcel  = head.end_parcel;
      bank_rec[bank].carry_out   = head.carry_out;
      bank_match[bank]           = match;
    end

    // Lookups of the winner's window and start share its read. A lookup
    // with now that names the bank finds a winner with now.
    always_comb begin
      for (int req = 0; req < Ports; req++) begin
        read_served_bank[bank][req] = grant[req] ||
            (candidate[req] && (read_window[req] == now_window) && (read_start[req] == now_start));
      end
      for (int req = Ports; req < Requests; req++) begin
        read_served_bank[bank][req] = grant[req] ||
            (candidate[req] && (req != CommitReq) && !is_commit &&
             (read_window[req] == window) && (read_start[req] == start));
      end
    end
  end

  always_comb begin
    read_served = '0;
    for (int bank = 0; bank < UcTagBanks; bank++) begin
      read_served = read_served | read_served_bank[bank];
    end
  end

  // Record of a request from its bank, with the I-cache sets of its window
  function automatic uc_rec_t rec_of(uc_rec_t bank_result, window_addr_t window);
    uc_rec_t rec;
    rec                = bank_result;
    rec.ic.set         = uc_line_set(window);
    rec.carried_ic.set = uc_carried_set(window);
    return rec;
  endfunction

  uc_rec_t look_rec[Ports];

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      now_rec_o[port] = rec_of(
          bank_rec[uc_tag_bank(now_lookup_i[port].window[UcSetWidth-1:0])],
          now_lookup_i[port].window
      );
      // A lookup with now that loses its bank to an older one misses
      if (!read_served[port]) begin
        now_rec_o[port].hit = 1'b0;
      end
      look_rec[port] = rec_of(bank_rec[uc_tag_bank(look[port].window[UcSetWidth-1:0])],
                              look[port].window);
    end
  end

  // --------------------------------------------------------------------------
  // Commit compare
  // --------------------------------------------------------------------------

  // The compare of the commit's window is registered when it reads its
  // bank, and the commit writes in the next cycle. The compare takes a
  // commit of its own cycle into account, so the registered same-window
  // ways and the cover are those of the write cycle, also when the older
  // commit holds the same window.
  logic compare_grant;

  assign compare_grant   = read_served[CommitReq] && !restart;
  assign compare_grant_o = compare_grant;

  always_comb begin
    uc_set_t      set;
    uc_tag_bank_t bank;
    uc_way_mask_t kept;

    set  = window_i.set;
    bank = uc_tag_bank(set);
    kept = bank_match[bank];

    // A copy covers the entry when it holds every part
    cover_d = bank_rec[bank].hit &&
        covers(bank_rec[bank].vec, bank_rec[bank].entry_vtype, bank_rec[bank].end_parcel,
               bank_rec[bank].carry_out, window_i.vec, window_i.entry_vtype,
               window_i.end_parcel, window_i.carry_out);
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
    if (compare_grant) begin
      same_q  <= same_d;
      cover_q <= cover_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_wait_q <= '0;
    end else if (!compare_valid_i || compare_grant) begin
      compare_wait_q <= '0;
    end else if (compare_wait_q != 2'd3) begin
      compare_wait_q <= compare_wait_q + 2'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Page table
  // --------------------------------------------------------------------------

  // The commit takes the entry of its exact page number, context and global
  // bit, or else replaces one. A free entry is taken first, then the entry
  // after a pointer that turns at each replacement, never the entry of the
  // commit that may write in this cycle. A replaced entry clears every way
  // that uses it in the cycle of the compare's grant, which the lookups of
  // that cycle still read with the old entry.
  uc_page_t      fill_page;
  uc_page_mask_t page_exact;
  logic          page_found;
  uc_page_idx_t  page_found_idx;
  uc_page_idx_t  page_victim;
  uc_page_idx_t  commit_page_d;
  logic          page_replace;

  always_comb begin
    fill_page.num         = uc_page_num(uc_window_of(window_i.addr, window_i.set));
    fill_page.ctx         = window_i.ctx;
    fill_page.global_page = window_i.global_page;

    page_found_idx = '0;
    for (int page = 0; page < UcPages; page++) begin
      page_exact[page] = page_valid_q[page] && (page_q[page].num == fill_page.num) &&
          (page_q[page].ctx.priv == fill_page.ctx.priv) &&
          (page_q[page].ctx.mode == fill_page.ctx.mode) &&
          (page_q[page].global_page == fill_page.global_page) &&
          (fill_page.global_page || (page_q[page].ctx.asid == fill_page.ctx.asid));
      if (page_exact[page]) begin
        page_found_idx = uc_page_idx_t'(page);
      end
    end
    page_found = (page_exact != '0);

    page_victim = (page_next_q == commit_page_q) ? page_next_q + uc_page_idx_t'(1) : page_next_q;
    for (int page = UcPages - 1; page >= 0; page--) begin
      if (!page_valid_q[page]) begin
        page_victim = uc_page_idx_t'(page);
      end
    end

    commit_page_d = page_found ? page_found_idx : page_victim;
  end

  assign page_replace = compare_grant && !page_found;

  always_comb begin
    for (int set = 0; set < UcSets; set++) begin
      for (int way = 0; way < UcWays; way++) begin
        page_clear[set][way] = page_replace && (tag_q[set][way].page == page_victim);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lookup responses
  // --------------------------------------------------------------------------

  logic [Ports-1:0] resp_valid_d;
  logic [Ports-1:0] resp_valid_q;
  uc_lookup_t       resp_lookup_q[Ports];
  uc_rec_t          resp_rec_q   [Ports];
  logic             resp_enable_q;

  // A staged lookup that finds its port's held lookup losing again cannot be
  // held as well. It answers a miss instead, in the response slot that the
  // held lookup leaves free, so that its entry takes the legacy path rather
  // than wait for a mark.
  logic [Ports-1:0] held_kept;
  logic [Ports-1:0] new_refused;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      held_kept[port] = held_valid_q[port] && !read_served[HeldReq+port] &&
          !held_replaced[port] && !flushed(held_q[port].ftq);
      new_refused[port] = new_valid[port] && held_kept[port];

      resp_valid_d[port] = (look_read[port] &&
          !(held_valid_q[port] && (held_replaced[port] || flushed(held_q[port].ftq)))) ||
          new_refused[port];
      held_valid_d[port] = 1'b0;
      held_late_d[port]  = 1'b0;
      held_d[port]       = staged_q[port];
      if (held_kept[port]) begin
        held_valid_d[port] = 1'b1;
        held_late_d[port]  = 1'b1;
        held_d[port]       = held_q[port];
      end else if (new_valid[port] &&
                   (held_valid_q[port] || !read_served[StagedReq+port])) begin
        held_valid_d[port] = 1'b1;
      end
      if (flushed(held_d[port].ftq)) begin
        held_valid_d[port] = 1'b0;
      end

      // A partial flush comes a cycle after the FTQ cut its entries, or
      // drops none, so a lookup that arrives with it is of a live entry
      staged_valid_d[port] = arrive[port] && !drop_i &&
          !(fetch_flush_i.valid && fetch_flush_i.all);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q   <= '0;
      held_valid_q   <= '0;
      held_late_q    <= '0;
      staged_valid_q <= '0;
    end else begin
      resp_valid_q   <= resp_valid_d;
      held_valid_q   <= held_valid_d;
      held_late_q    <= held_late_d;
      staged_valid_q <= staged_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    resp_enable_q <= lookup_enable_i && !context_i.single_step;
    for (int port = 0; port < Ports; port++) begin
      if (new_refused[port]) begin
        resp_lookup_q[port]  <= staged_q[port];
        resp_rec_q[port]     <= look_rec[port];
        resp_rec_q[port].hit <= 1'b0;
      end else if (resp_valid_d[port]) begin
        resp_lookup_q[port] <= look[port];
        resp_rec_q[port]    <= look_rec[port];
      end
      if (held_valid_d[port]) begin
        held_q[port] <= held_d[port];
      end
      if (lookup_valid_i[port] && !lookup_quiet_i[port]) begin
        staged_q[port] <= lookup_i[port];
      end
    end
  end

  // The range rule of the lookup needs only the cached end. The mask checks
  // read the data row at delivery. A context change does not fail these
  // records, because their lookups already used the new context.
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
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

  // Neighbours are found from window address bits [7:0] with the bits above
  // equal, so a window at set 63 and the next one at set 0 of the next
  // region count as neighbours. Only neighbours across an 8 KiB boundary
  // are missed, which costs a preference and never a hit.
  localparam int unsigned NearBits = 8;

  typedef logic [NearBits-1:0] near_t;

  always_comb begin
    window_addr_t fill_window;
    near_t        distance;

    fill_window = uc_window_of(window_i.addr, victim_set_i);
    victim_neighbour = '0;
    for (int entry = 0; entry < RecentCommits; entry++) begin
      distance = near_t'(history_window_q[entry][NearBits-1:0] - fill_window[NearBits-1:0]);
      if (history_valid_q[entry] && (distance != '0) &&
          (history_window_q[entry][WindowAddrWidth-1:NearBits] ==
           fill_window[WindowAddrWidth-1:NearBits]) &&
          ((distance <= near_t'(NeighbourReach)) ||
           (distance >= (near_t'(0) - near_t'(NeighbourReach))))) begin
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
      valid_d[set] = live[set] & ~page_clear[set];
    end
    recent_d = recent_q;
    last_d   = last_q;
    rotate_d = rotate_q;
    if (commit_write) begin
      valid_d[commit_i.set] = (live[commit_i.set] & ~clear_same & ~page_clear[commit_i.set]) |
          chosen;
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

  // A clear of every way frees every page entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q  <= '0;
      page_next_q   <= '0;
      commit_page_q <= '0;
    end else begin
      if (compare_grant) begin
        commit_page_q <= commit_page_d;
      end
      if (clear_all_i) begin
        page_valid_q <= '0;
      end else if (page_replace) begin
        page_valid_q[page_victim] <= 1'b1;
        if (page_valid_q[page_victim]) begin
          page_next_q <= page_victim + uc_page_idx_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (page_replace) begin
      page_q[page_victim] <= fill_page;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_write) begin
      for (int part = 0; part < UcMaxWays; part++) begin
        if (uc_part_t'(part) <= commit_i.tag.last_part) begin
          tag_q[commit_i.set][victims_q[part]] <= '{
              page: commit_page_q,
              mid: uc_mid(uc_window_of(commit_i.tag.addr, commit_i.set)),
              start: commit_i.tag.start,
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
  `FLU_ASSERT(GrantOnRequest_A, compare_grant |-> compare_valid_i)
  `FLU_ASSERT(FirstNowReads_A, now_valid[0] |-> read_served[0])
  `FLU_ASSERT(ResponseOnePerPort_A, (resp_valid_d & ~look_valid) == '0)
  `FLU_ASSERT(CommitWaysDistinct_A, commit_valid_i |-> ($countones(chosen)
                                    == int'(commit_i.tag.last_part) + 1))
  `FLU_ASSERT(CommitAfterGrant_A, commit_valid_i |-> $past(compare_grant))
  `FLU_ASSERT(CommitPageValid_A, commit_valid_i |-> page_valid_q[commit_page_q])
  // The commit writes the page entry that its compare found or placed
  uc_page_t commit_page;

  assign commit_page = page_q[commit_page_q];

  `FLU_ASSERT(CommitPageSame_A,
              commit_valid_i |-> (commit_page.num == uc_page_num(
                  uc_window_of(commit_i.tag.addr, commit_i.set)
              )) && (commit_page.global_page == commit_i.tag.global_page) &&
                  uc_page_ctx_ok(commit_page, commit_i.tag.ctx, 1'b0))
  `FLU_ASSERT(PageExactUnique_A, $onehot0(page_exact))

  // Every staged lookup that no flush or new lookup cancels reads, is held
  // or answers a miss
  logic [Ports-1:0] new_lost;

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      new_lost[port] = new_valid[port] &&
          !(read_served[StagedReq+port] && !held_valid_q[port]) &&
          !(held_valid_d[port] && (held_d[port].ftq == staged_q[port].ftq)) &&
          !new_refused[port];
    end
  end

  `FLU_ASSERT(NoLookupLost_A, new_lost == '0)
  `FLU_COVER(NewLookupRefused_C, new_refused != '0)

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
                          (tag_q[last_set_q][way].page == tag_q[last_set_q][other].page) &&
                          (tag_q[last_set_q][way].mid == tag_q[last_set_q][other].mid) &&
                          (tag_q[last_set_q][way].start == tag_q[last_set_q][other].start) &&
                          (tag_q[last_set_q][way].part == tag_q[last_set_q][other].part)))
    end
  end

endmodule
