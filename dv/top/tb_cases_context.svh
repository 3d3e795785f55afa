// ============================================================================
// tb_cases_context.svh
// Top-level cases of the context taken at a restart
// ============================================================================

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // Fetch runs past the ecall at the end of the only page of ASID 1 and
  // walks the next page, which ASID 1 leaves unmapped. The walk is slow, so
  // the trap and the mret into that page under ASID 2, which maps it, come
  // while it is in flight. The restart's fetch misses in the ITLB under
  // ASID 2 and must deliver the page's code from a walk of its own.
  task automatic test_walk_other_asid();
    localparam longint unsigned EntryB = 64'h4000_1000;
    int unsigned         met;
    int unsigned         entries;
    int unsigned         faults;
    bit                  watching;
    logic [VaWidth-13:0] walk_vpn;
    asid_t               walk_asid;
    config_h.walk_latency_min = 300;
    config_h.walk_latency_max = 300;
    configure(settings);
    met       = 0;
    entries   = 0;
    faults    = 0;
    watching  = 1;
    walk_vpn  = '0;
    walk_asid = '0;
    fork
      while (watching) begin
        @(posedge clk);
        if (rst_n && walk_req_valid && walk_req_ready) begin
          walk_vpn  = walk_req.vpn;
          walk_asid = walk_req.satp.asid;
        end
        if (rst_n && redirect_valid && redirect_ready && (redirect.kind == RDR_XRET) &&
            (redirect.target == EntryB)) begin
          entries++;
          if (walker.busy && (64'(walk_vpn) == (EntryB >> 12)) && (walk_asid == 16'd1)) met++;
          $display("result: mret into the page under ASID 2 in cycle %0d, ASID 1 walk of the page in flight %0d",
                   backend.cycle, met);
        end
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rst_n && rename_ready && rename_valid[slot] && (rename_uop[slot].uop.cls == CLS_FAULT) &&
              (rename_uop[slot].pc == EntryB)) begin
            faults++;
          end
        end
      end
    join_none
    start_and_finish();
    watching = 0;
    $display("result: %0d mret into the page under ASID 2, %0d of them with its ASID 1 walk in flight, %0d fault uops there",
             entries, met, faults);
    expect_true(entries == 1 && met == 1, "the mret transferred while the ASID 1 walk of its page was in flight");
    expect_true(faults == 0, "no fault uop for a page that ASID 2 maps");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  task automatic run_context_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "walk_other_asid": test_walk_other_asid();
      default: found = 1'b0;
    endcase
  endtask
