// ============================================================================
// tb_cases_stack.svh
// Top-level cases of the stack-pointer tracker
// ============================================================================

  // --------------------------------------------------------------------------
  // Rename order of an instruction that reads sp
  // --------------------------------------------------------------------------

  // Every uop at the port whose pc is watched_pc, in the order of the port.
  // A sync uop must come right before the first uop of the instruction it
  // precedes, and the uops of that instruction must follow one another.
  longint unsigned watched_pc;
  bit              stack_watch;
  int unsigned     stack_syncs;
  int unsigned     stack_instructions;
  int unsigned     stack_order_errors;
  int              stack_first_sync_imm;
  bit              stack_first_seen;
  bit              stack_sync_open;
  int              stack_next_idx;
  int              stack_count;

  initial begin
    stack_watch = 0;
  end

  function automatic void stack_order_error(string what);
    stack_order_errors++;
    if (stack_order_errors <= 10) $error("cycle %0d: %s", backend.cycle + 1, what);
  endfunction

  function automatic void stack_watch_uop(rename_uop_t r);
    bit sync;
    sync = (r.uop.cls == CLS_ALU) && (r.uop.op == OP_SP_SYNC);

    // Inside the instruction only its next uop may come
    if (stack_next_idx != 0) begin
      if (sync || (r.pc != watched_pc) || (int'(r.uop.crack_idx) != stack_next_idx)) begin
        stack_order_error($sformatf("uop at pc %h (op %0d, crack_idx %0d) inside the instruction at %h",
                                    r.pc, r.uop.op, r.uop.crack_idx, watched_pc));
        stack_next_idx = 0;
      end else begin
        stack_next_idx = r.uop.last ? 0 : stack_next_idx + 1;
        return;
      end
    end

    // A sync uop of the watched instruction opens it
    if (stack_sync_open && (sync || (r.pc != watched_pc) || (r.uop.crack_idx != '0))) begin
      stack_order_error($sformatf("sync uop for %h followed by op %0d at pc %h", watched_pc, r.uop.op, r.pc));
    end
    stack_sync_open = 0;
    if (r.pc != watched_pc) return;
    if (sync) begin
      stack_syncs++;
      stack_sync_open = 1;
      if (!stack_first_seen) stack_first_sync_imm = int'($signed(r.uop.imm));
      return;
    end

    // First uop of the instruction
    if (r.uop.crack_idx != '0) begin
      stack_order_error($sformatf("instruction at %h starts at crack_idx %0d", watched_pc, r.uop.crack_idx));
      return;
    end
    if (!stack_first_seen && (stack_syncs == 0)) begin
      stack_order_error($sformatf("first delivery of %h without a sync uop ahead of it", watched_pc));
    end
    stack_first_seen = 1;
    stack_instructions++;
    stack_count = int'(r.uop.crack_cnt);
    if ((r.uop.cls != CLS_SYSTEM) || (r.uop.op != OP_DRAIN) || (r.uop.crack_cnt != 5'd2) || r.uop.last) begin
      stack_order_error($sformatf("first uop of %h: op %0d crack_cnt %0d last %0d, expected OP_DRAIN of 2",
                                  watched_pc, r.uop.op, r.uop.crack_cnt, r.uop.last));
    end
    stack_next_idx = r.uop.last ? 0 : 1;
  endfunction

  always @(negedge clk) begin
    if (stack_watch && rst_n && rename_ready && (rename_valid != '0)) begin
      for (int slot = 0; slot < RenameWidth; slot++) begin
        if (rename_valid[slot]) stack_watch_uop(rename_uop[slot]);
      end
    end
  end

  // The csrw of sp at csr_site heads its decode group after a jump, with a
  // stack delta of -32 on its first pass and 0 on the later ones
  // (doc/sp_tracker.rst, section 2, and doc/interface.rst, sections 4.2 and
  // 4.6). Expected at rename: the sync uop with imm -32, then OP_DRAIN and
  // OP_CSRRW back to back, and no sync on the later passes.
  task automatic test_sp_csr_head();
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    settings.fusion_off         = 1'b0;
    settings.sp_tracker_off     = 1'b0;
    settings.uop_cache_off      = !uop_cache_variant;
    configure(settings);
    watched_pc           = symbols_h.get("csr_site");
    stack_syncs          = 0;
    stack_instructions   = 0;
    stack_order_errors   = 0;
    stack_first_sync_imm = 0;
    stack_first_seen     = 0;
    stack_sync_open      = 0;
    stack_next_idx       = 0;
    stack_watch          = 1;
    start_and_finish();
    stack_watch = 0;
    $display("result: %0d deliveries of the csrw at %h, %0d sync uops ahead of it, first sync imm %0d",
             stack_instructions, watched_pc, stack_syncs, stack_first_sync_imm);
    expect_true(stack_order_errors == 0,
                $sformatf("every sync uop right before OP_DRAIN and the uops of the csrw back to back (%0d errors)",
                          stack_order_errors));
    expect_true(stack_instructions >= 100, $sformatf("%0d deliveries of the csrw", stack_instructions));
    expect_true(stack_syncs == 1 && stack_first_sync_imm == -32,
                "one sync uop with imm -32, ahead of the first pass");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  task automatic run_stack_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "sp_csr_head": test_sp_csr_head();
      default:       found = 1'b0;
    endcase
  endtask
