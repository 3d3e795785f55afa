// ============================================================================
// tb_cases_miss.svh
// Uop-cache miss counts over stretches between restarts
// ============================================================================

  // --------------------------------------------------------------------------
  // Stretch monitor
  // --------------------------------------------------------------------------

  // A stretch runs from one back-end restart to the next, and is compared
  // only where its legacy entries and its events are both known at the
  // ports. An end is quiet after MissQuietEdges cycles of uop-cache delivery
  // with no miss event, and MissQuietUops is more than the uop queue and the
  // stages ahead of it hold, so that no legacy request of the stretch is
  // still undelivered at its end. Cycles are numbered by falling edges, and
  // a transfer seen before the rising edge of cycle n is counted on the
  // event lines in cycle n.
  localparam int unsigned MissQuietEdges = 80;
  localparam int unsigned MissQuietUops  = 192;

  typedef struct {
    longint unsigned start;
    bit              trap;
    redirect_kind_e  kind;
    longint unsigned target;
    int unsigned     legacy_entries;
    int unsigned     misses;
    string           miss_offsets;
    string           legacy_pcs;
  } miss_stretch_t;

  longint unsigned miss_edge;

  // Transfer and restart seen before the next rising edge
  bit              miss_next_ready;
  int unsigned     miss_next_count;
  rename_uop_t     miss_next_uops [RenameWidth];
  bit              miss_next_restart;
  bit              miss_next_trap;
  redirect_t       miss_next_redirect;
  logic [63:0]     miss_next_target;
  bit              miss_next_disturb;

  // Transfer of the current cycle, awaiting its counts
  bit              miss_now_ready;
  int unsigned     miss_now_count;
  rename_uop_t     miss_now_uops [RenameWidth];
  bit              miss_now_restart;
  bit              miss_now_trap;
  redirect_t       miss_now_redirect;
  logic [63:0]     miss_now_target;
  bit              miss_now_disturb;

  // Quiet cycles before the current one
  int unsigned     miss_quiet_edges;
  int unsigned     miss_uop_ring [MissQuietEdges];

  // Open stretch
  bit              miss_open;
  bit              miss_open_clean;
  bit              miss_open_exact;
  string           miss_open_reason;
  miss_stretch_t   miss_open_stretch;
  bit              miss_entry_seen;
  ftq_ptr_t        miss_entry_last;
  int unsigned     miss_entry_source [int unsigned];

  // Results
  miss_stretch_t   miss_stretches[$];
  int unsigned     miss_closed;
  int unsigned     miss_unclean;
  int unsigned     miss_inexact;
  int unsigned     miss_reasons [string];
  int unsigned     miss_count_errors;
  bit              miss_show;

  initial begin
    miss_show         = $test$plusargs("miss_show");
    miss_edge         = 0;
    miss_next_ready   = 0;
    miss_next_count   = 0;
    miss_now_count    = 0;
    miss_next_restart = 0;
    miss_now_restart  = 0;
    miss_next_disturb = 0;
    miss_now_disturb  = 0;
    miss_quiet_edges  = 0;
    miss_open         = 0;
    miss_closed       = 0;
    miss_unclean      = 0;
    miss_inexact      = 0;
    miss_count_errors = 0;
    foreach (miss_uop_ring[i]) miss_uop_ring[i] = 0;
  end

  function automatic void miss_inexact_for(string reason);
    if (!miss_open || !miss_open_exact) return;
    miss_open_exact  = 0;
    miss_open_reason = reason;
  endfunction

  // The end just seen is quiet
  function automatic bit miss_quiet_end();
    int unsigned uops;
    uops = 0;
    foreach (miss_uop_ring[i]) uops += miss_uop_ring[i];
    return miss_quiet_edges >= MissQuietEdges && uops >= MissQuietUops;
  endfunction

  function automatic void miss_close(bit end_clean);
    miss_closed++;
    if (miss_show) begin
      $display("miss monitor: stretch %0d to %0d, %s to %h, ends quiet %0d %0d, exact %0d%s, %0d legacy entries at%s, %0d events in cycles%s",
               miss_open_stretch.start, miss_edge, miss_open_stretch.trap ? miss_open_stretch.kind.name() : "mispredict",
               miss_open_stretch.target, miss_open_clean, end_clean, miss_open_exact, miss_open_reason == "" ? "" :
               {" (", miss_open_reason, ")"}, miss_open_stretch.legacy_entries, miss_open_stretch.legacy_pcs,
               miss_open_stretch.misses, miss_open_stretch.miss_offsets);
    end
    if (!miss_open_clean || !end_clean) begin
      miss_unclean++;
    end else if (!miss_open_exact) begin
      miss_inexact++;
      if (miss_reasons.exists(miss_open_reason)) miss_reasons[miss_open_reason]++;
      else miss_reasons[miss_open_reason] = 1;
    end else begin
      miss_stretches.push_back(miss_open_stretch);
    end
    miss_open = 0;
  endfunction

  function automatic void miss_begin(bit trap, redirect_t payload, logic [63:0] target, bit lookups_on);
    miss_open                           = 1;
    miss_open_clean                     = miss_quiet_end() && lookups_on;
    miss_open_exact                     = 1;
    miss_open_reason                    = "";
    miss_open_stretch                   = '{0, 0, RDR_TRAP, 0, 0, 0, "", ""};
    miss_open_stretch.start             = miss_edge;
    miss_open_stretch.trap              = trap;
    miss_open_stretch.kind              = payload.kind;
    miss_open_stretch.target            = target;
    miss_entry_seen                     = 0;
    miss_entry_source.delete();
  endfunction

  // Source of one rename group: 1 uop cache, 2 legacy path, 0 unknown
  function automatic int unsigned miss_group_source(int unsigned count, event_t counts);
    int unsigned uop_cache;
    int unsigned legacy;
    uop_cache = counts.uops_uop_cache;
    legacy    = counts.uops_decoder + counts.uops_rom;
    if (uop_cache + legacy + counts.uops_loop != count) begin
      miss_count_errors++;
      miss_inexact_for("uop counts other than the transfer");
      return 0;
    end
    if (counts.uops_loop != 0) begin
      miss_inexact_for("loop-buffer uops");
      return 0;
    end
    if (uop_cache == count) return 1;
    if (legacy == count) return 2;
    miss_inexact_for("a rename group from both paths");
    return 0;
  endfunction

  function automatic void miss_take_group(int unsigned count, rename_uop_t uops [RenameWidth], int unsigned source);
    for (int unsigned slot = 0; slot < count; slot++) begin
      int unsigned key;
      logic [FtqIdxWidth:0] step;
      key = {uops[slot].ftq.wrap, uops[slot].ftq.idx};
      if (!miss_entry_seen) begin
        if (uops[slot].uop.offset == offset_t'(-1)) miss_inexact_for("first uop at offset -1");
      end else begin
        step = {uops[slot].ftq.wrap, uops[slot].ftq.idx} - {miss_entry_last.wrap, miss_entry_last.idx};
        if (step > 1) miss_inexact_for("an FTQ entry without uops");
      end
      miss_entry_seen = 1;
      miss_entry_last = uops[slot].ftq;
      if (!miss_entry_source.exists(key)) begin
        miss_entry_source[key] = source;
        if (source == 2) begin
          miss_open_stretch.legacy_entries++;
          miss_open_stretch.legacy_pcs = {miss_open_stretch.legacy_pcs, $sformatf(" %h", uops[slot].pc[31:0])};
        end
      end else if (miss_entry_source[key] != source) begin
        miss_inexact_for("an entry from both paths");
      end
    end
  endfunction

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_open         = 0;
      miss_next_count   = 0;
      miss_now_count    = 0;
      miss_next_restart = 0;
      miss_now_restart  = 0;
      miss_next_disturb = 0;
      miss_now_disturb  = 0;
      miss_quiet_edges  = 0;
      foreach (miss_uop_ring[i]) miss_uop_ring[i] = 0;
    end else if (clk == 1'b0) begin
      bit quiet;
      int unsigned source;
      miss_edge++;

      // The transfer and restart of the rising edge just passed
      miss_now_ready    = miss_next_ready;
      miss_now_count    = miss_next_count;
      miss_now_uops     = miss_next_uops;
      miss_now_restart  = miss_next_restart;
      miss_now_trap     = miss_next_trap;
      miss_now_redirect = miss_next_redirect;
      miss_now_target   = miss_next_target;
      miss_now_disturb  = miss_next_disturb;

      if (!$isunknown(events)) begin
        // Group and events of this cycle
        quiet  = miss_now_ready && !events.uop_cache_miss && !events.bp1_override && !events.bp2_override &&
                 !events.decode_redirect && events.uops_decoder == '0 && events.uops_rom == '0 &&
                 events.uops_loop == '0;
        source = 0;
        if (miss_now_count != 0) begin
          source = miss_group_source(miss_now_count, events);
          if (source != 0) miss_take_group(miss_now_count, miss_now_uops, source);
          else if (miss_open) begin
            for (int unsigned slot = 0; slot < miss_now_count; slot++) begin
              miss_entry_source[{miss_now_uops[slot].ftq.wrap, miss_now_uops[slot].ftq.idx}] = 3;
            end
          end
        end
        if (miss_open) begin
          if (events.uop_cache_miss) begin
            miss_open_stretch.misses++;
            miss_open_stretch.miss_offsets = {miss_open_stretch.miss_offsets,
                                              $sformatf(" %0d", miss_edge - miss_open_stretch.start)};
          end
          if (events.bp1_override || events.bp2_override || events.decode_redirect) begin
            miss_inexact_for("a predictor override or decode redirect");
          end
          if (miss_now_disturb) miss_inexact_for("an invalidation or configuration write");
        end
        if (quiet) miss_quiet_edges++;
        else miss_quiet_edges = 0;
        miss_uop_ring[miss_edge % MissQuietEdges] = events.uops_uop_cache;

        // A restart at the rising edge just passed ends the stretch. The
        // events of this cycle still belong to the old path.
        if (miss_now_restart) begin
          if (miss_open) miss_close(miss_quiet_end());
          miss_begin(miss_now_trap, miss_now_redirect, miss_now_target,
                     stretch == StretchOn && !uop_cache_off_written);
        end
      end

      // Transfers at the next rising edge
      miss_next_ready = rename_ready;
      miss_next_count = 0;
      if (rename_ready) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid[slot]) miss_next_uops[miss_next_count++] = rename_uop[slot];
        end
      end
      miss_next_restart  = (redirect_valid && redirect_ready) ||
                           (resolve_valid && resolve_ready && resolve.kind == RES_MISPREDICT);
      miss_next_trap     = redirect_valid && redirect_ready;
      miss_next_redirect = redirect;
      miss_next_target   = (redirect_valid && redirect_ready) ? redirect.target : resolve.target;
      miss_next_disturb  = (inval_valid && inval_ready) || (cfg_valid && cfg_ready && cfg_write);
    end
  end

  // Stretches that were compared, and their mismatches
  function automatic int unsigned miss_mismatches();
    int unsigned count;
    count = 0;
    foreach (miss_stretches[i]) if (miss_stretches[i].misses != miss_stretches[i].legacy_entries) count++;
    return count;
  endfunction

  function automatic int unsigned miss_with_legacy();
    int unsigned count;
    count = 0;
    foreach (miss_stretches[i]) if (miss_stretches[i].legacy_entries != 0) count++;
    return count;
  endfunction

  // Run by every test
  function automatic void miss_check();
    string reasons;
    reasons = "";
    foreach (miss_reasons[reason]) reasons = {reasons, $sformatf(", %0d with %s", miss_reasons[reason], reason)};
    $display("uop_cache_miss stretches: %0d closed, %0d compared (%0d with legacy entries), %0d with an end not quiet or lookups off, %0d not exact%s",
             miss_closed, miss_stretches.size(), miss_with_legacy(), miss_unclean, miss_inexact, reasons);
    $display("uop_cache_miss stretches: %0d cycles whose uop counts differ from the transfer of the cycle before",
             miss_count_errors);
    expect_true(miss_mismatches() == 0,
                $sformatf("uop_cache_miss counts the legacy entries of each compared stretch (%0d compared, %0d miscounted)",
                          miss_stretches.size(), miss_mismatches()));
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // Compared stretches that a restart of one kind to one target starts, by
  // their legacy entries and miss events, with the first few shown
  function automatic int unsigned miss_class(string name, redirect_kind_e kind, longint unsigned target,
                                             output int unsigned with_legacy);
    int unsigned count;
    int unsigned wrong;
    int unsigned shown;
    int unsigned pairs [string];
    string       text;
    count       = 0;
    wrong       = 0;
    shown       = 0;
    with_legacy = 0;
    foreach (miss_stretches[i]) begin
      string key;
      if (!miss_stretches[i].trap || miss_stretches[i].kind != kind || miss_stretches[i].target != target) continue;
      count++;
      if (miss_stretches[i].legacy_entries != 0) with_legacy++;
      key = $sformatf("%0d entries %0d events", miss_stretches[i].legacy_entries, miss_stretches[i].misses);
      if (pairs.exists(key)) pairs[key]++;
      else pairs[key] = 1;
      if (miss_stretches[i].misses != miss_stretches[i].legacy_entries) wrong++;
      if ((miss_stretches[i].legacy_entries != 0 || miss_stretches[i].misses != 0) && shown < 3) begin
        shown++;
        $display("result: %s restart in cycle %0d: legacy entries at%s, uop_cache_miss in cycles%s after it", name,
                 miss_stretches[i].start, (miss_stretches[i].legacy_pcs == "") ? " none" : miss_stretches[i].legacy_pcs,
                 (miss_stretches[i].miss_offsets == "") ? " none" : miss_stretches[i].miss_offsets);
      end
    end
    text = "";
    foreach (pairs[key]) text = {text, $sformatf(", %0d with %s", pairs[key], key)};
    $display("result: %s: %0d stretches compared, %0d with legacy entries, %0d miscounted%s", name, count,
             with_legacy, wrong, text);
    return wrong;
  endfunction

  // A loop of four windows held in the uop cache, restarted by the back end
  // only after MissQuietEdges cycles of uop-cache delivery: trap-and-redirects
  // to the window's last parcel, to the loop head and into the third window,
  // and fusion-suppress refetches of the lui and addi pair
  task automatic test_uc_miss_restarts();
    longint unsigned sites [4];
    bit              fused [4];
    string           names [4] = '{"trap to last_parcel", "trap to loop_head", "trap to mid_window",
                                   "fusion-suppress refetch of fuse_site"};
    int unsigned     turn;
    int unsigned     wrong;
    int unsigned     with_legacy [4];
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    settings                    = '0;
    settings.loop_buffer_off    = 1'b1;
    configure(settings);
    sites[0] = symbols_h.get("last_parcel");
    sites[1] = symbols_h.get("loop_head");
    sites[2] = symbols_h.get("mid_window");
    sites[3] = symbols_h.get("fuse_site");
    fused    = '{0, 0, 0, 1};
    turn     = 0;

    backend.enabled = 1;
    while (!backend.done) begin
      @(negedge clk);
      if (!backend.restart_armed && backend.redirect_queue.size() == 0 &&
          backend.cycle >= backend.redirect_first_valid + MissQuietEdges && miss_quiet_end()) begin
        backend.restart_pc    = sites[turn];
        backend.restart_fused = fused[turn];
        backend.restart_armed = 1;
        turn                  = (turn + 1) % 4;
      end
    end
    backend.restart_armed = 0;

    $display("result: %0d restarts taken at the sites", backend.restarts_taken);
    wrong = 0;
    for (int k = 0; k < 4; k++) begin
      wrong += miss_class(names[k], fused[k] ? RDR_FUSE_SUPPRESS : RDR_TRAP, sites[k], with_legacy[k]);
    end
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
    expect_true(with_legacy[0] >= 5, $sformatf("%0d compared restarts to last_parcel brought legacy entries",
                                               with_legacy[0]));
    expect_true(with_legacy[3] >= 5, $sformatf("%0d compared fusion-suppress refetches brought legacy entries",
                                               with_legacy[3]));
    expect_true(wrong == 0, "uop_cache_miss counts each legacy entry of a restart stretch once");
  endtask

  task automatic run_miss_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "uc_miss_restarts": test_uc_miss_restarts();
      default: found = 1'b0;
    endcase
  endtask
