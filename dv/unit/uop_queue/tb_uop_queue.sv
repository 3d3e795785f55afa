// ============================================================================
// tb_uop_queue.sv
// Uop queue testbench with order and PC model
// ============================================================================

module tb_uop_queue;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int Phases = 8;
  localparam int PhaseCycles = 2500;
  localparam int Watchdog = Phases * PhaseCycles * 2 + 20000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  logic        [DeliverWidth-1:0] uq_valid;
  uq_uop_t                        uq             [DeliverWidth];
  logic                           uq_ready;
  logic                           flush_all;
  context_t                       context_value;
  cfg_t                           cfg;
  logic        [ RenameWidth-1:0] rename_valid;
  rename_uop_t                    rename_uop     [ RenameWidth];
  logic                           rename_ready;
  ftq_ptr_t                       info_ptr       [ RenameWidth];
  ftq_info_t                      info           [ RenameWidth];
  logic        [             3:0] uops_decoder;
  logic        [             3:0] uops_rom;
  logic        [             3:0] uops_uop_cache;
  logic        [             3:0] uops_loop;
  logic        [             2:0] empty_slots;

  flu_uop_queue u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .uq_valid_i          (uq_valid),
      .uq_i                (uq),
      .uq_ready_o          (uq_ready),
      .flush_all_i         (flush_all),
      .context_i           (context_value),
      .cfg_i               (cfg),
      .rename_valid_o      (rename_valid),
      .rename_uop_o        (rename_uop),
      .rename_ready_i      (rename_ready),
      .out_info_ptr_o      (info_ptr),
      .out_info_i          (info),
      .uops_decoder_o      (uops_decoder),
      .uops_rom_o          (uops_rom),
      .uops_uop_cache_o    (uops_uop_cache),
      .uops_loop_o         (uops_loop),
      .rename_empty_slots_o(empty_slots)
  );

  // --------------------------------------------------------------------------
  // FTQ model
  // --------------------------------------------------------------------------

  ftq_info_t ftq_table[FtqDepth];

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_info
    assign info[slot] = ftq_table[info_ptr[slot].idx];
  end

  function automatic void randomize_ftq();
    for (int entry = 0; entry < FtqDepth; entry++) begin
      ftq_table[entry].window     = window_addr_t'({$urandom(), $urandom()});
      ftq_table[entry].start      = offset_t'($urandom_range(0, Parcels - 1));
      ftq_table[entry].end_parcel = parcel_t'($urandom_range(0, Parcels - 1));
      ftq_table[entry].final_end  = 1'b1;
      ftq_table[entry].taken      = 1'($urandom_range(0, 1));
      ftq_table[entry].cf         = cf_type_e'($urandom_range(0, 6));
      ftq_table[entry].target     = vaddr_t'({$urandom(), $urandom()});
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference of the rename form
  // --------------------------------------------------------------------------

  typedef struct {
    uq_uop_t uop;
    int      accept_cycle;
  } entry_t;

  entry_t expected        [$];
  int     cycle;
  int     errors;
  int     written;
  int     delivered;
  int     flushed;
  int     latency_checked;
  logic   check_latency;

  function automatic logic [63:0] widen(logic [VaWidth-1:0] addr);
    if ((context_value.satp.mode == SATP_BARE) || (context_value.priv == PRIV_M)) begin
      return {16'b0, addr};
    end
    return {{16{addr[VaWidth-1]}}, addr};
  endfunction

  function automatic rename_uop_t reference(uq_uop_t u);
    rename_uop_t        r;
    ftq_info_t          e;
    logic        [47:0] base;
    int                 last_parcel;

    e             = ftq_table[u.ftq.idx];
    base          = {e.window, 5'b0};
    r             = '0;
    r.uop         = u.uop;
    r.ftq         = u.ftq;
    r.pc          = widen(base + 48'(2 * int'(u.uop.offset)));
    r.pred_target = widen(e.target);
    r.vstate      = u.vstate;
    r.sp_delta    = u.sp_delta;
    if (u.uop.fuse != FUSE_NONE) begin
      last_parcel = int'(u.uop.offset2) + int'(u.uop.len32_2);
    end else begin
      last_parcel = int'(u.uop.offset) + int'(u.uop.len32);
    end
    r.entry_end  = u.uop.last && !((u.uop.cls == CLS_ALU) && (u.uop.op == OP_SP_SYNC)) &&
                   ((last_parcel & (Parcels - 1)) == int'(e.end_parcel));
    r.pred_taken = r.entry_end && e.taken;
    return r;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  logic       event_due;
  logic [3:0] event_rom;
  logic [3:0] event_decoder;
  logic [2:0] event_empty;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (uq_ready !== 1'b0) begin
        fail("queue ready in reset");
      end
      expected.delete();
      event_due = 1'b0;
    end else begin
      if (event_due) begin
        if ((uops_rom !== event_rom) || (uops_decoder !== event_decoder) ||
            (empty_slots !== event_empty)) begin
          fail($sformatf(
               "events rom %0d decoder %0d empty %0d, expected %0d %0d %0d",
               uops_rom,
               uops_decoder,
               empty_slots,
               event_rom,
               event_decoder,
               event_empty
               ));
        end
      end
      if ((uops_uop_cache !== '0) || (uops_loop !== '0)) begin
        fail("uop cache or loop events without a source");
      end

      event_due     = rename_ready;
      event_rom     = '0;
      event_decoder = '0;
      event_empty   = 3'(RenameWidth);

      // Rename transfer
      if (rename_ready) begin
        for (int slot = 0; slot < RenameWidth; slot++) begin
          if (rename_valid[slot]) begin
            event_empty--;
            if (expected.size() == 0) begin
              fail($sformatf("slot %0d delivered with nothing expected", slot));
            end else begin
              entry_t      head;
              rename_uop_t want;
              head = expected.pop_front();
              want = reference(head.uop);
              if (head.uop.from_rom) begin
                event_rom++;
              end else begin
                event_decoder++;
              end
              if (rename_uop[slot] !== want) begin
                fail($sformatf(
                     "slot %0d id %0d: got pc %h taken %b target %h, expected id %0d pc %h taken %b target %h",
                     slot,
                     rename_uop[slot].uop.imm,
                     rename_uop[slot].pc,
                     rename_uop[slot].pred_taken,
                     rename_uop[slot].pred_target,
                     head.uop.uop.imm,
                     want.pc,
                     want.pred_taken,
                     want.pred_target
                     ));
              end
              if (check_latency) begin
                latency_checked++;
                if (cycle - head.accept_cycle != 1) begin
                  fail($sformatf(
                       "uop %0d took %0d cycles", head.uop.uop.imm, cycle - head.accept_cycle));
                end
              end
              delivered++;
            end
          end
        end
      end

      // Write transfer
      if (uq_ready && !flush_all) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (uq_valid[slot]) begin
            entry_t item;
            item.uop          = uq[slot];
            item.accept_cycle = cycle;
            expected.push_back(item);
            written++;
          end
        end
      end

      if (flush_all) begin
        flushed += expected.size();
        expected.delete();
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  int next_id;

  function automatic uq_uop_t random_uop();
    uq_uop_t u;
    u               = '0;
    u.uop.cls       = uop_class_e'($urandom_range(0, 15));
    u.uop.op        = OpWidth'($urandom());
    u.uop.dst       = reg_t'($urandom());
    u.uop.src       = $bits(u.uop.src)'($urandom());
    u.uop.imm       = 32'(next_id);
    u.uop.offset    = offset_t'($urandom_range(0, Parcels) - 1);
    u.uop.len32     = 1'($urandom_range(0, 1));
    u.uop.fuse      = ($urandom_range(0, 3) == 0) ? fuse_kind_e'($urandom_range(1, 7)) : FUSE_NONE;
    u.uop.offset2   = (u.uop.fuse != FUSE_NONE) ? offset_t'($urandom_range(0, Parcels - 1)) : '0;
    u.uop.len32_2   = (u.uop.fuse != FUSE_NONE) ? 1'($urandom_range(0, 1)) : 1'b0;
    u.uop.last      = 1'($urandom_range(0, 1));
    u.uop.crack_idx = CrackWidth'($urandom());
    u.uop.crack_cnt = CrackWidth'($urandom());
    u.ftq.wrap      = 1'($urandom_range(0, 1));
    u.ftq.idx       = FtqIdxWidth'($urandom_range(0, FtqDepth - 1));
    u.vstate        = vstate_t'($urandom());
    u.sp_delta      = sp_delta_t'($urandom());
    u.from_rom      = ($urandom_range(0, 4) == 0);
    next_id++;
    return u;
  endfunction

  task automatic clear_inputs();
    uq_valid = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      uq[slot] = '0;
    end
  endtask

  task automatic new_group(int max_count);
    int count;
    count = $urandom_range(0, max_count);
    clear_inputs();
    for (int slot = 0; slot < count; slot++) begin
      uq_valid[slot] = 1'b1;
      uq[slot]       = random_uop();
    end
  endtask

  task automatic run_phase(int phase);
    int   ready_percent;
    int   write_percent;
    int   flush_percent;
    int   max_count;

    logic latency_phase;

    check_latency = 1'b0;
    latency_phase = 1'b0;
    max_count     = DeliverWidth;
    flush_percent = 0;
    unique case (phase % 4)
      0: begin
        ready_percent = 100;
        write_percent = 25;
        max_count     = RenameWidth;
        latency_phase = 1'b1;
      end
      1: begin
        ready_percent = 50;
        write_percent = 90;
        flush_percent = 1;
      end
      2: begin
        ready_percent = 10;
        write_percent = 100;
      end
      default: begin
        ready_percent = 90;
        write_percent = 70;
        flush_percent = 2;
      end
    endcase

    // Latency needs an empty queue; drain first
    if (latency_phase) begin
      clear_inputs();
      rename_ready = 1'b1;
      while (expected.size() != 0) begin
        @(negedge clk);
      end
      repeat (2) @(negedge clk);
    end

    // The context changes only after a back-end redirect, which flushes
    if (context_value.satp.mode != (((phase / 2) % 2 == 0) ? SATP_BARE : SATP_SV48)) begin
      @(negedge clk);
      clear_inputs();
      flush_all = 1'b1;
      @(negedge clk);
      flush_all               = 1'b0;
      context_value.satp.mode = ((phase / 2) % 2 == 0) ? SATP_BARE : SATP_SV48;
    end
    check_latency = latency_phase;

    for (int step = 0; step < PhaseCycles; step++) begin
      @(negedge clk);
      flush_all    = ($urandom_range(0, 99) < flush_percent);
      rename_ready = ($urandom_range(0, 99) < ready_percent);
      if (check_latency) begin
        // One group at a time, written only when the output stage is free
        if ((uq_valid == '0) && (rename_valid == '0) && ($urandom_range(
                0, 99
            ) < write_percent)) begin
          new_group(max_count);
        end else begin
          clear_inputs();
        end
      end else if ((uq_valid == '0) || uq_ready || flush_all) begin
        if ($urandom_range(0, 99) < write_percent) begin
          new_group(max_count);
        end else begin
          clear_inputs();
        end
      end
      if (phase == 5 && step == PhaseCycles / 2) begin
        // Reset in the middle of traffic, with a write in the first cycle after it
        rst_n = 1'b0;
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        new_group(DeliverWidth);
      end
    end
    @(negedge clk);
    clear_inputs();
    flush_all = 1'b0;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors          = 0;
    cycle           = 0;
    written         = 0;
    delivered       = 0;
    flushed         = 0;
    latency_checked = 0;
    next_id         = 0;
    check_latency   = 1'b0;
    event_due       = 1'b0;
    flush_all       = 1'b0;
    rename_ready    = 1'b0;
    cfg             = '0;
    context_value   = '0;
    clear_inputs();
    randomize_ftq();

    #2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < Phases; phase++) begin
      run_phase(phase);
    end

    // Drain
    clear_inputs();
    rename_ready = 1'b1;
    repeat (UqDepth) @(negedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d uops never delivered", expected.size()));
    end
    if ((delivered < 10000) || (latency_checked < 100)) begin
      fail($sformatf(
           "too little traffic: %0d delivered, %0d latency checks", delivered, latency_checked));
    end
    if (errors == 0) begin
      $display("TEST PASSED (%0d written, %0d delivered, %0d flushed, %0d latency checks)",
               written, delivered, flushed, latency_checked);
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
