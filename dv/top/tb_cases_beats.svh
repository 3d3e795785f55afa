// ============================================================================
// tb_cases_beats.svh
// Top-level cases of restarts inside runs of R beats
// ============================================================================

  // --------------------------------------------------------------------------
  // Beat runs
  // --------------------------------------------------------------------------

  // Cycles in which the L2 offered a beat, whether or not RREADY took it, in
  // back-end cycles as the port monitor counts them
  bit offered_at[longint unsigned];

  always @(negedge clk) begin
    if (rst_n && axi_r_valid) offered_at[backend.cycle + 1] = 1;
  end

  // A beat offered in every cycle from first to last
  function automatic bit beats_every_cycle(longint unsigned first, longint unsigned last);
    for (longint unsigned at = first; at <= last; at++) begin
      if (!offered_at.exists(at)) return 0;
    end
    return 1;
  endfunction

  // Restart figures summed over the rounds of a case
  int unsigned beat_run_present;
  int unsigned beat_run_present_worst;
  int unsigned beat_run_present_over;
  int unsigned beat_run_any_over;
  int unsigned beat_run_missing;
  int unsigned beat_run_missing_over;
  int unsigned beat_run_left_out;
  int unsigned beat_run_inside;
  int unsigned beat_run_inside_worst;

  // Restarts of the current round. A present target must reach rename by
  // cycle 9 unless an invalidation came in cycle -1 or 0, and by cycle 12
  // in every case. A missing one must reach it by 12 + L + 5.
  function automatic void beat_run_measure();
    foreach (backend.latency[i]) begin
      longint unsigned at;
      longint unsigned line;
      int unsigned     value;
      value = backend.latency[i];
      at    = backend.latency_cycle[i] - value;
      line  = backend.latency_target[i] >> LineLsb;
      if (at < backend.reset_release_cycle || line_inval_between(line, at, backend.latency_cycle[i])) begin
        beat_run_left_out++;
        continue;
      end
      if (!line_present(line, at)) begin
        int wait_cycles;
        beat_run_missing++;
        wait_cycles = fill_wait(line, at);
        if (wait_cycles < 0 || value > 12 + 5 + wait_cycles) begin
          beat_run_missing_over++;
          $display("result: restart in cycle %0d to %h, line missing: %0d cycles, fill %0d cycles (bound 12 + L + 5)",
                   at, backend.latency_target[i], value, wait_cycles);
        end
        continue;
      end
      if (value > 12) beat_run_any_over++;
      if (inval_near(at, 1, 0)) begin
        if (value > 12) begin
          $display("result: restart in cycle %0d to %h, line present, invalidation near: %0d cycles (limit 12)", at,
                   backend.latency_target[i], value);
        end
        continue;
      end
      beat_run_present++;
      if (value > beat_run_present_worst) beat_run_present_worst = value;
      if (beats_every_cycle(at, at + 2)) begin
        beat_run_inside++;
        if (value > beat_run_inside_worst) beat_run_inside_worst = value;
      end
      if (value > 9) begin
        beat_run_present_over++;
        $display("result: restart in cycle %0d to %h, line present, beats offered in cycles 0 to 2: %0d: %0d cycles (limit 9)",
                 at, backend.latency_target[i], beats_every_cycle(at, at + 2), value);
      end
    end
  endfunction

  // A reset empties the I-cache, so the line records start again
  function automatic void beat_run_forget_lines();
    line_event_cycle.delete();
    line_event_fill.delete();
    line_inval_at.delete();
    fill_cycles.delete();
    fill_lines.delete();
    fill_ar_cycles.delete();
    fill_killed.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // A loop whose branch is learned from cold after every reset, while the
  // lines that fetch reads ahead past the loop return beats back to back.
  // The L2 answers every read after the same latency, with the two beats of
  // a burst in consecutive cycles, so restarts by the loop branch and its
  // wrong path fall inside runs of beats. Each round runs the program from
  // reset for 400 cycles at an L2 latency of 3 to 14 cycles, and the last
  // runs it to the end.
  task automatic test_restart_beat_run();
    localparam int unsigned Rounds = 24;
    longint unsigned delivered_before;
    beat_run_present       = 0;
    beat_run_present_worst = 0;
    beat_run_present_over  = 0;
    beat_run_any_over      = 0;
    beat_run_missing       = 0;
    beat_run_missing_over  = 0;
    beat_run_left_out      = 0;
    beat_run_inside        = 0;
    beat_run_inside_worst  = 0;
    settings.uop_cache_off       = 1'b1;
    settings.loop_buffer_off     = 1'b1;
    config_h.l2_interleave       = 0;
    config_h.l2_ar_ready_percent = 100;
    config_h.resolve_delay_min   = 2;
    config_h.resolve_delay_max   = 5;
    backend.wrong_path_percent   = 50;
    for (int round = 0; round < Rounds; round++) begin
      config_h.l2_latency_min = 3 + round % 12;
      config_h.l2_latency_max = 3 + round % 12;
      configure(settings);
      delivered_before = backend.instructions;
      backend.enabled  = 1;
      if (round < Rounds - 1) begin
        repeat (400) @(posedge clk);
      end else begin
        wait_done();
      end
      beat_run_measure();
      if (round < Rounds - 1) begin
        backend.enabled = 0;
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        beat_run_forget_lines();
        backend.restart();
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);
      end
    end

    $display("result: %0d rounds, %0d beats, %0d cycles with a beat held on the R channel", Rounds,
             beat_cycles.size(), l2.r_stall_cycles);
    $display("result: %0d restarts to present lines, worst %0d cycles, %0d over 9, %0d over 12 counting those with an invalidation near",
             beat_run_present, beat_run_present_worst, beat_run_present_over, beat_run_any_over);
    $display("result: %0d of them with a beat offered in each of cycles 0 to 2, worst %0d cycles",
             beat_run_inside, beat_run_inside_worst);
    $display("result: %0d restarts to missing lines, %0d over 12 + L + 5; %0d left out", beat_run_missing,
             beat_run_missing_over, beat_run_left_out);
    expect_true(beat_run_present >= 100, "at least 100 restarts to present lines measured");
    expect_true(beat_run_inside >= 10, "at least 10 restarts to present lines met a beat in each of cycles 0 to 2");
    expect_true(beat_run_present_over == 0, "every restart to a present line reaches rename within 9 cycles");
    expect_true(beat_run_any_over == 0, "every restart to a present line reaches rename within 12 cycles");
    expect_true(beat_run_missing_over == 0, "every restart to a missing line reaches rename within 12 + L + 5 cycles");
    expect_true(backend.instructions - delivered_before == trace_h.records.size(),
                "every record delivered in the last round");
  endtask

  task automatic run_beats_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "restart_beat_run": test_restart_beat_run();
      default: found = 1'b0;
    endcase
  endtask
