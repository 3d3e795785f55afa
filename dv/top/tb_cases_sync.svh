// ============================================================================
// tb_cases_sync.svh
// Top-level cases of sync uops ahead of multi-uop instructions
// ============================================================================

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Fusion and the stack tracker on, the uop cache and loop buffer as given
  task automatic sync_configure(bit uop_cache_on, bit loop_buffer_on);
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    settings.fusion_off         = 1'b0;
    settings.sp_tracker_off     = 1'b0;
    settings.uop_cache_off      = !uop_cache_on;
    settings.loop_buffer_off    = !loop_buffer_on;
    configure(settings);
  endtask

  // The instruction at pc is a ROM sequence or a vector crack that names sp
  function automatic bit sp_sequence_at(longint unsigned pc);
    logic [31:0]   encoding;
    flu_pkg::uop_t decoded;
    bit            names_sp;
    encoding = {16'h0, backend.parcel(pc)};
    if (encoding[1:0] == 2'b11) encoding[31:16] = backend.parcel(pc + 2);
    decoded  = flu_ref_model_pkg::flu_ref_model::decode(encoding, pc);
    names_sp = flu_ref_model_pkg::flu_ref_model::is_sp(decoded.dst);
    foreach (decoded.src[k]) if (flu_ref_model_pkg::flu_ref_model::is_sp(decoded.src[k])) names_sp = 1;
    if (!names_sp) return 0;
    return (decoded.cls == CLS_SYSTEM && decoded.op != OP_FENCE) || decoded.cls == CLS_VALU ||
           decoded.cls == CLS_VMEM;
  endfunction

  // Back-end restarts whose target is such an instruction, by kind
  function automatic void sync_restarts(output int unsigned mispredicts, output int unsigned traps);
    mispredicts = 0;
    traps       = 0;
    foreach (backend.latency_target[i]) begin
      if (!sp_sequence_at(backend.latency_target[i])) continue;
      if (backend.latency_trap[i]) traps++;
      else mispredicts++;
    end
  endfunction

  function automatic void sync_report(output int unsigned mispredicts, output int unsigned traps);
    sync_restarts(mispredicts, traps);
    $display("result: %0d sync uops; ROM sequences naming sp %0d with a sync, %0d without; vector cracks naming sp %0d with a sync, %0d without",
             backend.sync_uops, backend.sp_rom_synced, backend.sp_rom_plain, backend.sp_vec_synced,
             backend.sp_vec_plain);
    $display("result: restarts to such instructions: %0d mispredicts, %0d trap-and-redirects; %0d uops checked for order, %0d order errors",
             mispredicts, traps, backend.order_checks, backend.order_errors);
    expect_true(backend.order_errors == 0, "uops of each instruction consecutive at rename, syncs between instructions");
    expect_true(backend.sp_delta_checks > 0, "stack delta of every uop compared with the model");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // csrw mscratch, sp at a jump target behind addi sp, sp, -32, every pass
  task automatic test_sync_csr_jump();
    int unsigned mispredicts;
    int unsigned traps;
    sync_configure(0, 0);
    start_and_finish();
    sync_report(mispredicts, traps);
    expect_true(backend.sp_rom_synced == 24, "a sync uop ahead of each of the 24 csrw");
  endtask

  // Every multi-uop instruction that names sp, in a scalar run, at jump and
  // taken-branch targets at and inside a window, with a delta and without,
  // and the handler's swap of sp at the trap vector of each ecall
  task automatic test_sync_sites(bit uop_cache_on, bit loop_buffer_on, int unsigned flush);
    int unsigned mispredicts;
    int unsigned traps;
    sync_configure(uop_cache_on, loop_buffer_on);
    backend.flush_percent = flush;
    if (flush != 0) begin
      config_h.resolve_delay_min = 0;
      config_h.resolve_delay_max = 6;
    end
    start_and_finish();
    sync_report(mispredicts, traps);
    $display("result: %0d uops from the uop cache, %0d replayed, %0d flushes of correct predictions",
             event_counters.uops_uop_cache, event_counters.uops_loop, backend.flushes_sent);
    expect_true(backend.sp_rom_synced >= 3 * 5 * 11, "a sync uop ahead of every CSR access with a delta");
    expect_true(backend.sp_rom_plain >= 3 * 5 * 11, "no sync uop ahead of a CSR access without a delta");
    expect_true(backend.sp_vec_synced >= 3 * 5 * 5, "a sync uop ahead of every vector access with a delta");
    expect_true(backend.sp_vec_plain >= 3 * 5 * 5, "no sync uop ahead of a vector access without a delta");
    expect_true(traps >= 3 * 10, "trap-and-redirects to the swap of sp at the trap vector");
    if (flush != 0) expect_true(mispredicts >= 3 * 2 * 2 * 16, "mispredict restarts at each branch site");
    if (loop_buffer_on) expect_true(event_counters.uops_loop > 0, "the loop buffer replayed vector accesses of sp");
  endtask

  // Traps taken by the back end behind an adjustment, so that the handler's
  // swap of sp heads the trap vector's group with a delta of -32
  task automatic test_sync_trap();
    int unsigned mispredicts;
    int unsigned traps;
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit   = 3;
    backend.trap_handler_pc = symbols_h.get("trap_vector");
    sync_configure(0, 0);
    start_and_finish();
    sync_report(mispredicts, traps);
    expect_true(backend.traps_injected == 3, "three traps taken at the load behind the adjustment");
    expect_true(backend.handler_records == 3 * 10, "the handler ran in full after every trap");
  endtask

  // Random sites, frames, vector lengths and branch directions with every
  // unit on, rename ready 70% of cycles, resolutions 0 to 8 cycles late and
  // a fifth of the correctly predicted branches flushed
  task automatic test_sync_random();
    int unsigned mispredicts;
    int unsigned traps;
    config_h.rename_ready_percent = 70;
    config_h.resolve_delay_min    = 0;
    config_h.resolve_delay_max    = 8;
    backend.flush_percent         = 20;
    sync_configure(1, 1);
    start_and_finish();
    sync_report(mispredicts, traps);
    $display("result: %0d uops from the uop cache, %0d replayed, %0d flushes of correct predictions",
             event_counters.uops_uop_cache, event_counters.uops_loop, backend.flushes_sent);
    expect_true(backend.sp_rom_synced > 0 && backend.sp_rom_plain > 0, "CSR accesses of sp with and without a sync");
    expect_true(backend.sp_vec_synced > 0 && backend.sp_vec_plain > 0, "vector accesses of sp with and without a sync");
    expect_true(mispredicts > 0 && traps > 0, "restarts and trap-and-redirects to such instructions");
  endtask

  task automatic run_sync_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "sync_csr_jump":    test_sync_csr_jump();
      "sync_sp_sites":    test_sync_sites(0, 0, 0);
      "sync_sp_sites_lb": test_sync_sites(1, 1, 0);
      "sync_sp_restart":  test_sync_sites(0, 0, 100);
      "sync_sp_trap":     test_sync_trap();
      "sync_sp_random":   test_sync_random();
      default: found = 1'b0;
    endcase
  endtask
