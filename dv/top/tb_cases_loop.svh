// ============================================================================
// tb_cases_loop.svh
// Top-level cases of fetch order and the loop buffer
// ============================================================================

  // --------------------------------------------------------------------------
  // Stall report
  // --------------------------------------------------------------------------

  // A case with stall_watch set reports once when no instruction has been
  // delivered for 4,000 cycles, ahead of the watchdog
  bit              stall_watch = 0;
  longint unsigned stall_seen  = 0;
  int unsigned     stall_quiet = 0;

  always @(posedge clk) begin
    if (stall_watch && backend.started && !backend.done) begin
      if (backend.instructions != stall_seen) begin
        stall_seen  = backend.instructions;
        stall_quiet = 0;
      end else if (++stall_quiet == 4000) begin
        $display("result: no instruction for 4,000 cycles after %0d of %0d in cycle %0d, next pc %h, uops so far: %0d replayed, %0d from the uop cache, %0d from the decoders",
                 backend.instructions, trace_h.records.size(), cycle, trace_h.records[backend.next_index].pc,
                 event_counters.uops_loop, event_counters.uops_uop_cache, event_counters.uops_decoder);
        $display("result: %0d mispredicts, %0d wrong-path resolutions, %0d traps sent so far", backend.resolutions_sent,
                 backend.wrong_path_sent, backend.traps_injected);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Carried fetch check
  // --------------------------------------------------------------------------

  // A carried fetch reads the last parcel of its entry again to form the
  // straddling instruction, so the entry must end at that parcel. With
  // carried_watch set, every accepted carried fetch is counted and checked.
  bit          carried_watch    = 0;
  int unsigned carried_fetches  = 0;
  int unsigned carried_past_end = 0;

