// ============================================================================
// tb_cases_stepclear.svh
// Top-level cases of restarts that change single-step
// ============================================================================

  // --------------------------------------------------------------------------
  // Transfers and events by cycle
  // --------------------------------------------------------------------------

  // single_step of each redirect transfer, and the uop_cache_miss and
  // path_switch events, kept under the back end's cycle numbers as the uop
  // counts are
  bit step_transfer_due;
  bit step_transfer_bit;
  bit step_at        [longint unsigned];
  bit uc_miss_at     [longint unsigned];
  bit path_switch_at [longint unsigned];

  always @(posedge clk) begin
    step_transfer_due = rst_n && redirect_valid && redirect_ready;
    step_transfer_bit = redirect.single_step;
  end

  always @(negedge clk) begin
    if (step_transfer_due) step_at[backend.cycle] = step_transfer_bit;
    if (rst_n && !$isunknown(events)) begin
      if (events.uop_cache_miss) uc_miss_at[backend.cycle + 1] = 1;
      if (events.path_switch) path_switch_at[backend.cycle + 1] = 1;
    end
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  localparam int unsigned StepWarmCycles = 2000;
  localparam int unsigned StepSpan       = 12;

  // The one source of the first group, from the uop counts of the cycle
  // after its transfer
  function automatic string first_group_source(longint unsigned at);
    int unsigned sources;
    string       name;
    sources = 0;
    name    = "none";
    if (uops_from(SourceUopCache, at + 1, at + 1) > 0) begin
      sources++;
      name = "uop cache";
    end
    if (uops_from(SourceDecoder, at + 1, at + 1) > 0) begin
      sources++;
      name = "decoders";
    end
    if (uops_from(SourceLoop, at + 1, at + 1) > 0) begin
      sources++;
      name = "loop buffer";
    end
    if (uops_from(SourceRom, at + 1, at + 1) > 0) begin
      sources++;
      name = "ROM";
    end
    return (sources > 1) ? "mixed" : name;
  endfunction

  // single_step of the redirect that transferred last before a cycle
  function automatic bit step_before(longint unsigned at, output bit found);
    longint unsigned key;
    key   = at;
    found = step_at.prev(key);
    return found ? step_at[key] : 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // A 24-instruction loop with four fusion pairs at 0x80000400, warmed for
  // 2,000 cycles, then restarted at its head by an RDR_TRAP every 200 to
  // 400 cycles, with single_step drawn for each. A restart with single_step
  // clear whose head window the uop cache delivered before and after it
  // must reach rename within 5 cycles from the uop cache, whether the
  // redirect before it set single_step or not. A restart that sets it must
  // reach rename within 9 cycles, and nothing may come from the uop cache,
  // the loop buffer or fusion under it.
  task automatic test_step_clear_latency(bit loop_buffer_on);
    longint unsigned head;
    longint unsigned warm_end;
    longint unsigned next_restart;
    longint unsigned first_restart;
    longint unsigned first_cached;
    longint unsigned last_cached;
    bit              armed;
    bit              found;
    bit              step;
    bit              previous;
    bit              held;
    int unsigned     kind;
    int unsigned     count    [4];
    int unsigned     cached   [4];
    int unsigned     over     [4];
    int unsigned     worst    [4];
    int unsigned     latency_histogram [4][16];
    int unsigned     misses   [4][StepSpan];
    int unsigned     switches [4][StepSpan];
    int unsigned     left_out;
    int unsigned     unmatched;
    int unsigned     warm_other;
    string           kinds    [4] = '{"keep single_step clear", "clear single_step", "set single_step",
                                      "keep single_step set"};
    string           text;

    // Every mechanism on but the loop buffer in the first form
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    settings                    = '0;
    settings.loop_buffer_off    = !loop_buffer_on;
    configure(settings);

    head = symbols_h.get("loop_head");
    backend.mark_pc.push_back(head);
    backend.single_step_percent = 50;
    backend.step_cold_clear     = 1;
    backend.refetch_kind        = RDR_TRAP;
    backend.refetch_at_pc.push_back(head);
    backend.refetch_at_limit    = 0;
    backend.enabled             = 1;
    warm_end      = backend.cycle + StepWarmCycles;
    next_restart  = warm_end;
    first_restart = 0;
    armed         = 0;
    while (!backend.done) begin
      @(negedge clk);
      if (backend.refetches_injected == backend.refetch_at_limit) begin
        if (armed) begin
          armed        = 0;
          next_restart = backend.cycle + config_h.pick(StreamTest, 200, 400);
          if (first_restart == 0) first_restart = backend.cycle;
        end else if (backend.cycle >= next_restart) begin
          armed = 1;
          backend.refetch_at_limit++;
        end
      end
    end

    // Deliveries of the head window from the uop cache
    first_cached = 0;
    last_cached  = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] != head) continue;
      if (uops_from(SourceUopCache, backend.mark_cycle[i] + 1, backend.mark_cycle[i] + 1) == 0) continue;
      if (first_cached == 0) first_cached = backend.mark_cycle[i];
      last_cached = backend.mark_cycle[i];
    end

    // Warm loop, from the uop cache or the loop buffer alone
    warm_other = uops_from(SourceDecoder, warm_end - 500, first_restart) +
                 uops_from(SourceRom, warm_end - 500, first_restart);
    $display("result: head window first from the uop cache in cycle %0d, last in cycle %0d; %0d uops from the decoders or the ROM in cycles %0d to %0d before the first restart",
             first_cached, last_cached, warm_other, warm_end - 500, first_restart);
    expect_true(first_cached != 0 && first_cached < warm_end, "the uop cache delivered the head window during warm-up");
    expect_true(first_restart > warm_end && warm_other == 0,
                "every uop from the uop cache or the loop buffer in the 500 cycles ahead of the first restart");

    // Restarts at the head, by single_step before and at each
    foreach (count[k]) begin
      count[k]  = 0;
      cached[k] = 0;
      over[k]   = 0;
      worst[k]  = 0;
      for (int j = 0; j < 16; j++) latency_histogram[k][j] = 0;
      for (int j = 0; j < StepSpan; j++) begin
        misses[k][j]   = 0;
        switches[k][j] = 0;
      end
    end
    left_out  = 0;
    unmatched = 0;
    foreach (backend.latency[i]) begin
      longint unsigned at;
      int unsigned     value;
      string           source;
      value = backend.latency[i];
      at    = backend.latency_cycle[i] - value;
      if (!backend.latency_trap[i] || backend.latency_target[i] != head || at < warm_end) continue;
      if (!step_at.exists(at)) begin
        unmatched++;
        continue;
      end
      step     = step_at[at];
      previous = step_before(at, found);
      if (!found) begin
        unmatched++;
        continue;
      end
      kind   = step ? (previous ? 3 : 2) : (previous ? 1 : 0);
      source = first_group_source(backend.latency_cycle[i]);
      held   = first_cached != 0 && first_cached < at && last_cached > backend.latency_cycle[i];
      $display("restart: cycle %0d, single_step %0d then %0d, first uop in cycle %0d (%0d cycles) from the %s%s",
               at, previous, step, backend.latency_cycle[i], value, source,
               (!step && !held) ? ", head window not shown held" : "");
      if (!step && !held) begin
        left_out++;
        continue;
      end
      count[kind]++;
      latency_histogram[kind][(value < 15) ? value : 15]++;
      if (value > worst[kind]) worst[kind] = value;
      if (source == "uop cache") cached[kind]++;
      if (step ? value > 9 : (value > 5 || source != "uop cache")) over[kind]++;
      for (int unsigned k = 1; k <= StepSpan; k++) begin
        if (uc_miss_at.exists(at + k)) misses[kind][k-1]++;
        if (path_switch_at.exists(at + k)) switches[kind][k-1]++;
      end
    end

    // Report
    foreach (count[k]) begin
      text = "";
      for (int unsigned j = 0; j < 16; j++) begin
        if (latency_histogram[k][j] != 0) text = {text, $sformatf(" %0d%s:%0d", j, (j == 15) ? "+" : "", latency_histogram[k][j])};
      end
      $display("result: %0d restarts %s, %0d first groups from the uop cache, worst %0d cycles, %0d over the bound; cycles:%s",
               count[k], kinds[k], cached[k], worst[k], over[k], text);
      text = "";
      for (int unsigned j = 0; j < StepSpan; j++) text = {text, $sformatf(" %0d/%0d", misses[k][j], switches[k][j])};
      $display("result:   uop_cache_miss/path_switch events in cycles 1 to %0d after the transfer:%s", StepSpan, text);
    end
    $display("result: %0d restarts with single_step clear left out, the head window not shown held; %0d not matched to a transfer",
             left_out, unmatched);
    step_report();

    expect_true(unmatched == 0, "every restart matched to its redirect transfer");
    expect_true(count[0] >= 10, $sformatf("%0d restarts keep single_step clear, at least 10", count[0]));
    expect_true(count[1] >= 10, $sformatf("%0d restarts clear single_step, at least 10", count[1]));
    expect_true(count[2] + count[3] >= 10, $sformatf("%0d restarts set single_step, at least 10", count[2] + count[3]));
    expect_true(over[0] == 0 && cached[0] == count[0],
                "every restart that keeps single_step clear reaches rename within 5 cycles from the uop cache");
    expect_true(over[1] == 0 && cached[1] == count[1],
                "every restart that clears single_step reaches rename within 5 cycles from the uop cache");
    expect_true(over[2] + over[3] == 0, "every restart that sets single_step reaches rename within 9 cycles");
    expect_true(cached[2] + cached[3] == 0, "no restart that sets single_step starts from the uop cache");
  endtask

  task automatic run_stepclear_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "step_clear_latency":    test_step_clear_latency(0);
      "step_clear_latency_lb": test_step_clear_latency(1);
      default: found = 1'b0;
    endcase
  endtask
