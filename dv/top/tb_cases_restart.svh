// ============================================================================
// tb_cases_restart.svh
// Top-level cases of restarts within runs of R beats
// ============================================================================

  // --------------------------------------------------------------------------
  // Port monitor
  // --------------------------------------------------------------------------

  // Mispredict resolutions, wrong-path ones included, and trap-and-redirects
  // that transferred, in back-end cycles. One entry per cycle.
  longint unsigned port_restart_cycles[$];
  // Cycles in which the event lines count a redirect of fetch by the
  // predictor or decode. The lines may lag the ports, so these place a
  // redirect only roughly.
  longint unsigned fetch_redirect_cycles[$];

  always @(negedge clk) begin
    longint unsigned at;
    at = backend.cycle + 1;
    if (rst_n && ((resolve_valid && resolve_ready && resolve.kind == RES_MISPREDICT) ||
                  (redirect_valid && redirect_ready))) begin
      if (port_restart_cycles.size() == 0 || port_restart_cycles[$] != at) port_restart_cycles.push_back(at);
    end
    if (rst_n && !$isunknown(events) && (events.decode_redirect || events.bp1_override || events.bp2_override)) begin
      fetch_redirect_cycles.push_back(at);
    end
  end

  // --------------------------------------------------------------------------
  // Runs of beats
  // --------------------------------------------------------------------------

  // Runs of R beats with a beat in every cycle, by first cycle and length
  longint unsigned run_first[$];
  int unsigned     run_beats[$];

  function automatic void find_runs();
    run_first.delete();
    run_beats.delete();
    foreach (beat_cycles[i]) begin
      if (run_first.size() > 0 && beat_cycles[i] == run_first[$] + run_beats[$]) begin
        run_beats[run_beats.size()-1]++;
      end else begin
        run_first.push_back(beat_cycles[i]);
        run_beats.push_back(1);
      end
    end
  endfunction

  // Run of at least four beats that a restart in cycle at meets, from 3
  // cycles before its first beat to its last beat, or -1
  function automatic int run_met(longint unsigned at);
    int low;
    int high;
    low  = 0;
    high = run_first.size() - 1;
    while (low <= high) begin
      int middle;
      middle = (low + high) / 2;
      if (run_first[middle] + run_beats[middle] - 1 < at) low = middle + 1;
      else high = middle - 1;
    end
    if (low >= run_first.size()) return -1;
    if (run_beats[low] < 4 || at + 3 < run_first[low]) return -1;
    return low;
  endfunction

  // Restarts at the ports before cycle at whose cycle 1 lies in the run,
  // and with fetch_events set, also the redirects of fetch that the event
  // lines count from the first beat of the run up to cycle at
  function automatic int unsigned restarts_before(int run, longint unsigned at, bit fetch_events);
    int unsigned count;
    count = 0;
    foreach (port_restart_cycles[i]) begin
      if (port_restart_cycles[i] < at && port_restart_cycles[i] + 1 >= run_first[run]) count++;
    end
    if (fetch_events) begin
      foreach (fetch_redirect_cycles[i]) begin
        if (fetch_redirect_cycles[i] <= at && fetch_redirect_cycles[i] >= run_first[run]) count++;
      end
    end
    return count;
  endfunction

  function automatic bit fetch_redirect_near(longint unsigned first, longint unsigned final_cycle);
    foreach (fetch_redirect_cycles[i]) begin
      if (fetch_redirect_cycles[i] >= first && fetch_redirect_cycles[i] <= final_cycle) return 1;
    end
    return 0;
  endfunction

  // Cycles of a list from 4 before to 9 after cycle at, relative to it
  function automatic string offsets_near(longint unsigned times[$], longint unsigned at);
    string text;
    text = "";
    foreach (times[i]) begin
      if (times[i] + 4 >= at && times[i] <= at + 9) text = {text, $sformatf(" %0d", longint'(times[i]) - longint'(at))};
    end
    return (text == "") ? " none" : text;
  endfunction

  // Cycles from a restart to the last beat of the first fill of its line
  // that ends in its cycle or later and installs, or -1
  function automatic int fill_end(longint unsigned line, longint unsigned at);
    foreach (fill_cycles[i]) begin
      if (fill_lines[i] == line && fill_cycles[i] >= at && !fill_killed[i]) return int'(fill_cycles[i] - at);
    end
    return -1;
  endfunction

  // jal or c.j
  function automatic bit jump_instruction(longint unsigned pc);
    logic [15:0] low;
    low = backend.parcel(pc);
    if (low[1:0] == 2'b11) return low[6:0] == 7'h6F;
    return low[1:0] == 2'b01 && low[15:13] == 3'b101;
  endfunction

  // Runs of four or more beats with their lines, and the restarts at the
  // ports from 3 cycles before each to its end
  function automatic void show_runs(int unsigned limit);
    int unsigned shown;
    int unsigned beat;
    shown = 0;
    beat  = 0;
    foreach (run_first[r]) begin
      string lines;
      string restarts;
      while (beat < beat_cycles.size() && beat_cycles[beat] < run_first[r]) beat++;
      if (run_beats[r] < 4) continue;
      if (++shown > limit) break;
      lines = "";
      for (int unsigned j = beat; j < beat + run_beats[r]; j++) begin
        if (j == beat || beat_lines[j] != beat_lines[j-1]) lines = {lines, $sformatf(" %h", beat_lines[j] << LineLsb)};
      end
      restarts = "";
      foreach (port_restart_cycles[j]) begin
        if (port_restart_cycles[j] + 3 >= run_first[r] && port_restart_cycles[j] < run_first[r] + run_beats[r]) begin
          restarts = {restarts, $sformatf(" %0d", port_restart_cycles[j])};
        end
      end
      $display("result: run of %0d beats in cycles %0d to %0d, lines%s, restarts in cycles%s", run_beats[r],
               run_first[r], run_first[r] + run_beats[r] - 1, lines, (restarts == "") ? " none" : restarts);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Restart bounds
  // --------------------------------------------------------------------------

  // Landing of measured restarts to present lines, by the offset of cycle 0
  // from the first beat of the run met (-3 to 15)
  int unsigned landing_count [19];
  int unsigned landing_worst [19];
  int unsigned landing_over  [19];
  // By the number of restarts with cycle 1 in the same run before this one,
  // without and with the redirects of fetch that the event lines count
  int unsigned prior_count [3];
  int unsigned prior_worst [3];
  int unsigned crowd_count [3];
  int unsigned crowd_worst [3];
  int unsigned jump_landings;
  int unsigned redirect_landings;
  int unsigned long_runs;
  int unsigned longest_run;

  // Every restart transferred from cycle first on is held to the bounds of
  // the interface's latency section. A target whose line, and for a 32-bit
  // instruction in the last parcel of a line the next line, completed its
  // fill before the restart must reach rename by cycle 9, by cycle 5 when
  // uop_cache_limit is set and its first group came from the uop cache. A
  // missing one must reach rename by 12 + W + 5, with W the cycles from the
  // restart to the last beat of the fill, which hold the fill's own cycles
  // and its waits for a miss buffer and the AR channel. An invalidation
  // transferred in cycle -1 or 0 adds 2 cycles, since the I-cache takes it
  // in the cycle of the restart's read. A restart whose target line is
  // invalidated before its first uop is left out, since the bound assumes
  // none.
  function automatic void check_run_restarts(longint unsigned first, int unsigned minimum, bit uop_cache_limit);
    int unsigned present;
    int unsigned present_over;
    int unsigned present_worst;
    int unsigned cached;
    int unsigned cached_over;
    int unsigned cached_worst;
    int unsigned missing;
    int unsigned missing_over;
    int unsigned left_out;
    int unsigned shown;
    string       kinds [2] = '{"mispredict", "trap-and-redirect"};
    find_runs();
    foreach (landing_count[k]) begin
      landing_count[k] = 0;
      landing_worst[k] = 0;
      landing_over[k]  = 0;
    end
    foreach (prior_count[k]) begin
      prior_count[k] = 0;
      prior_worst[k] = 0;
      crowd_count[k] = 0;
      crowd_worst[k] = 0;
    end
    present       = 0;
    present_over  = 0;
    present_worst = 0;
    cached        = 0;
    cached_over   = 0;
    cached_worst  = 0;
    missing       = 0;
    missing_over  = 0;
    left_out      = 0;
    shown         = 0;
    jump_landings = 0;
    redirect_landings = 0;
    long_runs     = 0;
    longest_run   = 0;
    foreach (run_beats[r]) begin
      if (run_beats[r] >= 8) long_runs++;
      if (run_beats[r] > longest_run) longest_run = run_beats[r];
    end

    foreach (backend.latency[i]) begin
      longint unsigned at;
      longint unsigned target;
      longint unsigned line;
      longint unsigned second;
      int unsigned     value;
      int unsigned     extra;
      int unsigned     limit;
      int              run;
      int unsigned     earlier_count;
      bit              from_cache;
      value  = backend.latency[i];
      at     = backend.latency_cycle[i] - value;
      target = backend.latency_target[i];
      line   = target >> LineLsb;
      second = line;
      if ((target & (LineBytes - 2)) == LineBytes - 2 && backend.parcel(target)[1:0] == 2'b11) second = line + 1;
      if (at < first) continue;
      if (line_inval_between(line, at, backend.latency_cycle[i]) ||
          line_inval_between(second, at, backend.latency_cycle[i])) begin
        left_out++;
        continue;
      end
      extra = inval_near(at, 1, 0) ? 2 : 0;
      run   = run_met(at);

      // Missing target
      if (!line_present(line, at) || !line_present(second, at)) begin
        int wait_cycles;
        int second_wait;
        missing++;
        wait_cycles = line_present(line, at) ? 0 : fill_end(line, at);
        second_wait = line_present(second, at) ? 0 : fill_end(second, at);
        if (wait_cycles >= 0 && (second_wait < 0 || second_wait > wait_cycles)) wait_cycles = second_wait;
        if (wait_cycles < 0 || value > 12 + 5 + wait_cycles + extra) begin
          missing_over++;
          if (++shown <= 40) begin
            $display("result: %s in cycle %0d to %h, line missing: %0d cycles, fill ends %0d cycles after the restart (bound 12 + W + 5%s)",
                     kinds[backend.latency_trap[i]], at, target, value, wait_cycles, extra ? " + 2" : "");
          end
        end
        continue;
      end

      // Present target
      from_cache = uop_cache_limit && first_group_cached(backend.latency_cycle[i]);
      limit      = (from_cache ? 5 : 9) + extra;
      present++;
      if (value > present_worst) present_worst = value;
      if (value > limit) present_over++;
      if (from_cache) begin
        cached++;
        if (value > cached_worst) cached_worst = value;
        if (value > limit) cached_over++;
      end
      earlier_count = 0;
      if (run >= 0) begin
        int offset;
        offset = int'(longint'(at) - longint'(run_first[run]));
        earlier_count = restarts_before(run, at, 1);
        crowd_count[(earlier_count < 2) ? earlier_count : 2]++;
        if (value > crowd_worst[(earlier_count < 2) ? earlier_count : 2]) crowd_worst[(earlier_count < 2) ? earlier_count : 2] = value;
        earlier_count = restarts_before(run, at, 0);
        if (offset <= 15) begin
          landing_count[offset+3]++;
          if (value > landing_worst[offset+3]) landing_worst[offset+3] = value;
          if (value > limit) landing_over[offset+3]++;
        end
        prior_count[(earlier_count < 2) ? earlier_count : 2]++;
        if (value > prior_worst[(earlier_count < 2) ? earlier_count : 2]) prior_worst[(earlier_count < 2) ? earlier_count : 2] = value;
        if (jump_instruction(target)) jump_landings++;
        if (fetch_redirect_near(at - 3, at + 1)) redirect_landings++;
      end
      if (value > limit && ++shown <= 40) begin
        string where;
        string earlier;
        earlier = "";
        foreach (port_restart_cycles[j]) begin
          if (run >= 0 && port_restart_cycles[j] < at && port_restart_cycles[j] + 1 >= run_first[run]) begin
            earlier = {earlier, $sformatf(" %0d", port_restart_cycles[j])};
          end
        end
        where = (run < 0) ? "no run of 4 or more beats within cycles -3 to the last beat" :
                $sformatf("run of %0d beats in cycles %0d to %0d, cycle 0 at offset %0d, earlier restarts in cycles%s",
                          run_beats[run], run_first[run], run_first[run] + run_beats[run] - 1,
                          int'(longint'(at) - longint'(run_first[run])), (earlier == "") ? " none" : earlier);
        $display("result: %s in cycle %0d to %h, line present%s%s%s: first uop in cycle %0d, %0d cycles (limit %0d), %s, beats in cycles%s, invalidations in cycles%s",
                 kinds[backend.latency_trap[i]], at, target, from_cache ? ", from the uop cache" : "",
                 jump_instruction(target) ? ", a jump first" : "", (second != line) ? ", straddling two lines" : "",
                 backend.latency_cycle[i], value, limit, where, offsets_near(beat_cycles, at),
                 offsets_near(inval_cycles, at));
      end
    end

    // Figures
    $display("result: %0d beats in %0d runs, %0d runs of 8 or more beats, longest %0d", beat_cycles.size(),
             run_first.size(), long_runs, longest_run);
    for (int k = 0; k < 19; k++) begin
      if (landing_count[k] == 0) continue;
      $display("result: restarts to present lines with cycle 0 at offset %0d of a run of 4 or more beats: %0d, worst %0d cycles, %0d over the bound",
               k - 3, landing_count[k], landing_worst[k], landing_over[k]);
    end
    for (int k = 0; k < 3; k++) begin
      $display("result: restarts to present lines meeting a run with %0d%s earlier restarts in it: %0d, worst %0d cycles; counting redirects of fetch as well: %0d, worst %0d cycles",
               k, (k == 2) ? " or more" : "", prior_count[k], prior_worst[k], crowd_count[k], crowd_worst[k]);
    end
    $display("result: of those meeting a run, %0d to a jump, %0d with a fetch redirect counted in cycles -3 to 1",
             jump_landings, redirect_landings);
    $display("result: %0d restarts to present lines, worst %0d cycles, %0d over the bound; %0d from the uop cache, worst %0d, %0d over 5",
             present, present_worst, present_over, cached, cached_worst, cached_over);
    $display("result: %0d restarts to missing lines, %0d over 12 + W + 5; %0d left out for an invalidation of the target's line",
             missing, missing_over, left_out);
    $display("result: events: %0d decode redirects, %0d BP1 and %0d BP2 overrides, %0d I-cache misses",
             event_counters.decode_redirect, event_counters.bp1_override, event_counters.bp2_override,
             event_counters.icache_miss);

    expect_true(present >= minimum, $sformatf("at least %0d restarts to present lines measured", minimum));
    expect_true(present_over == 0, "every restart to a present line reaches rename within 9 cycles");
    if (uop_cache_limit) begin
      expect_true(cached > 0, "the uop cache served restart targets");
      expect_true(cached_over == 0, "every restart that the uop cache serves reaches rename within 5 cycles");
    end
    expect_true(missing_over == 0, "every restart to a missing line reaches rename within 12 + W + 5 cycles");
  endfunction

  // Landings that a random case must reach: every offset from -2 to 7, and
  // restarts behind two earlier ones in one run
  function automatic void expect_landings(int unsigned each, int unsigned crowded);
    for (int k = 1; k <= 10; k++) begin
      expect_true(landing_count[k] >= each,
                  $sformatf("at least %0d restarts to present lines with cycle 0 at offset %0d of a run", each, k - 3));
    end
    expect_true(crowd_count[2] >= crowded,
                $sformatf("at least %0d restarts to present lines behind two earlier restarts or redirects of fetch in one run",
                          crowded));
    expect_true(long_runs >= 10, "at least 10 runs of 8 or more beats");
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // Bursts returned back to back, both beats of each in consecutive cycles,
  // held until low to high of them are ready or the oldest has waited
  function automatic void l2_runs(int unsigned low, int unsigned high, int unsigned wait_cycles);
    config_h.l2_interleave  = 0;
    config_h.l2_run_min     = low;
    config_h.l2_run_max     = high;
    config_h.l2_run_wait    = wait_cycles;
  endfunction

  // Mispredicts, wrong-path resolutions and traps in the restart-run loops
  // while invalidations of their lines keep bursts in flight, which the L2
  // returns in runs. The invalidations come in groups of 3 to 8, so that
  // many runs meet restarts far from any invalidation. Rename is always
  // ready.
  task automatic test_restart_run(bit uop_cache_on, bit l0_off);
    longint unsigned first_line;
    longint unsigned next_inval;
    int unsigned     lines;
    settings.uop_cache_off     = !uop_cache_on;
    settings.loop_buffer_off   = 1'b1;
    settings.l0_btb_off        = l0_off;
    config_h.l2_latency_min    = 2;
    config_h.l2_latency_max    = 20;
    config_h.resolve_delay_min = 0;
    config_h.resolve_delay_max = 8;
    l2_runs(2, 8, 16);
    configure(settings);
    backend.check_ftq_order    = 1;
    stall_watch                = 1;
    for (int k = 0; symbols_h.has($sformatf("trap_site_%0d", k)); k++) begin
      backend.trap_at_pc.push_back(symbols_h.get($sformatf("trap_site_%0d", k)));
    end
    backend.trap_at_limit      = 300;
    backend.trap_handler_pc    = symbols_h.get("irq_handler");
    backend.wrong_path_percent = 80;
    backend.flush_percent      = 25;
    first_line = symbols_h.get("stress_begin") >> LineLsb;
    lines      = int'((symbols_h.get("stress_end") >> LineLsb) - first_line) + 1;
    backend.enabled = 1;
    next_inval = 500;
    while (!backend.done) begin
      @(negedge clk);
      if (backend.cycle >= next_inval) begin
        int unsigned count;
        count = config_h.pick(StreamTest, 3, 8);
        repeat (count) inval.push((first_line + config_h.next(StreamTest) % lines) << LineLsb);
        next_inval = backend.cycle + config_h.pick(StreamTest, 30, 90);
      end
    end
    $display("result: %0d restarts, %0d mispredicts, %0d wrong-path resolutions, %0d trap-and-redirects, %0d injected traps, %0d fills, %0d invalidations",
             backend.latency.size(), backend.resolutions_sent, backend.wrong_path_sent, backend.redirects_sent,
             backend.traps_injected, fill_cycles.size(), inval.sent);
    check_run_restarts(backend.reset_release_cycle, 300, uop_cache_on);
    expect_landings(5, 5);
    expect_true(jump_landings >= 20, "at least 20 restarts to a jump met a run");
    expect_true(backend.traps_injected >= 100, "at least 100 injected traps");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A loop of 32-bit instructions whose exit jumps back over a window end,
  // with each branch resolved 2 to 4 cycles after its uop and a share of
  // correctly predicted ones flushed. The lines past the exit are
  // invalidated as each pass starts, so the run-ahead past the exit fetches
  // them again and their beats come back to back. On this testbench the
  // run-ahead past the exit reaches those lines only in the first passes,
  // so few restarts meet a run and the random cases carry the sweep.
  task automatic test_restart_run_report();
    longint unsigned start;
    int unsigned     passes;
    settings.uop_cache_off     = 1'b1;
    settings.loop_buffer_off   = 1'b1;
    config_h.l2_latency_min    = 6;
    config_h.l2_latency_max    = 12;
    config_h.resolve_delay_min = 2;
    config_h.resolve_delay_max = 4;
    l2_runs(2, 4, 8);
    configure(settings);
    stall_watch            = 1;
    start                  = symbols_h.get("_start");
    backend.flush_percent  = 30;
    backend.mark_pc.push_back(start);
    backend.enabled        = 1;
    passes = 0;
    while (!backend.done) begin
      @(negedge clk);
      if (backend.mark_hit_pc.size() != passes) begin
        passes = backend.mark_hit_pc.size();
        for (longint unsigned address = start + 'h180; address < start + 'h400; address += LineBytes) begin
          inval.push(address);
        end
      end
    end
    $display("result: %0d passes, %0d restarts, %0d mispredicts, %0d of them flushes, %0d fills, %0d invalidations",
             passes, backend.latency.size(), backend.resolutions_sent, backend.flushes_sent, fill_cycles.size(),
             inval.sent);
    check_run_restarts(backend.reset_release_cycle, 30, 0);
    show_runs(20);
    expect_true(prior_count[0] + prior_count[1] + prior_count[2] >= 1,
                "a restart to a present line met a run of 4 or more beats");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  task automatic run_restart_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "restart_run_legacy":    test_restart_run(0, 0);
      "restart_run_uop_cache": test_restart_run(1, 0);
      "restart_run_l0_off":    test_restart_run(0, 1);
      "restart_run_report":    test_restart_run_report();
      default: found = 1'b0;
    endcase
  endtask