`ifndef FLU_GATE_LEVEL
  always @(posedge clk) begin
    if (carried_watch && rst_n && dut.u_ftq.u_fetch.fetch_req_valid_o && dut.u_ftq.u_fetch.fetch_req_ready_i &&
        dut.u_ftq.u_fetch.fetch_req_o.carried) begin
      fetch_req_t request;
      parcel_t    entry_end;
      request   = dut.u_ftq.u_fetch.fetch_req_o;
      entry_end = dut.u_ftq.u_store.pred_q[request.ftq.idx].end_parcel;
      carried_fetches++;
      if (entry_end != parcel_t'(Parcels - 1)) begin
        carried_past_end++;
        if (carried_past_end <= 4) begin
          $display("result: carried fetch of entry %0d at %h in cycle %0d, past its end at parcel %0d", request.ftq,
                   request.pc, cycle, entry_end);
        end
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Straddling hot loops
  // --------------------------------------------------------------------------

  // Hot loop whose 32-bit instructions straddle every window end, from the
  // uop cache with the loop buffer off, checked over at least 2,000 cycles
  task automatic test_straddle_hot_check();
    longint unsigned cycles;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.check_ftq_order = 1;
    start_and_finish();
    cycles = (backend.last_uop_cycle > backend.first_uop_cycle) ? backend.last_uop_cycle - backend.first_uop_cycle : 0;
    $display("result: %0d instructions over %0d cycles, %0d from the uop cache, %0d FTQ order checks",
             backend.instructions, cycles, event_counters.uops_uop_cache, backend.ftq_order_checks);
    expect_true(cycles >= 2000, "the loop ran for at least 2,000 cycles");
    expect_true(event_counters.uops_uop_cache > 0, "the uop cache delivered uops to rename");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Rename slots filled by a hot loop of straddling instructions, with the
  // FTQ entry of every instruction checked as well
  task automatic test_straddle_fill(int source, bit loop_buffer_on);
    backend.check_ftq_order = 1;
    test_hot_loop_from(source, 1, loop_buffer_on);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Loop buffer
  // --------------------------------------------------------------------------

  // A body whose windows end with carried first halves, locked and replayed
  // or left to the paths, with resolutions 1 to 4 cycles after delivery
  task automatic test_lb_carry_run();
    config_h.resolve_delay_min = 1;
    config_h.resolve_delay_max = 4;
    settings.uop_cache_off     = 1'b0;
    settings.loop_buffer_off   = 1'b0;
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    backend.mark_pc.push_back(symbols_h.get("loop_head"));
    start_and_finish();
    $display("result: %0d loop heads, %0d replayed uops, %0d from the uop cache, %0d from the decoders",
             marks_of(symbols_h.get("loop_head")), event_counters.uops_loop, event_counters.uops_uop_cache,
             event_counters.uops_decoder);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Replayed loops left at a not-taken branch with a vsetvl and vector
  // loads on the predicted path after each. Uop cache off, rename ready 60
  // percent of cycles, mispredicts passed by resolutions of wrong-path
  // branches, and interrupts at the first loop's head, branch and load.
  task automatic test_lb_exit_vset();
    longint unsigned branch;
    branch = symbols_h.get("loop_branch");
    config_h.rename_ready_percent = 60;
    config_h.resolve_delay_min    = 2;
    config_h.resolve_delay_max    = 10;
    backend.wrong_path_percent    = 50;
    backend.trap_at_pc.push_back(symbols_h.get("loop_head"));
    backend.trap_at_pc.push_back(branch);
    backend.trap_at_pc.push_back(symbols_h.get("vector_load"));
    backend.trap_at_limit         = 24;
    backend.trap_handler_pc       = symbols_h.get("irq_vector");
    settings.uop_cache_off        = 1'b1;
    settings.loop_buffer_off      = 1'b0;
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    start_and_finish();
    $display("result: %0d replayed uops, %0d loop-branch mispredicts, %0d wrong-path resolutions, %0d traps",
             event_counters.uops_loop, backend.mispredicts_of(branch), backend.wrong_path_sent,
             backend.traps_injected);
    expect_true(event_counters.uops_loop > 0, "the loop buffer replayed the loop");
    expect_true(backend.wrong_path_sent > 0, "resolutions of wrong-path branches sent");
    expect_true(backend.traps_injected > 0, "interrupts taken");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Rename slots filled over 20,000 cycles from the 500th pass by a hot loop
  // that the loop buffer refuses (more than 64 uops, a ROM uop or a net
  // stack delta), loop buffer and uop cache on, back end resolving and
  // retiring at once. No measured uop may come from the loop buffer.
  task automatic test_refused_loop_fill(bit sp_tracker_on);
    longint unsigned head;
    longint unsigned from_cycle;
    longint unsigned to_cycle;
    longint unsigned slots;
    int              first;
    int              final_index;
    int              heads;
    real             fill;
    config_h.resolve_delay_min = 0;
    config_h.resolve_delay_max = 0;
    config_h.retire_delay_min  = 0;
    config_h.retire_delay_max  = 0;
    if (sp_tracker_on) begin
      config_h.sp_tracker_on      = 1;
      backend.model.sp_tracker_on = 1;
      settings.sp_tracker_off     = 1'b0;
    end
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b0;
    configure(settings);
    stall_watch = 1;
    head        = symbols_h.get("loop_head");
    backend.mark_pc.push_back(head);
    start_and_finish();

    first       = -1;
    final_index = -1;
    heads       = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] != head) continue;
      heads++;
      if (first < 0 && heads >= 500) first = i;
      if (first >= 0 && final_index < 0 && backend.mark_cycle[i] >= backend.mark_cycle[first] + 20000) begin
        final_index = i;
      end
    end
    fill  = 0.0;
    slots = 0;
    if (first >= 0 && final_index > first) begin
      from_cycle = backend.mark_cycle[first];
      to_cycle   = backend.mark_cycle[final_index];
      slots      = backend.mark_slots[final_index] - backend.mark_slots[first];
      fill       = real'(slots) / real'(to_cycle - from_cycle);
      $display("result: %s fills %0.3f of 6 rename slots per cycle (target 5.6) over %0d cycles",
               config_h.test_name, fill, to_cycle - from_cycle);
      $display("result: measured uops %0d from the uop cache, %0d from the decoders, %0d from the ROM, %0d replayed",
               uops_from(SourceUopCache, from_cycle + 1, to_cycle), uops_from(SourceDecoder, from_cycle + 1, to_cycle),
               uops_from(SourceRom, from_cycle + 1, to_cycle), uops_from(SourceLoop, from_cycle + 1, to_cycle));
      expect_true(uops_from(SourceLoop, from_cycle + 1, to_cycle) == 0, "no measured uop replayed");
    end
    expect_true(final_index > first && first >= 0, "measurement window of 20,000 cycles reached");
    expect_true(fill >= 5.6, "hot loop fills at least 5.6 of 6 rename slots per cycle");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // FTQ order
  // --------------------------------------------------------------------------

  // Restarts of a loop whose branch ends its entry at parcel 14 ahead of a
  // mul in parcel 15. The back end resolves one cycle after delivery and
  // retires at once, or with slow set after 4 to 12 cycles and retires
  // late. With legacy set the uop cache and loop buffer are off.
  task automatic test_ftq_tail(bit slow, bit legacy);
    longint unsigned branch;
    branch = symbols_h.get("loop_branch");
    if (slow) begin
      config_h.resolve_delay_min = 4;
      config_h.resolve_delay_max = 12;
    end else begin
      config_h.resolve_delay_min = 1;
      config_h.resolve_delay_max = 1;
      config_h.retire_delay_min  = 0;
      config_h.retire_delay_max  = 0;
    end
    settings.uop_cache_off   = legacy;
    settings.loop_buffer_off = legacy;
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    backend.mark_pc.push_back(symbols_h.get("straddle_mul"));
    start_and_finish();
    $display("result: %0d passes, %0d loop-branch mispredicts, %0d uops from the uop cache, %0d replayed, %0d FTQ order checks",
             marks_of(symbols_h.get("straddle_mul")), backend.mispredicts_of(branch), event_counters.uops_uop_cache,
             event_counters.uops_loop, backend.ftq_order_checks);
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // The line of a straddling jump target's first half invalidated 0 to 12
  // cycles after each delivery of the jump, three passes at each spacing
  task automatic test_straddle_inval_retire();
    longint unsigned jump;
    longint unsigned target_line;
    int unsigned     handled;
    int unsigned     spacing;
    longint unsigned due[$];
    jump        = symbols_h.get("jump_site");
    target_line = symbols_h.get("target") & ~64'(LineBytes - 1);
    settings.uop_cache_off = 1'b1;
    configure(settings);
    backend.check_ftq_order = 1;
    backend.mark_pc.push_back(jump);
    backend.enabled = 1;
    handled = 0;
    // Each delivery gets its own invalidation, counted from its own cycle,
    // so that deliveries closer than the spacing are not skipped
    while (!backend.done) begin
      while (marks_of(jump) > handled) begin
        spacing = (handled / 3) % 13;
        handled++;
        due.push_back(cycle + spacing);
      end
      for (int k = due.size() - 1; k >= 0; k--) begin
        if (due[k] <= cycle) begin
          inval.push(target_line);
          due.delete(k);
        end
      end
      @(posedge clk);
    end
    $display("result: %0d invalidations of line %h, %0d accepted", handled, target_line, inval_accepted.size());
    expect_true(handled >= 39, "three passes at each spacing from 0 to 12 cycles");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Restarts at the head of a loop whose branch ends its entry at parcel 14
  // ahead of a mul in parcel 15, uop cache on and loop buffer off. The uop
  // cache can hold the loop's window run to parcel 15 with a carry-out,
  // while a restart target's end becomes final at the branch only after its
  // request. A loop pass that follows a taken loop branch from the uop cache
  // must come from the uop cache as well, because the entry of that branch
  // leaves no carry-out.
  task automatic test_uc_tail_carry();
    longint unsigned head;
    longint unsigned branch;
    longint unsigned entry_branch;
    int unsigned     followers;
    int unsigned     legacy_followers;
    head                       = symbols_h.get("loop_head");
    branch                     = symbols_h.get("loop_branch");
    entry_branch               = symbols_h.get("entry_branch");
    config_h.resolve_delay_min = 1;
    config_h.resolve_delay_max = 1;
    config_h.retire_delay_min  = 0;
    config_h.retire_delay_max  = 0;
    settings.uop_cache_off     = 1'b0;
    settings.loop_buffer_off   = 1'b1;
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    backend.mark_pc.push_back(head);
    backend.mark_pc.push_back(branch);
    start_and_finish();

    // Loop heads right after a correctly predicted taken loop branch that
    // came from the uop cache
    followers        = 0;
    legacy_followers = 0;
    for (int m = 1; m < backend.mark_hit_pc.size(); m++) begin
      if ((backend.mark_hit_pc[m-1] == branch) && backend.mark_pred_taken[m-1] &&
          (backend.mark_hit_pc[m] == head) && (backend.mark_count[m] == backend.mark_count[m-1] + 1) &&
          source_near(SourceUopCache, backend.mark_cycle[m-1]) &&
          !source_near(SourceDecoder, backend.mark_cycle[m-1])) begin
        followers++;
        if (source_near(SourceDecoder, backend.mark_cycle[m])) legacy_followers++;
      end
    end
    $display("result: %0d loop heads, %0d entry-branch and %0d loop-branch mispredicts, %0d uops from the uop cache, %0d FTQ order checks",
             marks_of(head), backend.mispredicts_of(entry_branch), backend.mispredicts_of(branch),
             event_counters.uops_uop_cache, backend.ftq_order_checks);
    $display("result: %0d loop heads after a taken loop branch from the uop cache, %0d of them from the decoders",
             followers, legacy_followers);
    expect_true(backend.mispredicts_of(entry_branch) > 0, "restarts at the loop head");
    expect_true(followers > 0, "loop heads after a taken loop branch from the uop cache");
    expect_true(legacy_followers == 0, "every such loop head came from the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Passes entered by a jump to the head of a loop whose branch ends its
  // entry at parcel 14 ahead of a mul in parcel 15, uop cache and loop buffer
  // on. The back end resolves one cycle after delivery and retires at once.
  // A restart at the head after a loop-branch mispredict can hit a cached way
  // that ran to parcel 15 with a carry-out, while the entry's final end
  // comes to lie at the branch only after the request.
  task automatic test_uc_tail_restart();
    longint unsigned branch;
    branch                     = symbols_h.get("loop_branch");
    config_h.resolve_delay_min = 1;
    config_h.resolve_delay_max = 1;
    config_h.retire_delay_min  = 0;
    config_h.retire_delay_max  = 0;
    settings.uop_cache_off     = 1'b0;
    settings.loop_buffer_off   = 1'b0;
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    carried_watch           = 1;
    backend.mark_pc.push_back(symbols_h.get("straddle_mul"));
    start_and_finish();
    $display("result: %0d passes, %0d loop-branch mispredicts, %0d uops from the uop cache, %0d replayed, %0d from the decoders, %0d FTQ order checks",
             marks_of(symbols_h.get("straddle_mul")), backend.mispredicts_of(branch), event_counters.uops_uop_cache,
             event_counters.uops_loop, event_counters.uops_decoder, backend.ftq_order_checks);
    $display("result: %0d carried fetches, %0d of them past their entry's end", carried_fetches, carried_past_end);
    expect_true(backend.mispredicts_of(branch) > 0, "loop-branch mispredicts");
    expect_true(carried_past_end == 0, "every carried fetch reads the last parcel of its entry");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Random-shape stress
  // --------------------------------------------------------------------------

  // Resolve delays of a run, drawn from the seed
  function automatic void shape_resolve_delays(int unsigned longest);
    config_h.resolve_delay_min = config_h.pick(StreamTest, 0, 2);
    config_h.resolve_delay_max = config_h.resolve_delay_min + config_h.pick(StreamTest, 1, longest);
  endfunction

  // Loops of the random-shape programs whose branches end at parcels 13
  // and 14 ahead of 32-bit and 16-bit instructions at parcel 15, with
  // heads and runs of 32-bit instructions that straddle window ends
  task automatic test_shape_stress(bit uop_cache_on, bit loop_buffer_on, int unsigned ready_percent,
                                   int unsigned wrong_path_percent);
    shape_resolve_delays(16);
    config_h.rename_ready_percent = ready_percent;
    backend.wrong_path_percent    = wrong_path_percent;
    settings.uop_cache_off        = !uop_cache_on;
    settings.loop_buffer_off      = !loop_buffer_on;
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    // The programs of two address spaces run their passes at a virtual
    // address that their symbols do not give
    if (symbols_h.has("pass_head")) backend.mark_pc.push_back(symbols_h.get("pass_head"));
    start_and_finish();
    $display("result: resolve delays %0d to %0d cycles, rename ready %0d percent, %0d passes, %0d mispredicts, %0d wrong-path resolutions",
             config_h.resolve_delay_min, config_h.resolve_delay_max, ready_percent,
             symbols_h.has("pass_head") ? marks_of(symbols_h.get("pass_head")) : 0, backend.resolutions_sent,
             backend.wrong_path_sent);
    $display("result: uops %0d from the uop cache, %0d replayed, %0d from the decoders, %0d FTQ order checks",
             event_counters.uops_uop_cache, event_counters.uops_loop, event_counters.uops_decoder,
             backend.ftq_order_checks);
    if (uop_cache_on) expect_true(event_counters.uops_uop_cache > 0, "the uop cache delivered uops to rename");
    expect_true(backend.resolutions_sent >= 100, "at least 100 mispredicts");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run_loop_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "uc_straddle_head":  test_straddle_hot_check();
      "hot_straddle_50",
      "hot_random_12",
      "hot_random_14",
      "hot_random_20",
      "hot_random_24",
      "hot_random_27",
      "hot_random_32",
      "hot_random_36",
      "hot_random_40":     test_straddle_fill(SourceUopCache, 0);
      "hot_random_lb_27",
      "hot_random_lb_32",
      "hot_lb_wrap_carry": test_straddle_fill(SourceLoop, 1);
      "hot_lb_half_25",
      "hot_lb_half_33",
      "hot_lb_half_40":    test_straddle_fill(SourceUopCache, 1);
      "lb_carry_run":      test_lb_carry_run();
      "hot_lb_long_105",
      "hot_lb_long_90",
      "hot_lb_csr":        test_refused_loop_fill(0);
      "hot_lb_sp_delta":   test_refused_loop_fill(1);
      "lb_exit_vset":      test_lb_exit_vset();
      "straddle_inval_retire": test_straddle_inval_retire();
      "ftq_tail_alias":    test_ftq_tail(0, 1);
      "ftq_tail_alias_slow": test_ftq_tail(1, 1);
      "uc_tail_carry":     test_uc_tail_carry();
      "shape_uop_cache":   test_shape_stress(1, 0, 100, 0);
      "shape_loop_buffer": test_shape_stress(1, 1, 100, 0);
      "shape_legacy":      test_shape_stress(0, 0, 100, 0);
      "shape_legacy_lb":   test_shape_stress(0, 1, 100, 0);
      "shape_backpressure": test_shape_stress(1, 0, 60, 30);
      "shape_backpressure_lb": test_shape_stress(1, 1, 70, 30);
      "shape_wrong_path":  test_shape_stress(1, 0, 100, 50);
      "shape_rewrite":     test_shape_stress(1, 0, 100, 0);
      "shape_rewrite_lb":  test_shape_stress(1, 1, 100, 0);
      "shape_rewrite_legacy": test_shape_stress(0, 0, 100, 0);
      "shape_rewrite_backpressure": test_shape_stress(1, 0, 60, 30);
      "shape_rewrite_inside": test_shape_stress(1, 0, 100, 0);
      "shape_rewrite_inside_legacy": test_shape_stress(0, 0, 100, 0);
      "shape_asid":        test_shape_stress(1, 0, 100, 0);
      "shape_asid_legacy": test_shape_stress(0, 0, 100, 0);
      "shape_tail":        test_shape_stress(1, 0, 100, 0);
      "shape_tail_lb":     test_shape_stress(1, 1, 100, 0);
      "shape_tail_legacy": test_shape_stress(0, 0, 100, 0);
      "shape_tail_backpressure": test_shape_stress(1, 0, 60, 30);
      "uc_tail_restart":   test_uc_tail_restart();
      default: begin
        if (name.len() == 11 && name.substr(0, 9) == "ftq_tail_h") test_ftq_tail(0, 0);
        else if (name.len() == 16 && name.substr(0, 14) == "ftq_tail_slow_h") test_ftq_tail(1, 0);
        else if (name.len() == 18 && name.substr(0, 16) == "ftq_tail_legacy_h") test_ftq_tail(0, 1);
        else found = 1'b0;
      end
    endcase
  endtask
