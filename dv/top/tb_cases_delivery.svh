// ============================================================================
// tb_cases_delivery.svh
// Top-level cases of decode, sequencer and cache repairs
// ============================================================================

  // --------------------------------------------------------------------------
  // Port monitor
  // --------------------------------------------------------------------------

  // Values seen at a falling edge transfer at the next rising edge, which is
  // back-end cycle backend.cycle + 1
  longint unsigned rom_uops_expected;
  int unsigned     syncs_waiting;
  bit              fused_watch;
  longint unsigned fused_after_write;
  longint unsigned vset_uops_seen;
  longint unsigned pc_deliveries [longint unsigned];

  // Bursts, fills and invalidations by line, in back-end cycles
  longint unsigned burst_line     [MissBuffers];
  longint unsigned burst_ar_cycle [MissBuffers];
  longint unsigned burst_sent     [MissBuffers];
  longint unsigned line_inval_at  [longint unsigned];
  longint unsigned line_event_cycle [longint unsigned][$];
  bit              line_event_fill  [longint unsigned][$];
  longint unsigned fill_cycles[$];
  longint unsigned fill_lines[$];
  longint unsigned fill_ar_cycles[$];
  bit              fill_killed[$];
  longint unsigned beat_cycles[$];
  longint unsigned beat_lines[$];
  longint unsigned inval_cycles[$];
  bit              ar_waiting;
  longint unsigned ar_valid_from;

  logic [CfgDataWidth-1:0] disable_word_sent;

  initial begin
    disable_word_sent = '0;
    ar_waiting        = 0;
    ar_valid_from     = 0;
    rom_uops_expected = 0;
    syncs_waiting     = 0;
    fused_watch       = 0;
    fused_after_write = 0;
    vset_uops_seen    = 0;
  end

  always @(negedge clk) begin
    longint unsigned at;
    at = backend.cycle + 1;
    if (rst_n && rename_ready && rename_valid != '0) begin
      for (int slot = 0; slot < RenameWidth; slot++) begin
        if (rename_valid[slot]) begin
          rename_uop_t r;
          r = rename_uop[slot];
          if (pc_deliveries.exists(r.pc)) pc_deliveries[r.pc]++;
          else pc_deliveries[r.pc] = 1;
          if (r.uop.cls == CLS_VSET) vset_uops_seen++;
          if (fused_watch && r.uop.fuse != FUSE_NONE) fused_after_write++;

          // A sync uop counts with the source of the uop behind it
          if (r.uop.cls == CLS_ALU && r.uop.op == OP_SP_SYNC) begin
            syncs_waiting++;
          end else begin
            if (r.uop.cls == CLS_SYSTEM && r.uop.crack_cnt == 2) rom_uops_expected += 1 + syncs_waiting;
            syncs_waiting = 0;
          end
        end
      end
    end
    // A request held by ARREADY low counts from its first valid cycle
    if (rst_n && axi_ar_valid && !ar_waiting) begin
      ar_waiting    = 1;
      ar_valid_from = at;
    end
    if (rst_n && axi_ar_valid && axi_ar_ready) begin
      burst_line[axi_ar_id]     = 64'(axi_ar_addr) >> LineLsb;
      burst_ar_cycle[axi_ar_id] = ar_valid_from;
      burst_sent[axi_ar_id]     = at;
      ar_waiting                = 0;
    end
    if (rst_n && axi_r_valid && axi_r_ready) begin
      beat_cycles.push_back(at);
      beat_lines.push_back(burst_line[axi_r_id]);
    end
    if (rst_n && axi_r_valid && axi_r_ready && axi_r_last) begin
      longint unsigned line;
      line = burst_line[axi_r_id];
      fill_cycles.push_back(at);
      fill_lines.push_back(line);
      fill_ar_cycles.push_back(burst_ar_cycle[axi_r_id]);
      fill_killed.push_back(line_inval_at.exists(line) && line_inval_at[line] >= burst_sent[axi_r_id]);
      if (!(line_inval_at.exists(line) && line_inval_at[line] >= burst_sent[axi_r_id])) begin
        line_event_cycle[line].push_back(at);
        line_event_fill[line].push_back(1);
      end
    end
    if (rst_n && inval_valid && inval_ready) begin
      longint unsigned line;
      line = 64'(inval_line);
      line_inval_at[line] = at;
      line_event_cycle[line].push_back(at);
      line_event_fill[line].push_back(0);
      inval_cycles.push_back(at);
    end
  end

  // The line holds clean bytes from a fill that ended before the cycle
  function automatic bit line_present(longint unsigned line, longint unsigned at);
    bit present;
    present = 0;
    if (!line_event_cycle.exists(line)) return 0;
    for (int i = 0; i < line_event_cycle[line].size(); i++) begin
      if (line_event_cycle[line][i] < at) present = line_event_fill[line][i];
    end
    return present;
  endfunction

  function automatic bit fill_near(longint unsigned line, longint unsigned at, int early, int late);
    foreach (fill_cycles[i]) begin
      if (fill_lines[i] != line && longint'(fill_cycles[i]) >= longint'(at) - early &&
          fill_cycles[i] <= at + late) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit inval_near(longint unsigned at, int early, int late);
    foreach (inval_cycles[i]) begin
      if (longint'(inval_cycles[i]) >= longint'(at) - early && inval_cycles[i] <= at + late) return 1;
    end
    return 0;
  endfunction

  // An invalidation of the line itself between a restart and its first uop
  function automatic bit line_inval_between(longint unsigned line, longint unsigned first, longint unsigned final_cycle);
    if (!line_event_cycle.exists(line)) return 0;
    for (int i = 0; i < line_event_cycle[line].size(); i++) begin
      if (!line_event_fill[line][i] && line_event_cycle[line][i] >= first &&
          line_event_cycle[line][i] <= final_cycle) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Offset of the nearest other line's fill or of the nearest invalidation
  // from a cycle, 99 for none within 20 cycles
  function automatic int nearest_offset(longint unsigned times[$], longint unsigned lines[$], longint unsigned line,
                                        longint unsigned at);
    int best;
    best = 99;
    foreach (times[i]) begin
      int offset;
      offset = int'(longint'(times[i]) - longint'(at));
      if ((lines.size() == 0 || lines[i] != line) && offset >= -20 && offset <= 20 &&
          (offset < 0 ? -offset : offset) < (best < 0 ? -best : best)) begin
        best = offset;
      end
    end
    return best;
  endfunction

  // Cycles from a restart to the last beat of the first fill of its line
  // that ends after it, counted from the later of the restart and the
  // first cycle in which the fill's AR was valid. A burst whose AR
  // transferred in or before the cycle of an invalidation of its line is
  // killed and installs nothing.
  function automatic int fill_wait(longint unsigned line, longint unsigned at);
    foreach (fill_cycles[i]) begin
      if (fill_lines[i] == line && fill_cycles[i] > at && !fill_killed[i]) begin
        return int'(fill_cycles[i] - ((fill_ar_cycles[i] > at) ? fill_ar_cycles[i] : at));
      end
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Restart latency
  // --------------------------------------------------------------------------

  // The sequencer takes every SYSTEM encoding but the hypervisor loads and
  // stores, fence.i and c.ebreak from its ROM
  function automatic bit rom_instruction(longint unsigned pc);
    logic [31:0] encoding;
    encoding = {backend.parcel(pc + 2), backend.parcel(pc)};
    if (encoding[1:0] != 2'b11) return encoding[15:0] == 16'h9002;
    if (encoding[6:0] == 7'h73) return encoding[14:12] != 3'b100;
    return encoding[6:0] == 7'h0F && encoding[14:12] == 3'b001;
  endfunction

  // Every uop of the first group after a restart came from the uop cache.
  // The event counts of a transfer come in the cycle after it.
  function automatic bit first_group_cached(longint unsigned at);
    return uops_from(SourceUopCache, at + 1, at + 1) > 0 && uops_from(SourceDecoder, at + 1, at + 1) == 0 &&
           uops_from(SourceRom, at + 1, at + 1) == 0 && uops_from(SourceLoop, at + 1, at + 1) == 0;
  endfunction

  // Restarts whose transfer lies in [first, final], by kind, by whether the
  // target's first instruction comes from the ROM and by whether the
  // target's line was present. A present target must reach rename by cycle
  // 9 after a mispredict or a trap-and-redirect, unless an invalidation
  // came within a cycle of the transfer. With uop_cache_limit set, a target
  // whose first group came from the uop cache must reach it by cycle 5. A
  // missing one must reach rename by 12 + L + 5, with L the fill's own
  // cycles. At least rom_minimum restarts of each kind to present lines
  // must start with a ROM instruction.
  function automatic void check_restarts(longint unsigned first, longint unsigned final_cycle,
                                         int unsigned minimum, bit uop_cache_limit = 0,
                                         int unsigned rom_minimum = 0);
    int unsigned histogram [2][2][2][40];
    int unsigned count     [2][2][2];
    int unsigned worst     [2][2][2];
    int unsigned over      [2][2][2];
    int unsigned cached_histogram [2][40];
    int unsigned cached_count     [2];
    int unsigned cached_worst     [2];
    int unsigned cached_over      [2];
    int unsigned inval_count;
    int unsigned miss_count;
    int unsigned miss_over;
    int unsigned shown;
    int unsigned shown_cached;
    int unsigned total;
    string       kinds  [2] = '{"mispredict", "trap-and-redirect"};
    string       starts [2] = '{"ordinary first instruction", "ROM first instruction"};
    string       fills  [2] = '{"no fill near", "another line's fill in cycles -1 to +2"};
    foreach (histogram[i, j, k, m]) histogram[i][j][k][m] = 0;
    foreach (count[i, j, k]) begin
      count[i][j][k] = 0;
      worst[i][j][k] = 0;
      over[i][j][k]  = 0;
    end
    foreach (cached_histogram[i, m]) cached_histogram[i][m] = 0;
    foreach (cached_count[i]) begin
      cached_count[i] = 0;
      cached_worst[i] = 0;
      cached_over[i]  = 0;
    end
    inval_count = 0;
    miss_count  = 0;
    miss_over   = 0;
    shown       = 0;
    shown_cached = 0;

    foreach (backend.latency[i]) begin
      longint unsigned at;
      longint unsigned line;
      longint unsigned second;
      int unsigned     trap;
      int unsigned     rom;
      int unsigned     near;
      int unsigned     limit;
      int unsigned     value;
      bit              cached;
      value = backend.latency[i];
      at    = backend.latency_cycle[i] - value;
      line  = backend.latency_target[i] >> LineLsb;
      trap  = backend.latency_trap[i];
      // A 32-bit target in the last parcel of a line needs the next line too
      second = line;
      if ((backend.latency_target[i] & (LineBytes - 2)) == LineBytes - 2 &&
          backend.parcel(backend.latency_target[i])[1:0] == 2'b11) begin
        second = line + 1;
      end
      if (at < first || at > final_cycle) continue;
      if (inval_near(at, 1, 0) || line_inval_between(line, at, backend.latency_cycle[i]) ||
          line_inval_between(second, at, backend.latency_cycle[i])) begin
        inval_count++;
        continue;
      end
      if (!line_present(line, at) || !line_present(second, at)) begin
        int wait_cycles;
        int second_wait;
        miss_count++;
        wait_cycles = line_present(line, at) ? 0 : fill_wait(line, at);
        second_wait = line_present(second, at) ? 0 : fill_wait(second, at);
        if (wait_cycles >= 0 && (second_wait < 0 || second_wait > wait_cycles)) wait_cycles = second_wait;
        if (wait_cycles < 0 || value > 12 + 5 + wait_cycles) begin
          miss_over++;
          if (++shown > 40) continue;
          $display("result: restart in cycle %0d to %h, line missing: %0d cycles, fill %0d cycles (bound 12 + L + 5)",
                   at, backend.latency_target[i], value, wait_cycles);
        end
        continue;
      end
      rom    = rom_instruction(backend.latency_target[i]);
      near   = fill_near(line, at, 1, 2);
      cached = uop_cache_limit && first_group_cached(backend.latency_cycle[i]);
      limit  = cached ? 5 : 9;
      count[trap][rom][near]++;
      histogram[trap][rom][near][(value < 39) ? value : 39]++;
      if (value > worst[trap][rom][near]) worst[trap][rom][near] = value;
      if (value > 9) over[trap][rom][near]++;
      if (cached) begin
        cached_count[trap]++;
        cached_histogram[trap][(value < 39) ? value : 39]++;
        if (value > cached_worst[trap]) cached_worst[trap] = value;
        if (value > 5) cached_over[trap]++;
      end
      // Restarts over 5 cycles from the uop cache are listed apart, so
      // that they cannot hide those over the bound of an I-cache hit
      if (value > limit && cached) shown_cached++;
      else if (value > limit) shown++;
      if (value > limit && (cached ? shown_cached : shown) <= 40) begin
        longint unsigned none[$];
        $display("result: %s in cycle %0d to %h, line present, %s, %s%s: %0d cycles (limit %0d), nearest other fill %0d, invalidation %0d",
                 kinds[trap], at, backend.latency_target[i], starts[rom], fills[near],
                 cached ? ", from the uop cache" : "", value, limit,
                 nearest_offset(fill_cycles, fill_lines, line, at), nearest_offset(inval_cycles, none, line, at));
      end
    end

    total = 0;
    for (int trap = 0; trap < 2; trap++) begin
      for (int rom = 0; rom < 2; rom++) begin
        for (int near = 0; near < 2; near++) begin
          string text;
          text = "";
          total += count[trap][rom][near];
          for (int k = 0; k < 40; k++) begin
            if (histogram[trap][rom][near][k] != 0) text = {text, $sformatf(" %0d:%0d", k, histogram[trap][rom][near][k])};
          end
          $display("result: %s to present lines, %s, %s: %0d restarts, worst %0d, %0d over 9 cycles, cycles:count%s",
                   kinds[trap], starts[rom], fills[near], count[trap][rom][near], worst[trap][rom][near],
                   over[trap][rom][near], text);
        end
      end
      if (uop_cache_limit) begin
        string text;
        text = "";
        for (int k = 0; k < 40; k++) begin
          if (cached_histogram[trap][k] != 0) text = {text, $sformatf(" %0d:%0d", k, cached_histogram[trap][k])};
        end
        $display("result: %s to present lines, first group from the uop cache: %0d restarts, worst %0d, %0d over 5 cycles, cycles:count%s",
                 kinds[trap], cached_count[trap], cached_worst[trap], cached_over[trap], text);
      end
    end
    $display("result: %0d restarts to missing lines, %0d over 12 + L + 5; %0d left out for an invalidation in cycle -1 or 0 or of the target's line",
             miss_count, miss_over, inval_count);

    expect_true(total >= minimum, $sformatf("at least %0d restarts to present lines measured", minimum));
    for (int trap = 0; trap < 2; trap++) begin
      for (int rom = 0; rom < 2; rom++) begin
        expect_true(worst[trap][rom][0] <= 9 && worst[trap][rom][1] <= 9,
                    $sformatf("every %s to a present line, %s, reaches rename within 9 cycles", kinds[trap],
                              starts[rom]));
      end
      expect_true(count[trap][1][0] + count[trap][1][1] >= rom_minimum,
                  $sformatf("at least %0d %s restarts to present lines start with a ROM instruction", rom_minimum,
                            kinds[trap]));
    end
    if (uop_cache_limit) begin
      expect_true(cached_count[0] > 0, "the uop cache served mispredict targets");
      expect_true(cached_worst[0] <= 5 && cached_worst[1] <= 5,
                  "every restart that the uop cache serves reaches rename within 5 cycles");
    end
    expect_true(miss_over == 0, "every restart to a missing line reaches rename within 12 + L + 5 cycles");
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // An entry of eight vsetvl behind an entry that ends with one, with every
  // resolution held until eight vsetvl have reached rename
  task automatic test_vsetvl_eight();
    int unsigned waited;
    settings.uop_cache_off = 1'b1;
    configure(settings);
    backend.hold_resolutions = 1;
    backend.enabled          = 1;
    waited = 0;
    while (vset_uops_seen < 8 && !backend.done && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(vset_uops_seen >= 8, "eight vsetvl reached rename while resolutions were held");
    backend.hold_resolutions = 0;
    waited = 0;
    while (!backend.done && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    $display("result: %0d vsetvl uops at rename, %0d of %0d instructions, next expected pc %h",
             vset_uops_seen, backend.instructions, trace_h.records.size(),
             backend.done ? 64'h0 : trace_h.records[backend.next_index].pc);
    expect_true(backend.done, "every instruction delivered within 3,000 cycles of the release");
  endtask

  // The trap of each fault uop is sent 40 cycles after it, and no uop may
  // reach rename in between
  task automatic test_fault_stop(bit privilege);
    backend.fault_trap_delay = 40;
    if (privilege) test_priv_checks();
    else test_program_only();
    $display("result: %0d fault uops held their trap for 40 cycles, %0d uops delivered behind them",
             backend.fault_stops, backend.uops_after_fault);
    expect_true(backend.fault_stops >= 16, $sformatf("%0d fault uops taken", backend.fault_stops));
    expect_true(backend.uops_after_fault == 0, "no uop delivered after a fault uop before the next redirect");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // vsetivli with zimm[8] set gives vill, and the vadd behind it a fault
  task automatic test_vsetivli_reserved();
    int unsigned vill_records;
    int unsigned vadd_traps;
    configure(settings);
    start_and_finish();
    vill_records = 0;
    vadd_traps   = 0;
    foreach (trace_h.records[i]) begin
      if (trace_h.records[i].encoding == 32'hdc82_72d7 && trace_h.records[i].vtype[63]) vill_records++;
      if (trace_h.records[i].trap && trace_h.records[i].pc == symbols_h.get("vadd_site")) vadd_traps++;
    end
    $display("result: %0d vsetivli records with vill in the log, %0d vadd traps", vill_records, vadd_traps);
    expect_true(vill_records == 8 && vadd_traps == 8, "the reference simulator sets vill and traps the vadd");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Fusion turned off while fused windows are held in the uop cache. From
  // the first back-end restart after the write, every entry is allocated
  // after it and no uop may be fused.
  task automatic test_uc_fuse_off(bit whole);
    bit              ok;
    longint unsigned restarts;
    longint unsigned cached;
    longint unsigned pass;
    config_h.fusion_on       = 1;
    backend.model.fusion_on  = 1;
    settings.fusion_off      = 1'b0;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    pass = symbols_h.get("pass");
    backend.mark_pc.push_back(pass);
    backend.enabled = 1;
    while (marks_of(pass) < 60 && !backend.done) @(posedge clk);
    $display("result: %0d fused pairs and %0d uops from the uop cache before the write", backend.fused_pairs,
             event_counters.uops_uop_cache);
    if (whole) begin
      settings.fusion_off = 1'b1;
      cfg.write(CFG_DISABLE, disable_word(settings), ok);
    end else begin
      cfg.write(CFG_FUSE_DISABLE, 32'h7f, ok);
    end
    expect_true(ok, "fusion disable write accepted");
    restarts = backend.resolutions_sent + backend.redirects_sent;
    while (backend.resolutions_sent + backend.redirects_sent == restarts && !backend.done) @(posedge clk);
    expect_true(!backend.done, "a back-end restart came after the write");
    backend.model.fusion_on = 0;
    fused_watch = 1;
    cached      = event_counters.uops_uop_cache;
    wait_done();
    fused_watch = 0;
    $display("result: %0d fused uops at rename after the first restart behind the write, %0d uops from the uop cache after it",
             fused_after_write, event_counters.uops_uop_cache - cached);
    expect_true(fused_after_write == 0, "no fused uop from entries allocated after fusion was turned off");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A scalar loop in the uop cache behind a vsetvl whose return is late. A
  // mispredict that echoes the vsetvl's tag after its return must restart
  // with the kept vtype.
  task automatic test_uc_vtype_kept();
    settings.loop_buffer_off  = 1'b1;
    config_h.resolve_delay_min = 2;
    config_h.resolve_delay_max = 16;
    configure(settings);
    backend.slow_vtype_pc.push_back(symbols_h.get("vset_site"));
    backend.slow_vtype_base   = 0;
    backend.slow_vtype_span   = 24;
    backend.slow_vtype_step   = 5;
    backend.check_kept_return = 1;
    backend.mark_pc.push_back(symbols_h.get("loop_exit"));
    start_and_finish();
    $display("result: %0d restarts echoed a tag whose return was kept, %0d uops checked after them, %0d unknown",
             backend.kept_restarts, backend.kept_checks, backend.kept_unknown_uops);
    $display("result: loop_exit %0d times from the uop cache, %0d in all",
             marks_from(SourceUopCache, symbols_h.get("loop_exit")), marks_of(symbols_h.get("loop_exit")));
    expect_true(backend.kept_restarts >= 10, "at least 10 restarts echoed a tag whose return was kept");
    expect_true(marks_from(SourceUopCache, symbols_h.get("loop_exit")) > 0, "the uop cache delivered the loop exit");
    expect_true(backend.kept_unknown_uops == 0, "a restored unknown state with a kept return resolved at once");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // ROM uops and the sync uops before them, counted at the port, against
  // the event count
  task automatic test_sync_rom_count();
    config_h.sp_tracker_on        = 1;
    backend.model.sp_tracker_on   = 1;
    settings.sp_tracker_off       = 1'b0;
    settings.uop_cache_off        = 1'b1;
    settings.loop_buffer_off      = 1'b1;
    configure(settings);
    start_and_finish();
    repeat (10) @(posedge clk);
    $display("result: uops_rom %0d, ROM uops and the syncs before them at the port %0d, %0d sync uops",
             event_counters.uops_rom, rom_uops_expected, backend.sync_uops);
    expect_true(backend.sync_uops >= 40, "a sync uop before every csrw of sp");
    expect_true(event_counters.uops_rom <= rom_uops_expected &&
                event_counters.uops_rom + RenameWidth >= rom_uops_expected,
                "uops_rom counts the ROM uops and the sync uops before them");
  endtask

  // The first two ARs of each line are followed by two invalidations of the
  // line, the second 1 to 6 cycles after the first, while the prefetcher
  // runs ahead
  task automatic test_inval_prefetch();
    longint unsigned due_cycle[$];
    longint unsigned due_line[$];
    int unsigned     line_requests [longint unsigned];
    int unsigned     requests;
    configure(settings);
    backend.enabled = 1;
    requests = 0;
    while (!backend.done) begin
      @(negedge clk);
      while (due_cycle.size() > 0 && due_cycle[0] <= backend.cycle) begin
        inval.push(due_line.pop_front());
        void'(due_cycle.pop_front());
      end
      if (rst_n && axi_ar_valid && axi_ar_ready) begin
        longint unsigned line;
        line = 64'(axi_ar_addr) & ~64'((1 << LineLsb) - 1);
        if (!line_requests.exists(line)) line_requests[line] = 0;
        line_requests[line]++;
        if (line_requests[line] <= 2) begin
          requests++;
          inval.push(line);
          due_cycle.push_back(backend.cycle + 1 + (requests % 6));
          due_line.push_back(line);
        end
      end
    end
    $display("result: %0d bursts, %0d invalidations, %0d second bursts of a line without a kill", l2.requests,
             inval.sent, l2.duplicate_requests);
    expect_true(inval.sent >= 20, $sformatf("%0d invalidations sent", inval.sent));
    expect_true(l2.duplicate_requests == 0, "no line was requested again while its burst was outstanding unkilled");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A jal to a 32-bit instruction in the last parcel of a window, whose line
  // is invalidated in the cycle after the jal reaches rename, over 256
  // settings of the disable bits with the stack tracker left off
  task automatic test_jal_end_inval();
    longint unsigned jal_site;
    longint unsigned line;
    int unsigned     seen;
    int unsigned     disable_first;
    int unsigned     disable_step;
    config_h.fusion_on      = 1;
    backend.model.fusion_on = 1;
    settings.fusion_off     = 1'b0;
    configure(settings);
    jal_site = symbols_h.get("jal_site");
    line     = symbols_h.get("end_target") & ~64'((1 << LineLsb) - 1);
    if (!$value$plusargs("disable_first=%d", disable_first)) disable_first = 0;
    if (!$value$plusargs("disable_step=%d", disable_step)) disable_step = 1;
    backend.enabled = 1;
    fork
      begin : disable_sweep
        bit ok;
        for (int unsigned pass = 0; pass < 512 && !backend.done; pass++) begin
          logic [CfgDataWidth-1:0] word;
          int unsigned             value;
          while ((!pc_deliveries.exists(jal_site) || pc_deliveries[jal_site] <= pass) && !backend.done) begin
            @(posedge clk);
          end
          value   = (pass * disable_step + disable_first) % 256;
          word    = CfgDataWidth'(value[6:0]) | (CfgDataWidth'(value[7]) << 8);
          word[7] = 1'b1;
          cfg.write(CFG_DISABLE, word, ok);
          disable_word_sent = word;
        end
      end
    join_none
    seen = 0;
    while (!backend.done && cycle <= progress_cycle + 5000) begin
      @(negedge clk);
      if (rst_n && rename_ready) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid[slot] && rename_uop[slot].pc == jal_site) begin
            inval.push(line);
            seen++;
            break;
          end
        end
      end
    end
    disable disable_sweep;
    $display("result: %0d jal deliveries, %0d invalidations of the target's line, CFG_DISABLE %h last written",
             seen, inval.sent, disable_word_sent);
    expect_true(backend.done, $sformatf("delivery went on, %0d of %0d instructions before a stop of 5,000 cycles at pc %h",
                                       backend.instructions, trace_h.records.size(),
                                       backend.done ? 64'h0 : trace_h.records[backend.next_index].pc));
    expect_true(seen >= 512, "the jal reached rename in every pass");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A first, cold jal to a 32-bit instruction at the end of a line
  task automatic test_jal_end_cold();
    configure(settings);
    start_and_finish();
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Mispredicts and traps in a branchy loop while invalidations of its
  // lines keep fills landing around the restarts
  task automatic test_restart_fill_latency();
    longint unsigned head;
    longint unsigned next_inval;
    int unsigned     lines;
    settings.uop_cache_off     = 1'b1;
    settings.loop_buffer_off   = 1'b1;
    config_h.l2_latency_min    = 4;
    config_h.l2_latency_max    = 40;
    configure(settings);
    head  = symbols_h.get("loop_head");
    lines = int'((symbols_h.get("trap_site") - head) >> LineLsb) + 1;
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit   = 200;
    backend.trap_handler_pc = symbols_h.get("irq_handler");
    backend.enabled = 1;
    next_inval = 2000;
    while (!backend.done) begin
      @(negedge clk);
      if (backend.cycle >= next_inval) begin
        inval.push(head + (longint'(config_h.next(StreamTest) % lines) << LineLsb));
        next_inval = backend.cycle + 30 + config_h.next(StreamTest) % 90;
      end
    end
    $display("result: %0d restarts, %0d fills, %0d invalidations, %0d injected traps", backend.latency.size(),
             fill_cycles.size(), inval.sent, backend.traps_injected);
    check_restarts(2000, '1, 100);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Restarts by mispredicts and traps while the predictor sweeps its tables
  // after reset, in the first 512 cycles. The program starts at once, under
  // the reset configuration.
  task automatic test_sweep_restart();
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit   = 2;
    backend.trap_handler_pc = symbols_h.get("irq_handler");
    config_h.retire_delay_min = 1;
    config_h.retire_delay_max = 4;
    start_and_finish();
    $display("result: reset left in back-end cycle %0d, first uop in cycle %0d", backend.reset_release_cycle,
             backend.first_uop_cycle);
    check_restarts(backend.reset_release_cycle, backend.reset_release_cycle + 512, 5);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Mispredicts and trap-and-redirects to targets that start with a CSR
  // access, beside ordinary targets, with rename always ready. The _uc
  // variant holds the targets that the uop cache serves to 5 cycles.
  task automatic test_rom_target_latency();
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit   = 200;
    backend.trap_handler_pc = symbols_h.get("irq_handler");
    start_and_finish();
    $display("result: %0d restarts, %0d mispredicts, %0d trap-and-redirects, %0d injected traps, %0d fills",
             backend.latency.size(), backend.resolutions_sent, backend.redirects_sent, backend.traps_injected,
             fill_cycles.size());
    check_restarts(backend.reset_release_cycle, '1, 2000, uop_cache_variant, 200);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // An illegal word in the last parcels of its window, ahead of a window
  // that the uop cache holds, with each trap sent 40 cycles after the fault
  // uop. The trap handler resumes at that window, so it also comes from the
  // uop cache after the redirect.
  task automatic test_fault_end();
    longint unsigned next_window;
    next_window = symbols_h.get("next_window");
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.fault_trap_delay = 40;
    backend.mark_pc.push_back(next_window);
    start_and_finish();
    $display("result: %0d fault uops held their trap for 40 cycles, %0d uops delivered behind them, next_window %0d of %0d times from the uop cache",
             backend.fault_stops, backend.uops_after_fault, marks_from(SourceUopCache, next_window),
             marks_of(next_window));
    expect_true(backend.fault_stops == 24, $sformatf("%0d fault uops taken", backend.fault_stops));
    expect_true(backend.uops_after_fault == 0, "no uop delivered after a fault uop before the next redirect");
    expect_true(marks_from(SourceUopCache, next_window) >= 12, "the window after the fault came from the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Returns that the return stack predicts into zero halfwords, ahead of
  // learned jumps. With the L0 BTB off the main BTB overrides at each of
  // them, so partial flushes meet the fault uops of the zero halfwords on
  // the wrong path. Any uop behind such a fault uop before the mispredict
  // transfers is a failure.
  task automatic test_fault_flush(bit uop_cache);
    settings.uop_cache_off   = !uop_cache;
    settings.loop_buffer_off = !uop_cache;
    settings.l0_btb_off      = 1'b1;
    configure(settings);
    backend.check_wrong_path_faults = 1;
    config_h.resolve_delay_min      = 20;
    config_h.resolve_delay_max      = 40;
    start_and_finish();
    $display("result: %0d wrong-path fault uops, %0d uops delivered behind them, %0d predictor overrides",
             backend.wrong_path_fault_stops, backend.uops_after_fault,
             event_counters.bp1_override + event_counters.bp2_override);
    expect_true(backend.wrong_path_fault_stops >= 100,
                $sformatf("%0d wrong-path fault uops taken", backend.wrong_path_fault_stops));
    expect_true(backend.uops_after_fault == 0, "no uop delivered after a fault uop before the next redirect");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Mispredicts to vector instructions under a known vtype, and
  // trap-and-redirects to illegal cracks and to system instructions that
  // the privilege rules make illegal, each the first instruction of its
  // restart. Every such restart to a present line must reach rename within
  // 9 cycles, or 5 when its first group comes from the uop cache.
  task automatic test_seq_target_latency();
    longint unsigned vector_first;
    longint unsigned vector_final;
    longint unsigned sweep_first;
    longint unsigned sweep_final;
    int unsigned     count     [3];
    int unsigned     worst     [3];
    int unsigned     over      [3];
    int unsigned     histogram [3][40];
    int unsigned     shown;
    string           kinds [3] = '{"mispredict to a vector instruction",
                                   "trap-and-redirect to an illegal vector crack",
                                   "trap-and-redirect to a privilege-illegal system instruction"};
    settings.uop_cache_off       = 1'b1;
    settings.loop_buffer_off     = 1'b1;
    backend.model.priv_checks_on = 1'b1;
    configure(settings);
    vector_first = symbols_h.get("vector_blocks");
    vector_final = symbols_h.get("vector_blocks_end");
    sweep_first  = symbols_h.get("fault_sweep");
    sweep_final  = symbols_h.get("fault_sweep_end");
    start_and_finish();

    foreach (count[k]) begin
      count[k] = 0;
      worst[k] = 0;
      over[k]  = 0;
      foreach (histogram[k][m]) histogram[k][m] = 0;
    end
    shown = 0;
    foreach (backend.latency[i]) begin
      longint unsigned target;
      longint unsigned at;
      logic [31:0]     encoding;
      int              kind;
      int unsigned     value;
      bit              cached;
      int unsigned     limit;
      target   = backend.latency_target[i];
      value    = backend.latency[i];
      at       = backend.latency_cycle[i] - value;
      encoding = {backend.parcel(target + 2), backend.parcel(target)};
      kind     = -1;
      if (!backend.latency_trap[i] && target >= vector_first && target < vector_final &&
          encoding[6:0] == 7'h57 && encoding[14:12] != 3'b111) begin
        kind = 0;
      end else if (backend.latency_trap[i] && target >= sweep_first && target < sweep_final) begin
        if (encoding[6:0] == 7'h57 && encoding[14:12] != 3'b111) kind = 1;
        else if (encoding[6:0] == 7'h73 && encoding != 32'h0000_0073) kind = 2;
      end
      if (kind < 0) continue;
      if (inval_near(at, 1, 0) || !line_present(target >> LineLsb, at)) continue;
      cached = uop_cache_variant && first_group_cached(backend.latency_cycle[i]);
      limit  = cached ? 5 : 9;
      count[kind]++;
      histogram[kind][(value < 39) ? value : 39]++;
      if (value > worst[kind]) worst[kind] = value;
      if (value > limit) begin
        over[kind]++;
        if (++shown <= 20) begin
          $display("result: %s in cycle %0d to %h: %0d cycles (limit %0d)", kinds[kind], at, target, value, limit);
        end
      end
    end
    for (int k = 0; k < 3; k++) begin
      string text;
      text = "";
      for (int m = 0; m < 40; m++) begin
        if (histogram[k][m] != 0) text = {text, $sformatf(" %0d:%0d", m, histogram[k][m])};
      end
      $display("result: %s, present line: %0d restarts, worst %0d, %0d over the limit, cycles:count%s", kinds[k],
               count[k], worst[k], over[k], text);
      expect_true(count[k] >= 100, $sformatf("at least 100 restarts of kind: %s", kinds[k]));
      expect_true(over[k] == 0, $sformatf("every %s reaches rename within its limit", kinds[k]));
    end
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A loop back to the last parcel of a window, taken a random number of
  // times, with the uop cache on and a back end that retires 200 to 240
  // cycles after delivery. The FTQ fills, so mispredicts near its tail
  // restart into the uop cache with fewer than three entries free, and the
  // target's entry is allocated only after a retire. Every PC is checked
  // against the reference log.
  int unsigned     room_restarts;
  int unsigned     room_straddles;
  bit              room_wait;
  ftq_ptr_t        room_ftq;
  longint          room_alloc;
  int unsigned     room_first [$];

  initial begin
    room_restarts  = 0;
    room_straddles = 0;
    room_wait      = 0;
  end

  // Cycles from the allocation of the target's entry to its first uop at
  // rename
`ifndef FLU_GATE_LEVEL
  always @(negedge clk) begin
    if (!rst_n || dut.u_ftq.bp_restart_valid_o) room_wait = 0;
    if (rst_n && dut.u_ftq.bp_restart_valid_o && !dut.u_ftq.alloc_space &&
        (dut.u_ftq.path_mode_o == flu_ftq_pkg::PATH_BOTH)) begin
      room_restarts++;
      if (&dut.u_ftq.bp_restart_o.pc[WindowLsb-1:1]) room_straddles++;
      room_wait  = 1;
      room_ftq   = dut.u_ftq.bp_restart_o.next_ftq;
      room_alloc = -1;
    end
    if (room_wait && (room_alloc < 0) && dut.u_ftq.alloc_fire[0] && (dut.u_ftq.tail_q == room_ftq)) begin
      room_alloc = longint'(backend.cycle);
    end
    if (room_wait && (room_alloc >= 0) && rename_ready && rename_valid[0] &&
        (rename_uop[0].ftq == room_ftq)) begin
      room_first.push_back(32'(longint'(backend.cycle) - room_alloc));
      room_wait = 0;
    end
  end
`endif

  task automatic test_ftq_room_restart();
    longint unsigned branch;
    branch = symbols_h.get("loop_branch");
    config_h.retire_delay_min = 200;
    config_h.retire_delay_max = 240;
    settings.uop_cache_off    = 1'b0;
    settings.loop_buffer_off  = 1'b1;
    configure(settings);
    backend.check_ftq_order = 1;
    start_and_finish();
    $display("result: %0d loop-branch mispredicts, %0d restarts into the uop cache with fewer than three FTQ entries free, %0d of them to the last parcel, %0d uops from the uop cache",
             backend.mispredicts_of(branch), room_restarts, room_straddles, event_counters.uops_uop_cache);
    if (room_first.size() > 0) begin
      int unsigned sorted [$];
      int unsigned at_five;
      sorted  = room_first;
      sorted.sort();
      at_five = 0;
      foreach (sorted[i]) if (sorted[i] <= 5) at_five++;
      $display("result: first uop %0d to %0d cycles after the target's allocation, within 5 cycles for %0d of %0d",
               sorted[0], sorted[$], at_five, sorted.size());
    end
    expect_true(room_straddles >= 20, "20 restarts to the last parcel with fewer than three entries free");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // False hits on straddling instructions
  // --------------------------------------------------------------------------

  // Decode false-hit redirects whose restart target is the patch site, and
  // the deliveries of the site before the last of them
  int unsigned     false_hits_at_site;
  longint unsigned false_hit_site;
  longint unsigned false_hit_last_pass;

  initial begin
    false_hits_at_site  = 0;
    false_hit_site      = '1;
    false_hit_last_pass = 0;
  end

`ifndef FLU_GATE_LEVEL
  always @(posedge clk) begin
    if (rst_n && dut.dec_redirect_valid && dut.dec_redirect.kind == DRD_FALSE_HIT
        && 64'(dut.dec_redirect.target) == false_hit_site) begin
      false_hits_at_site++;
      false_hit_last_pass = pc_deliveries.exists(false_hit_site) ? pc_deliveries[false_hit_site] : 0;
    end
  end
`endif

  // The taken c.j at parcel 15 of the loop window is replaced by the first
  // half of a 32-bit addi after 29 passes, and the line is invalidated before
  // the refetch. The predictor still holds the c.j when the new code arrives.
  task automatic test_false_hit_straddle();
    longint unsigned site;
    int unsigned     handled;
    site = symbols_h.get("patch_site");
    false_hit_site = site;
    backend.defer_low  = site;
    backend.defer_high = site + 2;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    stall_watch = 1;
    backend.check_ftq_order = 1;
    backend.enabled = 1;
    handled = 0;
    while (!backend.done) begin
      if (backend.deferred_taken > handled) begin
        handled++;
        backend.apply_deferred_stores();
        invalidate(site);
        backend.redirect_releases++;
      end
      @(posedge clk);
    end
    $display("result: %0d patches, %0d false-hit redirects to the patch site, the last after %0d of %0d deliveries of the site",
             handled, false_hits_at_site, false_hit_last_pass, pc_deliveries.exists(site) ? pc_deliveries[site] : 0);
    expect_true(handled == 1, "the c.j was patched once");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
    expect_true(false_hits_at_site > 0, "the stale c.j record met the new code");
    expect_true(pc_deliveries.exists(site) && pc_deliveries[site] >= false_hit_last_pass + 20,
                "the stale record was cleared, no false hit in the last 20 passes");
  endtask

  // A c.j at parcel 15 in one address space and a straddling addi at the
  // same virtual address in the other, the two run in turns
  task automatic test_false_hit_asid();
    false_hit_site = 64'h4000_005e;
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    stall_watch = 1;
    test_asid_switch();
    $display("result: %0d false-hit redirects to %h", false_hits_at_site, false_hit_site);
  endtask

  // Restarts whose first group came from the uop cache, by the parcel and
  // width of the target instruction, against the bound of 5 cycles
  function automatic void shape_cached_targets(longint unsigned first);
    int unsigned count [16][2];
    int unsigned over  [16][2];
    int unsigned worst [16][2];
    foreach (count[p, w]) begin
      count[p][w] = 0;
      over[p][w]  = 0;
      worst[p][w] = 0;
    end
    foreach (backend.latency[i]) begin
      longint unsigned target;
      int unsigned     parcel;
      int unsigned     wide;
      if (backend.latency_cycle[i] - backend.latency[i] < first) continue;
      if (!first_group_cached(backend.latency_cycle[i])) continue;
      target = backend.latency_target[i];
      parcel = int'((target >> 1) & 15);
      wide   = (backend.parcel(target) & 3) == 3;
      count[parcel][wide]++;
      if (backend.latency[i] > 5) over[parcel][wide]++;
      if (backend.latency[i] > worst[parcel][wide]) worst[parcel][wide] = backend.latency[i];
    end
    foreach (count[p, w]) begin
      if (count[p][w] == 0) continue;
      $display("result: restarts from the uop cache to a %0d-bit instruction at parcel %0d: %0d, worst %0d, %0d over 5 cycles",
               w ? 32 : 16, p, count[p][w], worst[p][w], over[p][w]);
    end
  endfunction

  // Mispredicts and trap-and-redirects in the random-shape loops while
  // invalidations of their lines keep fills landing, each restart to a
  // present line held to its bound unless bounds is clear. Rename is
  // always ready.
  task automatic test_shape_restart_latency(bit uop_cache_on, bit invalidations, bit bounds = 1,
                                            bit loop_buffer_on = 0);
    longint unsigned first_line;
    longint unsigned next_inval;
    int unsigned     lines;
    settings.uop_cache_off   = !uop_cache_on;
    settings.loop_buffer_off = !loop_buffer_on;
    config_h.l2_latency_min  = 4;
    config_h.l2_latency_max  = 40;
    config_h.resolve_delay_min = config_h.pick(StreamTest, 0, 2);
    config_h.resolve_delay_max = config_h.resolve_delay_min + config_h.pick(StreamTest, 1, 12);
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    for (int k = 0; symbols_h.has($sformatf("trap_site_%0d", k)); k++) begin
      backend.trap_at_pc.push_back(symbols_h.get($sformatf("trap_site_%0d", k)));
    end
    backend.trap_at_limit   = 400;
    backend.trap_handler_pc = symbols_h.get("irq_handler");
    first_line = symbols_h.get("stress_begin") >> LineLsb;
    lines      = int'((symbols_h.get("stress_end") >> LineLsb) - first_line) + 1;
    backend.enabled = 1;
    next_inval = 2000;
    while (!backend.done) begin
      @(negedge clk);
      if (invalidations && backend.cycle >= next_inval) begin
        inval.push((first_line + config_h.next(StreamTest) % lines) << LineLsb);
        next_inval = backend.cycle + 30 + config_h.next(StreamTest) % 90;
      end
    end
    $display("result: %0d restarts, %0d mispredicts, %0d trap-and-redirects, %0d injected traps, %0d fills, %0d invalidations",
             backend.latency.size(), backend.resolutions_sent, backend.redirects_sent, backend.traps_injected,
             fill_cycles.size(), inval.sent);
    if (bounds) check_restarts(2000, '1, 1000, uop_cache_on);
    if (uop_cache_on) shape_cached_targets(2000);
    expect_true(backend.traps_injected >= 100, "at least 100 injected traps");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Loops with illegal words at drawn parcels. The trap of each fault uop
  // is sent 10 to 60 cycles after it, while resolutions of older and
  // wrong-path branches come late.
  task automatic test_shape_fault_stop(bit uop_cache_on, bit loop_buffer_on, int unsigned ready_percent,
                                       int unsigned flush_percent = 0);
    backend.flush_percent         = flush_percent;
    settings.uop_cache_off        = !uop_cache_on;
    settings.loop_buffer_off      = !loop_buffer_on;
    config_h.rename_ready_percent = ready_percent;
    config_h.resolve_delay_min    = config_h.pick(StreamTest, 0, 2);
    config_h.resolve_delay_max    = config_h.resolve_delay_min + config_h.pick(StreamTest, 4, 20);
    backend.wrong_path_percent    = 30;
    configure(settings);
    backend.check_ftq_order  = 1;
    stall_watch              = 1;
    backend.fault_trap_delay     = 10;
    backend.fault_trap_delay_max = 60;
    start_and_finish();
    $display("result: resolve delays %0d to %0d cycles, %0d fault uops held their trap, %0d uops delivered behind them",
             config_h.resolve_delay_min, config_h.resolve_delay_max, backend.fault_stops, backend.uops_after_fault);
    $display("result: uops %0d from the uop cache, %0d replayed, %0d from the decoders, %0d mispredicts, %0d of them flushes at correctly predicted branches, %0d wrong-path resolutions",
             event_counters.uops_uop_cache, event_counters.uops_loop, event_counters.uops_decoder,
             backend.resolutions_sent, backend.flushes_sent, backend.wrong_path_sent);
    foreach (backend.fault_pc_stops[pc]) begin
      $display("result: fault uop at %h, parcel %0d, %0d bits: %0d taken, %0d followed by a uop", pc, (pc >> 1) & 15,
               (backend.parcel(pc) & 3) == 3 ? 32 : 16, backend.fault_pc_stops[pc],
               backend.fault_pc_followed.exists(pc) ? backend.fault_pc_followed[pc] : 0);
    end
    foreach (backend.followed_cycle[i]) begin
      longint unsigned at;
      if (i >= 20) break;
      at = backend.followed_cycle[i];
      $display("result: cycle %0d, fault uop at %h entry %0d:%0d in cycle %0d, then pc %h entry %0d:%0d, %0d uops from the uop cache and %0d from the decoders in that cycle",
               at, backend.followed_fault_pc[i], backend.followed_fault_ftq[i].wrap, backend.followed_fault_ftq[i].idx,
               backend.followed_fault_cycle[i],
               backend.followed_pc[i], backend.followed_ftq[i].wrap, backend.followed_ftq[i].idx,
               uops_from(SourceUopCache, at + 1, at + 1), uops_from(SourceDecoder, at + 1, at + 1));
    end
    expect_true(backend.fault_stops >= 200, $sformatf("%0d fault uops taken", backend.fault_stops));
    if (uop_cache_on) expect_true(event_counters.uops_uop_cache > 0, "the uop cache delivered uops to rename");
    expect_true(backend.uops_after_fault == 0, "no uop delivered after a fault uop before the next redirect");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Illegal words at every parcel under the reset configuration, each trap
  // sent at once, so that the handler's mret restarts at the instruction
  // behind every word
  task automatic test_shape_fault_return();
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    start_and_finish();
    $display("result: %0d redirects, %0d mispredicts, uops %0d from the uop cache, %0d replayed, %0d from the decoders",
             backend.redirects_sent, backend.resolutions_sent, event_counters.uops_uop_cache,
             event_counters.uops_loop, event_counters.uops_decoder);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Restarts to present lines of a branchy loop while invalidations of its
  // lines keep R beats arriving. Resolutions on the wrong path pass half of
  // the mispredicts, so that restarts also follow one another within a run
  // of beats. Every cycle from -1 to +3 of a restart must have met a beat of
  // another line often enough.
  task automatic test_restart_beat_latency();
    longint unsigned head;
    longint unsigned next_inval;
    int unsigned     lines;
    int unsigned     phase_count[5];
    int unsigned     pair_count;
    int unsigned     phase_worst[5];
    settings.uop_cache_off     = 1'b1;
    settings.loop_buffer_off   = 1'b1;
    config_h.l2_latency_min    = 2;
    config_h.l2_latency_max    = 24;
    configure(settings);
    head  = symbols_h.get("loop_head");
    lines = int'((symbols_h.get("trap_site") - head) >> LineLsb) + 1;
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit      = 200;
    backend.trap_handler_pc    = symbols_h.get("irq_handler");
    backend.wrong_path_percent = 50;
    backend.enabled            = 1;
    next_inval = 1000;
    while (!backend.done) begin
      @(negedge clk);
      if (backend.cycle >= next_inval) begin
        inval.push(head + (longint'(config_h.next(StreamTest) % lines) << LineLsb));
        next_inval = backend.cycle + 4 + config_h.next(StreamTest) % 12;
      end
    end

    // Beats of other lines by their cycle relative to each measured restart
    foreach (phase_count[k]) begin
      phase_count[k] = 0;
      phase_worst[k] = 0;
    end
    pair_count = 0;
    foreach (backend.latency[i]) begin
      longint unsigned at;
      longint unsigned line;
      bit              met[5];
      at   = backend.latency_cycle[i] - backend.latency[i];
      line = backend.latency_target[i] >> LineLsb;
      if (at < backend.reset_release_cycle || inval_near(at, 1, 0) ||
          line_inval_between(line, at, backend.latency_cycle[i]) || !line_present(line, at)) begin
        continue;
      end
      foreach (met[k]) met[k] = 0;
      foreach (beat_cycles[j]) begin
        if (beat_lines[j] != line && beat_cycles[j] + 1 >= at && beat_cycles[j] <= at + 3) begin
          met[int'(beat_cycles[j] + 1 - at)] = 1;
        end
      end
      foreach (met[k]) begin
        if (met[k]) begin
          phase_count[k]++;
          if (backend.latency[i] > phase_worst[k]) phase_worst[k] = backend.latency[i];
        end
      end
      if (met[1] && met[3]) pair_count++;
    end
    for (int k = 0; k < 5; k++) begin
      $display("result: restarts to present lines with another line's beat in cycle %0d: %0d, worst %0d cycles",
               k - 1, phase_count[k], phase_worst[k]);
    end
    $display("result: %0d with beats in cycles 0 and 2; %0d restarts, %0d beats, %0d invalidations, %0d injected traps",
             pair_count, backend.latency.size(), beat_cycles.size(), inval.sent, backend.traps_injected);
    for (int k = 0; k < 5; k++) begin
      expect_true(phase_count[k] >= 20,
                  $sformatf("at least 20 measured restarts met another line's beat in cycle %0d", k - 1));
    end
    expect_true(pair_count >= 5, "at least 5 measured restarts met beats in cycles 0 and 2");
    check_restarts(backend.reset_release_cycle, '1, 200, uop_cache_variant);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Mispredicts and traps in a branchy loop with the uop cache on, while
  // invalidations of its lines make the uop cache refill its windows. A
  // restart whose first group comes from the uop cache, the straddling
  // targets in parcel 15 among them, must reach rename by cycle 5.
  task automatic test_restart_uc_straddle();
    longint unsigned head;
    longint unsigned next_inval;
    int unsigned     lines;
    int unsigned     straddles;
    int unsigned     straddle_worst;
    settings.loop_buffer_off = 1'b1;
    config_h.l2_latency_min  = 4;
    config_h.l2_latency_max  = 40;
    configure(settings);
    head  = symbols_h.get("loop_head");
    lines = int'((symbols_h.get("trap_site") - head) >> LineLsb) + 1;
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit   = 200;
    backend.trap_handler_pc = symbols_h.get("irq_handler");
    backend.enabled         = 1;
    next_inval = 2000;
    while (!backend.done) begin
      @(negedge clk);
      if (backend.cycle >= next_inval) begin
        inval.push(head + (longint'(config_h.next(StreamTest) % lines) << LineLsb));
        next_inval = backend.cycle + 30 + config_h.next(StreamTest) % 90;
      end
    end
    straddles      = 0;
    straddle_worst = 0;
    foreach (backend.latency[i]) begin
      if (backend.latency_target[i][WindowLsb-1:1] == '1 && first_group_cached(backend.latency_cycle[i])) begin
        straddles++;
        if (backend.latency[i] > straddle_worst) straddle_worst = backend.latency[i];
      end
    end
    $display("result: %0d restarts to parcel 15 with the first group from the uop cache, worst %0d cycles",
             straddles, straddle_worst);
    expect_true(straddles >= 20, "at least 20 restarts to parcel 15 served by the uop cache");
    check_restarts(backend.reset_release_cycle, '1, 100, 1);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // The restarts of test_restart_beat_latency with the uop cache and loop
  // buffer on, L2 latency 4 to 40 cycles and a line of the loop invalidated
  // every 4 to 103 cycles. Delivery order and progress are checked, the
  // restart bounds are not.
  task automatic test_restart_beat_hang();
    longint unsigned head;
    longint unsigned next_inval;
    int unsigned     lines;
    int unsigned     straddles;
    int unsigned     cached;
    config_h.l2_latency_min    = 4;
    config_h.l2_latency_max    = 40;
    configure(settings);
    backend.check_ftq_order    = 1;
    stall_watch                = 1;
    head  = symbols_h.get("loop_head");
    lines = int'((symbols_h.get("trap_site") - head) >> LineLsb) + 1;
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit      = 200;
    backend.trap_handler_pc    = symbols_h.get("irq_handler");
    backend.wrong_path_percent = 50;
    backend.enabled            = 1;
    next_inval = 1000;
    while (!backend.done) begin
      @(negedge clk);
      if (backend.cycle >= next_inval) begin
        inval.push(head + (longint'(config_h.next(StreamTest) % lines) << LineLsb));
        next_inval = backend.cycle + 4 + config_h.next(StreamTest) % 100;
      end
    end

    // Restarts to a 32-bit instruction in parcel 15
    straddles = 0;
    cached    = 0;
    foreach (backend.latency[i]) begin
      if (backend.latency_target[i][WindowLsb-1:1] != '1 || backend.parcel(backend.latency_target[i])[1:0] != 2'b11) begin
        continue;
      end
      straddles++;
      if (first_group_cached(backend.latency_cycle[i])) cached++;
    end
    $display("result: %0d restarts, %0d mispredicts, %0d wrong-path resolutions, %0d injected traps, %0d beats, %0d invalidations",
             backend.latency.size(), backend.resolutions_sent, backend.wrong_path_sent, backend.traps_injected,
             beat_cycles.size(), inval.sent);
    $display("result: uops %0d from the uop cache, %0d replayed, %0d from the decoders, %0d FTQ order checks",
             event_counters.uops_uop_cache, event_counters.uops_loop, event_counters.uops_decoder,
             backend.ftq_order_checks);
    $display("result: %0d restarts to a 32-bit instruction at parcel 15, %0d of them with the first group from the uop cache",
             straddles, cached);
    expect_true(cached >= 20, "at least 20 restarts to a 32-bit instruction at parcel 15 served by the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Restarts to a straddling addi at parcel 15 of one address space while
  // the BTB holds a c.j at the same address from the other, which ends the
  // target entry taken at its allocation. The uop cache holds the window
  // after the addi, and the branch target is 32-byte aligned.
  task automatic test_restart_pair_taken();
    longint unsigned site;
    int unsigned     restarts;
    int unsigned     cached;
    int unsigned     taken_checks;
    site = 64'h4000_021e;
    taken_checks             = 0;
    false_hit_site           = site;
    settings.loop_buffer_off = 1'b1;
    stall_watch              = 1;
`ifndef FLU_GATE_LEVEL
    fork
      forever begin
        @(negedge clk);
        if (rst_n && dut.trim_done && dut.trim_active && dut.u_ftq.u_path.head_straddle_q &&
            dut.u_ftq.u_store.pred_q[dut.u_ftq.u_path.head_ftq_q.idx].taken) begin
          taken_checks++;
        end
      end
    join_none
`endif
    test_asid_switch();
    restarts = 0;
    cached   = 0;
    foreach (backend.latency[i]) begin
      if (backend.latency_target[i] != site) continue;
      restarts++;
      if (first_group_cached(backend.latency_cycle[i])) cached++;
    end
    $display("result: %0d restarts to %h, %0d with the first group from the uop cache, %0d false-hit redirects there",
             restarts, site, cached, false_hits_at_site);
    $display("result: %0d trim outcomes of a pair whose target entry ends taken", taken_checks);
    $display("result: uops %0d from the uop cache, %0d from the decoders",
             event_counters.uops_uop_cache, event_counters.uops_decoder);
    expect_true(restarts >= 20, "at least 20 restarts to the straddling addi");
    expect_true(taken_checks >= 5, "at least 5 pairs checked after a target ended taken");
    expect_true(event_counters.uops_uop_cache > 0, "the uop cache delivered");
  endtask

  // Restarts to a c.j at parcel 15 whose BTB record the other address
  // space removed, so the target entry runs untaken into the next window
  // while the uop cache holds the c.j from an earlier restart
  task automatic test_restart_pair_jump();
    longint unsigned site;
    int unsigned     restarts;
    int unsigned     cached;
    site = 64'h4000_021e;
    settings.loop_buffer_off = 1'b1;
    stall_watch              = 1;
    test_asid_switch();
    restarts = 0;
    cached   = 0;
    foreach (backend.latency[i]) begin
      if (backend.latency_target[i] != site) continue;
      restarts++;
      if (first_group_cached(backend.latency_cycle[i])) cached++;
    end
    $display("result: %0d restarts to %h, %0d with the first group from the uop cache",
             restarts, site, cached);
    expect_true(restarts >= 20, "at least 20 restarts to the c.j");
  endtask

  task automatic run_delivery_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "vsetvl_eight":       test_vsetvl_eight();
      "fault_stop":         test_fault_stop(0);
      "priv_fault_stop":    test_fault_stop(1);
      "vsetivli_reserved":  test_vsetivli_reserved();
      "uc_fuse_disable":    test_uc_fuse_off(0);
      "uc_fusion_off":      test_uc_fuse_off(1);
      "uc_vtype_kept":      test_uc_vtype_kept();
      "sync_rom_count":     test_sync_rom_count();
      "inval_prefetch":     test_inval_prefetch();
      "jal_end_inval",
      "jal_end_sweep":      test_jal_end_inval();
      "jal_end_cold":       test_jal_end_cold();
      "restart_fill_latency": test_restart_fill_latency();
      "sweep_restart":      test_sweep_restart();
      "rom_target_latency": test_rom_target_latency();
      "fault_stop_end":     test_fault_end();
      "fault_stop_flush":   test_fault_flush(0);
      "fault_stop_flush_uc": test_fault_flush(1);
      "seq_target_latency": test_seq_target_latency();
      "ftq_room_restart":   test_ftq_room_restart();
      "false_hit_straddle": test_false_hit_straddle();
      "false_hit_asid":     test_false_hit_asid();
      "shape_restart_uop_cache": test_shape_restart_latency(1, 1);
      "shape_restart_legacy": test_shape_restart_latency(0, 1);
      "shape_restart_quiet": test_shape_restart_latency(1, 0);
      "shape_fault_stop":   test_shape_fault_stop(1, 0, 100);
      "shape_fault_stop_lb": test_shape_fault_stop(1, 1, 100);
      "shape_fault_stop_backpressure": test_shape_fault_stop(1, 0, 70);
      "shape_fault_stop_legacy": test_shape_fault_stop(0, 0, 100);
      "shape_fault_sweep":  test_shape_fault_stop(1, 0, 100);
      "shape_fault_sweep_legacy": test_shape_fault_stop(0, 0, 100);
      "shape_fault_flush":  test_shape_fault_stop(1, 0, 100, 25);
      "shape_fault_flush_legacy": test_shape_fault_stop(0, 0, 100, 25);
      "shape_tail_restart": test_shape_restart_latency(1, 1, 0);
      "shape_tail_restart_lb": test_shape_restart_latency(1, 1, 0, 1);
      "shape_tail_restart_quiet": test_shape_restart_latency(1, 0, 0);
      "shape_fault_return": test_shape_fault_return();
      "restart_beat_latency": test_restart_beat_latency();
      "restart_uc_straddle": test_restart_uc_straddle();
      "restart_beat_hang":  test_restart_beat_hang();
      "restart_pair_taken": test_restart_pair_taken();
      "restart_pair_jump":  test_restart_pair_jump();
      default: found = 1'b0;
    endcase
  endtask
