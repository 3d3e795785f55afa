// ============================================================================
// tb_cases_long.svh
// Top-level cases of long hot loops
// ============================================================================

  // --------------------------------------------------------------------------
  // Rename groups by cycle
  // --------------------------------------------------------------------------

  // Values seen at a falling edge transfer at the next rising edge, which is
  // back-end cycle backend.cycle + 1
  bit              group_watch = 0;
  int unsigned     group_size  [longint unsigned];
  longint unsigned group_first [longint unsigned];
  longint unsigned group_last  [longint unsigned];
  bit              group_taken [longint unsigned];

  always @(negedge clk) begin
    if (group_watch && rst_n && rename_ready && !$isunknown(rename_valid) && rename_valid != '0) begin
      int unsigned size;
      size = $countones(rename_valid);
      group_size[backend.cycle + 1]  = size;
      group_first[backend.cycle + 1] = rename_uop[0].pc;
      group_last[backend.cycle + 1]  = rename_uop[size-1].pc;
      group_taken[backend.cycle + 1] = rename_uop[size-1].pred_taken;
    end
  end

  // Rename groups from one delivery of a marked PC to its next, for the
  // report of a failing pass
  function automatic void print_pass(longint unsigned pc, int start);
    longint unsigned begin_cycle;
    longint unsigned end_cycle;
    longint unsigned slots;
    begin_cycle = backend.mark_cycle[start];
    end_cycle   = begin_cycle;
    slots       = 0;
    for (int i = start + 1; i < backend.mark_hit_pc.size(); i++) begin
      if (backend.mark_hit_pc[i] == pc) begin
        end_cycle = backend.mark_cycle[i];
        slots     = backend.mark_slots[i] - backend.mark_slots[start];
        break;
      end
    end
    $display("pass: cycles %0d to %0d, %0d uops in %0d cycles", begin_cycle, end_cycle, slots,
             end_cycle - begin_cycle);
    for (longint unsigned at = begin_cycle; at < end_cycle; at++) begin
      if (group_size.exists(at)) begin
        $display("pass: cycle %0d, %0d uops, pc %h to %h%s", at, group_size[at], group_first[at], group_last[at],
                 group_taken[at] ? ", last predicted taken" : "");
      end else begin
        $display("pass: cycle %0d, no uop", at);
      end
    end
  endfunction

  // Cycles of the passes of a marked PC between two of its deliveries, as
  // counts by length
  function automatic void print_pass_lengths(longint unsigned pc, int start, int stop);
    int unsigned     lengths [longint unsigned];
    longint unsigned previous;
    bit              seen;
    seen = 0;
    for (int i = start; i <= stop; i++) begin
      if (backend.mark_hit_pc[i] != pc) continue;
      if (seen) begin
        if (lengths.exists(backend.mark_cycle[i] - previous)) lengths[backend.mark_cycle[i] - previous]++;
        else lengths[backend.mark_cycle[i] - previous] = 1;
      end
      previous = backend.mark_cycle[i];
      seen     = 1;
    end
    foreach (lengths[length]) $display("result: %0d passes of %0d cycles", lengths[length], length);
  endfunction

  // --------------------------------------------------------------------------
  // Long hot loops
  // --------------------------------------------------------------------------

  // Rename slots filled over 20,000 cycles by a hot loop of blocks that each
  // end with a taken transfer, with every disable bit at its reset value 0
  // but the loop buffer's. Rename is always ready and the back end resolves,
  // retires and returns vtype at once. The measurement starts at the first
  // delivery of loop_head at least 8,000 cycles after its first, and no
  // earlier than its 50th. With held set, the uop cache and the loop buffer
  // must deliver at least 0.9 of the measured slots. It is left clear for
  // bodies with a CSR read or a vsetvl, whose entries are never cached.
  task automatic test_long_loop(bit loop_buffer_on, bit held);
    longint unsigned head;
    int              first;
    int              final_index;
    int              heads;
    longint unsigned slots;
    longint unsigned cycles;
    real             fill;
    real             cached;
    real             replayed;
    real             decoded;
    real             rom;

    config_h.resolve_delay_min  = 0;
    config_h.resolve_delay_max  = 0;
    config_h.retire_delay_min   = 0;
    config_h.retire_delay_max   = 0;
    config_h.vtype_delay_min    = 0;
    config_h.vtype_delay_max    = 0;
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    settings                    = '0;
    settings.loop_buffer_off    = !loop_buffer_on;
    configure(settings);
    backend.check_ftq_order = 1;
    stall_watch             = 1;
    group_watch             = 1;
    head                    = symbols_h.get("loop_head");
    backend.mark_pc.push_back(head);
    start_and_finish();

    first       = -1;
    final_index = -1;
    heads       = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] != head) continue;
      heads++;
      if (first < 0 && heads >= 50 && backend.mark_cycle[i] >= backend.mark_cycle[0] + 8000) first = i;
      if (first >= 0 && final_index < 0 && backend.mark_cycle[i] >= backend.mark_cycle[first] + 20000) begin
        final_index = i;
      end
    end

    fill     = 0.0;
    cached   = 0.0;
    replayed = 0.0;
    decoded  = 0.0;
    rom      = 0.0;
    cycles   = 0;
    if (first >= 0 && final_index > first) begin
      slots    = backend.mark_slots[final_index] - backend.mark_slots[first];
      cycles   = backend.mark_cycle[final_index] - backend.mark_cycle[first];
      fill     = real'(slots) / real'(cycles);
      cached   = real'(uops_from(SourceUopCache, backend.mark_cycle[first] + 1, backend.mark_cycle[final_index])) /
                 real'(slots);
      replayed = real'(uops_from(SourceLoop, backend.mark_cycle[first] + 1, backend.mark_cycle[final_index])) /
                 real'(slots);
      decoded  = real'(uops_from(SourceDecoder, backend.mark_cycle[first] + 1, backend.mark_cycle[final_index])) /
                 real'(slots);
      rom      = real'(uops_from(SourceRom, backend.mark_cycle[first] + 1, backend.mark_cycle[final_index])) /
                 real'(slots);
    end
    $display("result: %s fills %0.3f of 6 rename slots per cycle over %0d cycles (target 5.6), loop buffer %s",
             config_h.test_name, fill, cycles, loop_buffer_on ? "on" : "off");
    $display("result: shares of the measured slots: %0.3f uop cache, %0.3f loop buffer, %0.3f decoders, %0.3f ROM",
             cached, replayed, decoded, rom);
    $display("result: %0d passes, %0d mispredicts, %0d FTQ order checks", heads, backend.resolutions_sent,
             backend.ftq_order_checks);
    if (first >= 0 && final_index > first) begin
      print_pass_lengths(head, first, final_index);
      print_pass(head, first);
      for (int i = first + 1; i < final_index; i++) begin
        if (backend.mark_hit_pc[i] == head) begin
          print_pass(head, i);
          break;
        end
      end
    end
    expect_true(final_index > first && first >= 0, "measurement window of 20,000 cycles reached");
    if (held) begin
      expect_true(cached + replayed >= 0.9, $sformatf("the uop cache and the loop buffer delivered the loop (share %0.3f)",
                                                      cached + replayed));
    end
    expect_true(fill >= 5.6, "hot loop fills at least 5.6 of 6 rename slots per cycle");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run_long_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "hot_lb_long_73",
      "hot_lb_long_200",
      "hot_lb_stack",
      "hot_lb_nested":   test_long_loop(1, 1);
      "hot_lb_rom",
      "hot_lb_vsetvl":   test_long_loop(1, 0);
      "hot_long_200":    test_long_loop(0, 1);
      "hot_rom":         test_long_loop(0, 0);
      default:           found = 1'b0;
    endcase
  endtask
