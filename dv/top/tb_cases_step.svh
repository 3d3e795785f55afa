// ============================================================================
// tb_cases_step.svh
// Top-level cases of debug single-step
// ============================================================================

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Every mechanism on, so that single-step alone keeps the uop cache, the
  // loop buffer and fusion out
  task automatic step_configure();
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    settings                    = '0;
    configure(settings);
  endtask

  function automatic void step_report();
    $display("result: %0d of %0d redirects with single_step, %0d mispredicts, %0d fused pairs, %0d fused under single_step",
             backend.stepped_redirects, backend.redirects_sent, backend.resolutions_sent, backend.fused_pairs,
             backend.stepped_fused);
    $display("result: single-step stretches %0d cycles: uop_cache_miss %0d, uop cache %0d, loop buffer %0d uops",
             event_counters.step_cycles, event_counters.step_uop_cache_miss, event_counters.step_uops_uop_cache,
             event_counters.step_uops_loop);
    $display("result: stretches with lookups on %0d cycles: uop_cache_miss %0d, uop cache %0d uops",
             event_counters.on_cycles, event_counters.on_uop_cache_miss, event_counters.on_uops_uop_cache);
    expect_true(event_counters.step_cycles > 0, "cycles counted under single-step");
    expect_true(event_counters.step_uop_cache_miss == 0, "no uop_cache_miss event under single-step");
    expect_true(event_counters.step_uops_uop_cache == 0, "no uop from the uop cache under single-step");
    expect_true(event_counters.step_uops_loop == 0, "no uop from the loop buffer under single-step");
    expect_true(backend.stepped_fused == 0, "no fused uop at rename under single-step");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // A hot loop with four fusion pairs, which hits the uop cache and locks
  // the loop buffer when run plainly, with single_step set on every
  // redirect from the first after reset. No lookup is made in the whole
  // run, so the totals are checked as well as the stretches.
  task automatic test_single_step_hot();
    longint unsigned head;
    step_configure();
    backend.single_step_percent = 100;
    head = symbols_h.get("loop_head");
    backend.mark_pc.push_back(head);
    start_and_finish();
    step_report();
    expect_true(backend.redirects_sent > 0 && backend.stepped_redirects == backend.redirects_sent,
                "every redirect carried single_step");
    expect_true(marks_of(head) >= 17000, $sformatf("the loop ran %0d passes", marks_of(head)));
    expect_true(event_counters.uops_uop_cache == 0, "no uop from the uop cache in the run");
    expect_true(event_counters.uops_loop == 0, "no uop from the loop buffer in the run");
    expect_true(event_counters.uop_cache_miss == 0, "no uop_cache_miss event in the run");
    expect_true(backend.fused_pairs == 0, "no fused uop at rename in the run");
  endtask

  // Mispredicts and ecalls with single_step drawn for each redirect. The
  // first redirect after reset is left clear, so the first stretch starts
  // on an empty uop cache with lookups on. Every FTQ entry delivered by the
  // legacy path while lookups are enabled is a uop_cache_miss, so that
  // stretch must count some, and the hot loop must hit in later plain
  // stretches.
  task automatic test_single_step_mixed();
    step_configure();
    backend.single_step_percent = 50;
    backend.step_cold_clear     = 1;
    config_h.resolve_delay_min  = 0;
    config_h.resolve_delay_max  = 6;
    start_and_finish();
    step_report();
    expect_true(backend.stepped_redirects >= 10, "at least ten redirects with single_step");
    expect_true(backend.redirects_sent >= backend.stepped_redirects + 10, "at least ten redirects without it");
    expect_true(backend.resolutions_sent > 0, "mispredicts inside the stretches");
    expect_true(event_counters.on_cycles > 0, "cycles counted with lookups on");
    expect_true(event_counters.on_uop_cache_miss > 0,
                "entries delivered by the legacy path with lookups on counted as uop_cache_miss");
    expect_true(event_counters.on_uops_uop_cache > 0, "the uop cache delivered outside single-step");
  endtask

  task automatic run_step_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "single_step_hot":   test_single_step_hot();
      "single_step_mixed": test_single_step_mixed();
      default: found = 1'b0;
    endcase
  endtask
