// ============================================================================
// tb_icache.sv
// Unit testbench of the fetch side
// ============================================================================



module tb_icache;

  import flu_pkg::*;
  import tb_icache_pkg::*;
  import flu_fetch_pkg::ic_set_t;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned StallCycles = 3000;
  localparam int unsigned IcSetLsbTb = LineLsb;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic                            fetch_req_valid;
  logic                            fetch_req_ready;
  fetch_req_t                      fetch_req;
  logic                            fetch_resp_valid;
  logic                            fetch_resp_ready;
  fetch_resp_t                     fetch_resp;
  fetch_flush_t                    fetch_flush;
  logic                            back_restart;
  context_t                        ctx;
  logic                            fence_i;
  logic                            sfence_valid;
  sfence_t                         sfence;
  cfg_t                            cfg;
  logic                            prefetch_valid;
  vaddr_t                          prefetch_pc;
  logic                            prefetch_ready;
  logic                            walk_req_valid;
  logic                            walk_req_ready;
  walk_req_t                       walk_req;
  logic                            walk_resp_valid;
  logic                            walk_resp_ready;
  walk_resp_t                      walk_resp;
  logic                            ar_valid;
  logic                            ar_ready;
  logic         [     PaWidth-1:0] ar_addr;
  logic         [ MissIdWidth-1:0] ar_id;
  logic         [             7:0] ar_len;
  logic         [             2:0] ar_size;
  logic         [             1:0] ar_burst;
  logic         [             3:0] ar_cache;
  logic         [             2:0] ar_prot;
  logic                            r_valid;
  logic                            r_ready;
  logic         [AxiDataWidth-1:0] r_data;
  logic         [ MissIdWidth-1:0] r_id;
  logic         [             1:0] r_resp;
  logic                            r_last;
  logic                            inval_valid;
  logic                            inval_ready;
  line_addr_t                      inval_line;
  logic                            evict_valid;
  ic_ref_t                         evict;
  logic                            flush_all_event;
  logic                            icache_miss;
  logic                            itlb_miss;
  logic                            tag_parity_error;
  logic                            data_parity_error;

  flu_icache dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .fetch_req_valid_i  (fetch_req_valid),
      .fetch_req_ready_o  (fetch_req_ready),
      .fetch_req_i        (fetch_req),
      .fetch_resp_valid_o (fetch_resp_valid),
      .fetch_resp_ready_i (fetch_resp_ready),
      .fetch_resp_o       (fetch_resp),
      .fetch_flush_i      (fetch_flush),
      .back_restart_i     (back_restart),
      .context_i          (ctx),
      .fence_i_i          (fence_i),
      .sfence_valid_i     (sfence_valid),
      .sfence_i           (sfence),
      .cfg_i              (cfg),
      .prefetch_valid_i   (prefetch_valid),
      .prefetch_pc_i      (prefetch_pc),
      .prefetch_ready_o   (prefetch_ready),
      .walk_req_valid_o   (walk_req_valid),
      .walk_req_ready_i   (walk_req_ready),
      .walk_req_o         (walk_req),
      .walk_resp_valid_i  (walk_resp_valid),
      .walk_resp_ready_o  (walk_resp_ready),
      .walk_resp_i        (walk_resp),
      .axi_ar_valid_o     (ar_valid),
      .axi_ar_ready_i     (ar_ready),
      .axi_ar_addr_o      (ar_addr),
      .axi_ar_id_o        (ar_id),
      .axi_ar_len_o       (ar_len),
      .axi_ar_size_o      (ar_size),
      .axi_ar_burst_o     (ar_burst),
      .axi_ar_cache_o     (ar_cache),
      .axi_ar_prot_o      (ar_prot),
      .axi_r_valid_i      (r_valid),
      .axi_r_ready_o      (r_ready),
      .axi_r_data_i       (r_data),
      .axi_r_id_i         (r_id),
      .axi_r_resp_i       (r_resp),
      .axi_r_last_i       (r_last),
      .inval_valid_i      (inval_valid),
      .inval_ready_o      (inval_ready),
      .inval_line_i       (inval_line),
      .ic_evict_valid_o   (evict_valid),
      .ic_evict_o         (evict),
      .ic_flush_all_o     (flush_all_event),
      .icache_miss_o      (icache_miss),
      .itlb_miss_o        (itlb_miss),
      .tag_parity_error_o (tag_parity_error),
      .data_parity_error_o(data_parity_error)
  );

  tb_icache_walker u_walker (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .walk_req_valid_i (walk_req_valid),
      .walk_req_ready_o (walk_req_ready),
      .walk_req_i       (walk_req),
      .walk_resp_valid_o(walk_resp_valid),
      .walk_resp_ready_i(walk_resp_ready),
      .walk_resp_o      (walk_resp)
  );

  tb_icache_l2 u_l2 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axi_ar_valid_i(ar_valid),
      .axi_ar_ready_o(ar_ready),
      .axi_ar_addr_i (ar_addr),
      .axi_ar_id_i   (ar_id),
      .axi_ar_len_i  (ar_len),
      .axi_ar_size_i (ar_size),
      .axi_ar_burst_i(ar_burst),
      .axi_r_valid_o (r_valid),
      .axi_r_ready_i (r_ready),
      .axi_r_data_o  (r_data),
      .axi_r_id_o    (r_id),
      .axi_r_resp_o  (r_resp),
      .axi_r_last_o  (r_last)
  );

  // --------------------------------------------------------------------------
  // Stimulus state
  // --------------------------------------------------------------------------

  typedef struct {
    vaddr_t pc;
    logic   redirect;
    logic   noncanonical;
  } tb_req_t;

  typedef struct {
    ftq_ptr_t        ftq;
    vaddr_t          pc;
    logic            redirect;
    logic            noncanonical;
    context_t        ctx;
    int unsigned     version_main;
    int unsigned     version_next;
    longint unsigned accepted;
  } expect_t;

  tb_req_t         req_queue                   [     $];
  vaddr_t          prefetch_queue              [     $];
  line_addr_t      inval_queue                 [     $];
  bit              inval_store                 [     $];
  expect_t         expected                    [     $];

  bit              redirect_pending;
  tb_req_t         redirect_req;
  bit              redirect_partial;
  bit              redirect_back;
  ftq_ptr_t        redirect_from;
  bit              fence_pending;
  bit              sfence_pending;
  sfence_t         sfence_value;
  context_t        ctx_next;
  ftq_ptr_t        ftq_next;
  int unsigned     req_rate = 100;
  int unsigned     ready_rate = 100;
  bit              stopped;
  bit              strict_after_inval;

  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned     responses;
  int unsigned     errors;
  int unsigned     next_valid_seen;
  int unsigned     next_fault_seen;
  int unsigned     fault_seen;
  int unsigned     evicts_seen;
  int unsigned     tag_errors_seen;
  int unsigned     data_errors_seen;
  int unsigned     misses_seen;
  int unsigned     itlb_misses_seen;
  int unsigned     ar_seen;
  int unsigned     min_redirect_latency = 1000;
  int unsigned     last_redirect_latency;
  int unsigned     worst_redirect_latency;
  int unsigned     redirect_windows;
  int unsigned     redirect_stalls;
  int unsigned     reads_of_line               [line_addr_t];
  longint unsigned ar_valid_at                 [line_addr_t];
  longint unsigned last_beat_at                [line_addr_t];
  longint unsigned ar_sent_at                  [line_addr_t];
  longint unsigned last_redirect_accepted;
  longint unsigned last_redirect_shown;
  longint unsigned last_back_restart;
  int unsigned     evict_count                 [IcSets] [IcWays];

  // Line last delivered from each (set, way), cleared by a broadcast
  bit              owner_valid                 [IcSets] [IcWays];
  line_addr_t      owner_line                  [IcSets] [IcWays];

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic vaddr_t next_window(vaddr_t pc);
    return {pc[VaWidth-1:WindowLsb] + 1'b1, {WindowLsb{1'b0}}};
  endfunction

  // The window after the last one below 2^47 under translation, or below
  // 2^48 without it, lies in the non-canonical hole
  function automatic logic next_in_hole(context_t fetch_context, vaddr_t pc);
    logic translated;
    translated = (fetch_context.priv != PRIV_M) && (fetch_context.satp.mode != SATP_BARE);
    return (&pc[VaWidth-2:WindowLsb]) && (pc[VaWidth-1] == !translated);
  endfunction

  function automatic bit data_ok(logic [PaWidth-1:0] pa, int unsigned low, logic [255:0] data,
                                 int unsigned width);
    int unsigned high;
    high = version_of(pa[PaWidth-1:6]);
    for (int unsigned v = low; v <= high; v++) begin
      logic [255:0] image;
      image = half_data(pa[PaWidth-1:5], v);
      if ((width == 256) ? (image == data) : (image[15:0] == data[15:0])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic check_response(fetch_resp_t resp);
    expect_t      entry;
    translation_t main;
    translation_t next;
    fetch_fault_e want;

    if (expected.size() == 0) begin
      fail("response with no request");
      return;
    end
    entry = expected.pop_front();
    responses++;
    if (entry.redirect && (cycle - entry.accepted < 64'(min_redirect_latency))) begin
      min_redirect_latency = int'(cycle - entry.accepted);
    end
    if (entry.redirect) begin
      last_redirect_latency = int'(cycle - entry.accepted);
      last_redirect_shown   = cycle;
      redirect_windows++;
      if (last_redirect_latency > worst_redirect_latency) begin
        worst_redirect_latency = last_redirect_latency;
      end
    end

    if ((resp.ftq != entry.ftq) || (resp.window != entry.pc[VaWidth-1:WindowLsb]) ||
        (resp.start != entry.pc[WindowLsb-1:1]) || (resp.redirect != entry.redirect)) begin
      fail($sformatf(
           "response order: ftq %h window %h, expected ftq %h pc %h",
           resp.ftq,
           resp.window,
           entry.ftq,
           entry.pc
           ));
      return;
    end

    main = translate(entry.ctx, entry.pc, entry.noncanonical);
    want = main.fault;
    if ((want == FF_NONE) && error_line.exists(main.pa[PaWidth-1:6])) begin
      want = FF_ACCESS_FAULT;
    end
    if (resp.fault != want) begin
      fail($sformatf("pc %h fault %s, expected %s", entry.pc, resp.fault.name(), want.name()));
      return;
    end

    if (resp.fault != FF_NONE) begin
      fault_seen++;
      // Fetch stops after a fault window until a redirect
      expected.delete();
      stopped = 1;
      return;
    end

    if (!data_ok(main.pa, entry.version_main, resp.data, 256)) begin
      fail($sformatf("pc %h pa %h data mismatch", entry.pc, main.pa));
    end
    if (resp.ic.set != main.pa[IcSetLsbTb+:IcSetWidth]) begin
      fail($sformatf("pc %h reported set %0d", entry.pc, resp.ic.set));
    end
    if (owner_valid[resp.ic.set][resp.ic.way] &&
        (owner_line[resp.ic.set][resp.ic.way] != main.pa[PaWidth-1:6])) begin
      fail($sformatf("way %0d/%0d changed line without a broadcast", resp.ic.set, resp.ic.way));
    end
    owner_valid[resp.ic.set][resp.ic.way] = 1;
    owner_line[resp.ic.set][resp.ic.way]  = main.pa[PaWidth-1:6];

    if (resp.next_valid) begin
      if (!entry.redirect || (entry.pc[WindowLsb-1:1] != parcel_t'(Parcels - 1))) begin
        fail("next parcel on a request that does not straddle");
      end
      next = translate(entry.ctx, next_window(entry.pc), next_in_hole(entry.ctx, entry.pc));
      if (resp.next_fault != next.fault) begin
        fail($sformatf(
             "pc %h next fault %s, expected %s", entry.pc, resp.next_fault.name(), next.fault.name()
             ));
      end else if (resp.next_fault != FF_NONE) begin
        next_fault_seen++;
      end else begin
        next_valid_seen++;
        if (!data_ok(next.pa, entry.version_next, {240'b0, resp.next_parcel}, 16)) begin
          fail($sformatf("pc %h next parcel mismatch", entry.pc));
        end
        if (resp.next_ic.set != next.pa[IcSetLsbTb+:IcSetWidth]) begin
          fail("next parcel set");
        end
      end
    end
  endtask

  function automatic expect_t make_expect(fetch_req_t req);
    expect_t      entry;
    translation_t main;
    translation_t next;
    entry.ftq          = req.ftq;
    entry.pc           = req.pc;
    entry.redirect     = req.redirect;
    entry.noncanonical = req.noncanonical;
    entry.ctx          = ctx;
    main               = translate(ctx, req.pc, req.noncanonical);
    next               = translate(ctx, next_window(req.pc), next_in_hole(ctx, req.pc));
    entry.version_main = version_of(main.pa[PaWidth-1:6]);
    entry.version_next = version_of(next.pa[PaWidth-1:6]);
    entry.accepted     = cycle;
    return entry;
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      if (fetch_resp_valid && fetch_resp_ready) begin
        if (evict_valid && (fetch_resp.fault == FF_NONE) && (evict == fetch_resp.ic)) begin
          fail("window delivered in the cycle its way was invalidated");
        end
        check_response(fetch_resp);
        last_progress = cycle;
      end

      if (fetch_flush.valid) begin
        if (fetch_flush.all) begin
          expected.delete();
          stopped = 0;
        end else begin
          while ((expected.size() > 0) &&
                 !ftq_older(expected[$].ftq, fetch_flush.from)) begin void'(expected.pop_back());
              end
        end
      end

      if (fetch_req_valid && fetch_req.redirect && !fetch_req_ready) begin
        redirect_stalls++;
      end
      if (fetch_req_valid && fetch_req_ready) begin
        if (fetch_req.redirect) begin
          stopped = 0;
          last_redirect_accepted = cycle;
        end
        if (!stopped && !(fetch_flush.valid && !fetch_flush.all && !ftq_older(
                fetch_req.ftq, fetch_flush.from
            ))) begin
          expected.push_back(make_expect(fetch_req));
        end
      end

      if (evict_valid) begin
        evicts_seen++;
        evict_count[evict.set][evict.way]++;
        owner_valid[evict.set][evict.way] = 0;
      end
      if (flush_all_event) begin
        foreach (owner_valid[s, w]) begin
          owner_valid[s][w] = 0;
        end
      end
      if (tag_parity_error) tag_errors_seen++;
      if (data_parity_error) data_errors_seen++;
      if (icache_miss) misses_seen++;
      if (itlb_miss) itlb_misses_seen++;
      if (ar_valid && !ar_valid_at.exists(ar_addr[PaWidth-1:6])) begin
        ar_valid_at[ar_addr[PaWidth-1:6]] = cycle;
      end
      if (back_restart) begin
        last_back_restart = cycle;
      end
      if (ar_valid && ar_ready) begin
        ar_seen++;
        ar_sent_at[ar_addr[PaWidth-1:6]] = cycle;
        if (reads_of_line.exists(ar_addr[PaWidth-1:6])) begin
          reads_of_line[ar_addr[PaWidth-1:6]]++;
        end else begin
          reads_of_line[ar_addr[PaWidth-1:6]] = 1;
        end
      end

      if ((expected.size() > 0) && (cycle - last_progress > 64'(StallCycles))) begin
        $fatal(1, "no response for %0d cycles, %0d requests open", StallCycles, expected.size());
      end
      if (expected.size() == 0) begin
        last_progress = cycle;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst rule
  // --------------------------------------------------------------------------

  // A second burst of a line may be outstanding only when an invalidation
  // or a fence.i killed the first. An invalidation kills the bursts whose
  // read address transferred in its own cycle or earlier, and fence.i those
  // that transferred before its cycle.
  bit         burst_busy  [MissBuffers];
  line_addr_t burst_line  [MissBuffers];
  bit         burst_killed[MissBuffers];
  bit         kill_pending;
  line_addr_t kill_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (burst_busy[id]) begin
        burst_busy[id]   = 0;
        burst_killed[id] = 0;
      end
      kill_pending = 0;
    end else begin
      if (kill_pending || fence_i) begin
        foreach (burst_busy[id]) begin
          if (burst_busy[id] && (fence_i || (burst_line[id] == kill_line))) begin
            burst_killed[id] = 1;
          end
        end
      end

      if (ar_valid && ar_ready) begin
        foreach (burst_busy[id]) begin
          if (burst_busy[id] && !burst_killed[id] && (burst_line[id] == ar_addr[PaWidth-1:6])) begin
            fail($sformatf("second burst of line %h (ID %0d) beside live ID %0d", ar_addr[PaWidth-1:6],
                           ar_id, id));
          end
        end
        burst_busy[ar_id]   = 1;
        burst_line[ar_id]   = ar_addr[PaWidth-1:6];
        burst_killed[ar_id] = 0;
      end

      if (r_valid && r_ready && r_last) begin
        last_beat_at[burst_line[r_id]] = cycle;
        burst_busy[r_id]   = 0;
        burst_killed[r_id] = 0;
      end

      kill_pending = inval_valid && inval_ready;
      kill_line    = inval_line;
    end
  end

  // Design events counted to show that the cases reach them
  int unsigned cover_prefetch_alloc;
  int unsigned cover_shadow_miss;
  int unsigned cover_wait_buffer;
  int unsigned cover_lost_read;
  int unsigned cover_kill;
  int unsigned cover_rewind;
  int unsigned cover_miss_at_install;
  int unsigned cover_read_at_install;
  int unsigned cover_kill_at_install;
  int unsigned cover_inval_at_data_read;
  int unsigned cover_evict_at_tag_read;
  int unsigned cover_victim_at_straddle;
  bit          install_seen;
  line_addr_t  install_line_seen;

`ifndef FLU_GATE_LEVEL
  // A window in F2 whose line is being installed (tags read a cycle before
  // the install), or was installed a cycle ago (tags read in the install cycle)
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.f2_valid_q && !dut.f2_shadow_q && dut.install_valid &&
          ({dut.install_tag, dut.install_set} == dut.f2_line)) begin
        cover_miss_at_install++;
      end
      if (dut.f2_valid_q && !dut.f2_shadow_q && install_seen &&
          (install_line_seen == dut.f2_line)) begin
        cover_read_at_install++;
      end
      if (dut.u_miss.beat_take && dut.u_miss.beat_last && dut.u_miss.kill_now[dut.u_miss.beat_id]
          && !dut.u_miss.killed_q[dut.u_miss.beat_id]) begin
        cover_kill_at_install++;
      end
      if (dut.inval_lookup && dut.f2_valid_q && (dut.inval_line_q == dut.f2_line)) begin
        cover_inval_at_data_read++;
      end
      if (dut.f2_valid_q && dut.evict_valid_q && (dut.evict_q.set == dut.f2_set) &&
          dut.f2_vld_q[dut.evict_q.way]) begin
        cover_evict_at_tag_read++;
      end
      // A victim choice in a full set is due while a straddling redirect
      // that reads the next line of that set is in F1 or F2
      if (dut.u_miss.candidate_valid && (dut.u_miss.empty_ways == '0) &&
          (!dut.u_miss.ar_valid_q || ar_ready) &&
          ((dut.f1_straddle && dut.guard_valid[0] && dut.f1_half &&
            (dut.u_miss.victim_set_q == dut.f1_next_set)) ||
           (dut.f2_valid_q && !dut.f2_shadow_q && dut.f2_straddle_q && dut.f2_half &&
            (dut.u_miss.victim_set_q == dut.f2_next_set)))) begin
        cover_victim_at_straddle++;
      end
      install_seen      <= dut.install_valid;
      install_line_seen <= {dut.install_tag, dut.install_set};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.prefetch_alloc) cover_prefetch_alloc++;
      if (dut.f2_valid_q && dut.f2_shadow_q && dut.f2_miss_alloc) cover_shadow_miss++;
      if (dut.f2_set_wait && (dut.f2_wait == flu_fetch_pkg::WAIT_BUFFER)) cover_wait_buffer++;
      if (|{dut.f1_lost[0], dut.f1_lost[1]}) cover_lost_read++;
      if (dut.miss_kill && |dut.u_miss.kill_now) cover_kill++;
      if (dut.f3_kill) cover_rewind++;
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_valid  <= 1'b0;
      fetch_req        <= '0;
      fetch_flush      <= '0;
      back_restart     <= 1'b0;
      fence_i          <= 1'b0;
      sfence_valid     <= 1'b0;
      sfence           <= '0;
      fetch_resp_ready <= 1'b0;
    end else begin
      fetch_flush      <= '0;
      back_restart     <= 1'b0;
      fence_i          <= 1'b0;
      sfence_valid     <= 1'b0;
      fetch_resp_ready <= ($urandom % 100) < ready_rate;

      // A back-end restart transfers at the FTQ a cycle before its flush and
      // request reach the unit
      if (redirect_pending && redirect_back && !back_restart && !redirect_partial) begin
        back_restart <= 1'b1;
        if (fetch_req_ready) begin
          fetch_req_valid <= 1'b0;
        end
      end else if (redirect_pending) begin
        redirect_pending = 0;
        req_queue.delete();
        fetch_flush.valid <= 1'b1;
        fetch_flush.all   <= !redirect_partial;
        fetch_flush.from  <= redirect_from;
        fence_i           <= fence_pending;
        sfence_valid      <= sfence_pending;
        sfence            <= sfence_value;
        if (fence_pending) begin
          fence_pending = 0;
        end
        sfence_pending = 0;
        // The context changes only with a whole flush, as at the FTQ
        if (!redirect_partial) begin
          ctx <= ctx_next;
        end
        if (redirect_partial) begin
          ftq_next = redirect_from;
        end
        fetch_req_valid        <= 1'b1;
        fetch_req.ftq          <= ftq_next;
        fetch_req.pc           <= redirect_req.pc;
        fetch_req.carried      <= 1'b0;
        fetch_req.redirect     <= redirect_req.redirect;
        fetch_req.noncanonical <= redirect_req.noncanonical;
        ftq_next = ftq_inc(ftq_next, 1);
      end else if (!fetch_req_valid || fetch_req_ready) begin
        if ((req_queue.size() > 0) && (($urandom % 100) < req_rate)) begin
          tb_req_t next;
          next = req_queue.pop_front();
          fetch_req_valid        <= 1'b1;
          fetch_req.ftq          <= ftq_next;
          fetch_req.pc           <= next.pc;
          fetch_req.carried      <= 1'b0;
          fetch_req.redirect     <= next.redirect;
          fetch_req.noncanonical <= next.noncanonical;
          ftq_next = ftq_inc(ftq_next, 1);
        end else begin
          fetch_req_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_valid <= 1'b0;
      prefetch_pc    <= '0;
      inval_valid    <= 1'b0;
      inval_line     <= '0;
    end else begin
      if (!prefetch_valid || prefetch_ready) begin
        prefetch_valid <= prefetch_queue.size() > 0;
        if (prefetch_queue.size() > 0) begin
          prefetch_pc <= prefetch_queue.pop_front();
        end
      end

      // A store becomes visible in the image when its invalidation transfers
      if (inval_valid && inval_ready) begin
        if (inval_store.pop_front()) begin
          store_line(inval_line);
        end
        // A request waiting on a killed buffer reads the line again, so it
        // must return the bytes of the store
        if (strict_after_inval) begin
          foreach (expected[i]) begin
            if (translate(expected[i].ctx, expected[i].pc, 1'b0).pa[PaWidth-1:6] == inval_line) begin
              expected[i].version_main = version_of(inval_line);
            end
          end
        end
      end
      if (!inval_valid || inval_ready) begin
        inval_valid <= inval_queue.size() > 0;
        if (inval_queue.size() > 0) begin
          inval_line <= inval_queue.pop_front();
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test steps
  // --------------------------------------------------------------------------

  task automatic tick(int unsigned n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic redirect(vaddr_t pc, logic noncanonical = 1'b0);
    redirect_req.pc           = pc;
    redirect_req.redirect     = 1'b1;
    redirect_req.noncanonical = noncanonical;
    redirect_partial          = 0;
    redirect_pending          = 1;
    tick();
  endtask

  task automatic partial_flush(int unsigned back, vaddr_t pc);
    redirect_req.pc           = pc;
    redirect_req.redirect     = 1'b0;
    redirect_req.noncanonical = 1'b0;
    redirect_partial          = 1;
    redirect_from             = ftq_ptr_t'(32'({ftq_next.wrap, ftq_next.idx}) - back);
    redirect_pending          = 1;
    tick();
  endtask

  task automatic fetch_run(vaddr_t pc, int unsigned windows);
    vaddr_t window;
    window = pc;
    for (int unsigned i = 0; i < windows; i++) begin
      window = next_window(window);
      req_queue.push_back('{pc: window, redirect: 1'b0, noncanonical: 1'b0});
    end
  endtask

  task automatic wait_idle(int unsigned limit = 20000);
    int unsigned count;
    count = 0;
    while ((redirect_pending || (req_queue.size() > 0) || fetch_req_valid ||
            (expected.size() > 0) || (prefetch_queue.size() > 0) || (inval_queue.size() > 0)) &&
           (count < limit)) begin
      tick();
      count++;
    end
    if (count >= limit) begin
      $fatal(1, "not idle after %0d cycles", limit);
    end
    tick(4);
  endtask

  task automatic set_context(priv_e priv, satp_mode_e mode, asid_t asid, logic [43:0] root);
    ctx_next.priv        = priv;
    ctx_next.satp.mode   = mode;
    ctx_next.satp.asid   = asid;
    ctx_next.satp.ppn    = root;
    ctx_next.single_step = 1'b0;
  endtask

  // Fetches one window after a redirect and waits for its response
  task automatic fetch_one(vaddr_t pc, logic noncanonical = 1'b0);
    redirect(pc, noncanonical);
    wait_idle();
  endtask

`ifndef FLU_GATE_LEVEL
  // Test access to the tag arrays, used only to place injected errors
  function automatic logic [36:0] tag_word(int way, ic_set_t set);
    case (way)
      0:       return dut.u_store.g_tag[0].u_tag.mem_q[set];
      1:       return dut.u_store.g_tag[1].u_tag.mem_q[set];
      2:       return dut.u_store.g_tag[2].u_tag.mem_q[set];
      3:       return dut.u_store.g_tag[3].u_tag.mem_q[set];
      4:       return dut.u_store.g_tag[4].u_tag.mem_q[set];
      5:       return dut.u_store.g_tag[5].u_tag.mem_q[set];
      6:       return dut.u_store.g_tag[6].u_tag.mem_q[set];
      default: return dut.u_store.g_tag[7].u_tag.mem_q[set];
    endcase
  endfunction

  task automatic flip_tag_bit(int way, ic_set_t set, int bit_index);
    case (way)
      0:       dut.u_store.g_tag[0].u_tag.mem_q[set][bit_index] ^= 1'b1;
      1:       dut.u_store.g_tag[1].u_tag.mem_q[set][bit_index] ^= 1'b1;
      2:       dut.u_store.g_tag[2].u_tag.mem_q[set][bit_index] ^= 1'b1;
      3:       dut.u_store.g_tag[3].u_tag.mem_q[set][bit_index] ^= 1'b1;
      4:       dut.u_store.g_tag[4].u_tag.mem_q[set][bit_index] ^= 1'b1;
      5:       dut.u_store.g_tag[5].u_tag.mem_q[set][bit_index] ^= 1'b1;
      6:       dut.u_store.g_tag[6].u_tag.mem_q[set][bit_index] ^= 1'b1;
      default: dut.u_store.g_tag[7].u_tag.mem_q[set][bit_index] ^= 1'b1;
    endcase
  endtask

  function automatic int find_way(logic [PaWidth-1:0] pa);
    ic_set_t set;
    set = pa[LineLsb+:IcSetWidth];
    for (int w = 0; w < IcWays; w++) begin
      if (dut.u_store.valid_q[set][w] && (tag_word(
              w, set
          ) [35:0] == pa[PaWidth-1:LineLsb+IcSetWidth])) begin
        return w;
      end
    end
    return -1;
  endfunction
`endif

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  localparam logic [43:0] RootA = 44'h00100;
  localparam logic [43:0] RootB = 44'h00200;
  localparam logic [43:0] RootC = 44'h00300;

  task automatic case_hits_and_misses();
    int unsigned     misses_before;
    int unsigned     first_response;
    longint unsigned start_cycle;
    $display("case: hits and misses");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    redirect(48'h0000_1000_0000);
    fetch_run(48'h0000_1000_0000, 63);
    wait_idle();
    misses_before = misses_seen;
    first_response = responses;
    start_cycle    = cycle;
    redirect(48'h0000_1000_0000);
    fetch_run(48'h0000_1000_0000, 63);
    while (responses - first_response < 64) tick();
    $display("64 hit windows in %0d cycles from the redirect", cycle - start_cycle);
    if (cycle - start_cycle > 64 + 4) begin
      fail("hits did not stream at one window per cycle");
    end
    wait_idle();
    if (misses_seen != misses_before) begin
      fail($sformatf("second pass missed %0d times", misses_seen - misses_before));
    end
  endtask

  task automatic case_straddle();
    int unsigned earlier;
    $display("case: straddling redirects");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    earlier = next_valid_seen;
    fetch_one(48'h0000_1000_001e);
    fetch_one(48'h0000_1000_003e);
    fetch_one(48'h0000_1000_07be);
    if (next_valid_seen - earlier < 3) begin
      fail("cached straddling redirects gave no next parcel");
    end
  endtask

  task automatic map_region(satp_t satp, logic u);
    logic [7:0] flags;
    flags = u ? FlagsRxU : FlagsRx;
    for (int i = 0; i < 16; i++) begin
      map_page(satp, 48'h0000_4000_0000 + 48'(i) * 4096, 44'h20000 + 44'((i * 7) % 16), 0, flags);
    end
    map_page(satp, 48'h0000_4020_0000, 44'h30000, 1, flags);
    map_page(satp, 48'h0000_8000_0000, 44'h40000, 2, flags);
  endtask

  function automatic vaddr_t random_pc();
    int unsigned offset;
    int unsigned block;
    offset = ($urandom % 32768) * 2;
    block  = $urandom % 8;
    case ($urandom % 3)
      0:       return 48'h0000_4000_0000 + 48'(offset);
      1:       return 48'h0000_4020_0000 + 48'(offset) + 48'(block[1:0]) * 48'h4_0000;
      default: return 48'h0000_8000_0000 + 48'(offset) + 48'(block << 24);
    endcase
  endfunction

  task automatic case_random(int unsigned steps);
    satp_t satp;
    $display("case: random Sv39 traffic with prefetch and invalidations");
    satp = '{mode: SATP_SV39, asid: 16'd5, ppn: RootA};
    map_region(satp, 1'b0);
    set_context(PRIV_S, SATP_SV39, 16'd5, RootA);
    ready_rate = 80;
    req_rate   = 90;
    for (int unsigned step = 0; step < steps; step++) begin
      vaddr_t pc;
      pc = random_pc();
      case ($urandom % 10)
        0, 1, 2: begin
          redirect(pc);
          fetch_run(pc, $urandom % 8);
        end
        3: begin
          partial_flush(1 + $urandom % 3, pc);
          fetch_run(pc, $urandom % 4);
        end
        4: begin
          for (int k = 0; k < 4; k++) begin
            prefetch_queue.push_back(next_window(pc) + 48'(k * 64));
          end
          fetch_run(pc, 4);
        end
        5: begin
          translation_t t;
          t = translate(ctx, pc, 1'b0);
          if (t.fault == FF_NONE) begin
            inval_queue.push_back(t.pa[PaWidth-1:6]);
            inval_store.push_back(1'b1);
          end
        end
        default: fetch_run(pc, 1 + $urandom % 6);
      endcase
      tick($urandom % 12);
    end
    wait_idle();
    ready_rate = 100;
    req_rate   = 100;
  endtask

  task automatic case_sv48();
    satp_t satp;
    $display("case: Sv48 with a 512 GiB leaf");
    satp = '{mode: SATP_SV48, asid: 16'd6, ppn: RootB};
    map_page(satp, 48'h0080_0000_0000, 44'h0_8000_0000, 3, FlagsRx);
    map_page(satp, 48'h7fff_0000_0000, 44'h0_0050_0, 0, FlagsRx);
    set_context(PRIV_S, SATP_SV48, 16'd6, RootB);
    redirect(48'h0080_1234_5600);
    fetch_run(48'h0080_1234_5600, 20);
    wait_idle();
    redirect(48'h00bf_ffff_ff00);
    fetch_run(48'h00bf_ffff_ff00, 4);
    wait_idle();
    fetch_one(48'h7fff_0000_0040);
  endtask

  task automatic expect_fault(vaddr_t pc, string what, logic noncanonical = 1'b0);
    int unsigned earlier;
    earlier = fault_seen;
    redirect(pc, noncanonical);
    fetch_run(pc, 3);
    wait_idle();
    if (fault_seen != earlier + 1) begin
      fail($sformatf("%s: no fault window", what));
    end
  endtask

  task automatic case_itlb_faults();
    satp_t        satp;
    walk_result_t walk;
    int unsigned  earlier;
    $display("case: ITLB faults");
    satp = '{mode: SATP_SV39, asid: 16'd7, ppn: RootC};
    map_page(satp, 48'h0000_5000_0000, 44'h21000, 0, FlagsRx);
    map_page(satp, 48'h0000_5000_1000, 44'h21001, 0, 8'b0100_0011);
    map_page(satp, 48'h0000_5000_2000, 44'h21002, 0, FlagsRxU);
    map_page(satp, 48'h0000_5000_3000, 44'h21003, 0, 8'b0000_1011);
    map_page(satp, 48'h0000_5000_4000, 44'h21004, 0, FlagsRx);
    map_page(satp, 48'h0000_5000_5000, 44'h100_0000_0021, 0, FlagsRx);
    map_page(satp, 48'h0000_5000_7000, 44'h21007, 0, FlagsRx);
    map_page(satp, 48'h0000_5000_8000, 44'h21008, 0, FlagsRxU);
    map_page(satp, 48'h003f_ffff_f000, 44'h21009, 0, FlagsRx);
    walk = table_walk(satp, 48'h0000_5000_4000);
    pte_bad[pte_address(44'(walk.ppn), 48'h0000_5000_4000, 0)] = 1;
    // The leaf itself cannot be read: mark the last-level table entry
    begin
      logic [43:0] table_ppn;
      logic [PaWidth-1:0] address;
      table_ppn = RootC;
      for (int lvl = 2; lvl > 0; lvl--) begin
        address   = pte_address(table_ppn, 48'h0000_5000_4000, lvl);
        table_ppn = pte_mem[address][53:10];
      end
      pte_bad[pte_address(table_ppn, 48'h0000_5000_4000, 0)] = 1;
    end

    set_context(PRIV_S, SATP_SV39, 16'd7, RootC);
    fetch_one(48'h0000_5000_0000);
    expect_fault(48'h0000_5000_6000, "unmapped page");
    expect_fault(48'h0000_5000_1000, "X clear");
    expect_fault(48'h0000_5000_2000, "U page from S");
    expect_fault(48'h0000_5000_3000, "A clear");
    expect_fault(48'h0000_5000_4000, "walker access fault");
    expect_fault(48'h0000_5000_5000, "PPN beyond 48 bits");
    expect_fault(48'h0080_0000_0000, "Sv39 non-canonical");
    expect_fault(48'h0000_5000_0040, "non-canonical redirect", 1'b1);

    // Walker answers that only the fault flag or the leaf alignment condemns
    walk_override[36'h0_0005_0009] = '{found: 1'b1, page_fault: 1'b1, access_fault: 1'b0,
                                       ppn: 44'h21009, level: 2'd0, flags: FlagsRx};
    walk_override[36'h0_0005_0400] = '{found: 1'b1, page_fault: 1'b0, access_fault: 1'b0,
                                       ppn: 44'h21201, level: 2'd1, flags: FlagsRx};
    expect_fault(48'h0000_5000_9000, "walker page fault on an executable leaf");
    expect_fault(48'h0000_5040_0000, "misaligned 2 MiB leaf");
    walk_override.delete();

    set_context(PRIV_U, SATP_SV39, 16'd7, RootC);
    expect_fault(48'h0000_5000_7000, "S page from U");
    fetch_one(48'h0000_5000_8000);

    set_context(PRIV_M, SATP_SV39, 16'd7, RootC);
    expect_fault(48'h0000_5000_0040, "non-canonical redirect in M-mode", 1'b1);

    // Straddles into a faulting second page, known to the ITLB
    set_context(PRIV_S, SATP_SV39, 16'd7, RootC);
    map_page(satp, 48'h0000_5000_7000, 44'h21007, 0, FlagsRx);
    earlier = next_fault_seen;
    fetch_one(48'h0000_5000_7fde);
    fetch_one(48'h0000_5000_7ffe);
    fetch_one(48'h003f_ffff_ffde);
    fetch_one(48'h003f_ffff_fffe);
    if (next_fault_seen - earlier < 2) begin
      fail("second-page faults were not reported with the straddling window");
    end
  endtask

  // After the ITLB has filled, each install replaces the entry after the
  // previous one, so the last 48 pages installed are all still held
  task automatic case_itlb_replacement();
    satp_t       satp;
    int unsigned walks;
    $display("case: ITLB round-robin replacement");
    satp = '{mode: SATP_SV39, asid: 16'd12, ppn: RootB + 44'h20};
    for (int page = 0; page < 2 * ItlbEntries; page++) begin
      map_page(satp, 48'h0000_4800_0000 + 48'(page) * 4096, 44'h26000 + 44'(page), 0, FlagsRx);
    end
    set_context(PRIV_S, SATP_SV39, 16'd12, satp.ppn);
    sfence_value   = '0;
    sfence_pending = 1;
    for (int page = 0; page < 2 * ItlbEntries; page++) begin
      fetch_one(48'h0000_4800_0000 + 48'(page) * 4096);
    end
    walks = u_walker.walks;
    for (int page = ItlbEntries; page < 2 * ItlbEntries; page++) begin
      fetch_one(48'h0000_4800_0000 + 48'(page) * 4096);
    end
    if (u_walker.walks != walks) begin
      fail($sformatf("%0d of the last %0d pages installed walked again", u_walker.walks - walks,
                     ItlbEntries));
    end
  endtask

  task automatic case_sfence_during_walk();
    satp_t       satp;
    int unsigned walks;
    $display("case: sfence.vma during a walk");
    satp = '{mode: SATP_SV39, asid: 16'd9, ppn: RootA};
    map_page(satp, 48'h0000_6000_0000, 44'h22000, 0, FlagsRx);
    set_context(PRIV_S, SATP_SV39, 16'd9, RootA);
    u_walker.min_latency = 30;
    u_walker.max_latency = 30;
    walks = u_walker.walks;
    redirect(48'h0000_6000_0100);
    while (u_walker.walks == walks) tick();
    tick(5);
    map_page(satp, 48'h0000_6000_0000, 44'h22001, 0, FlagsRx);
    sfence_value   = '{addr_valid: 1'b1, addr: 48'h0000_6000_0000, asid_valid: 1'b1, asid: 16'd9};
    sfence_pending = 1;
    redirect(48'h0000_6000_0100);
    wait_idle();
    u_walker.min_latency = 2;
    u_walker.max_latency = 10;
  endtask

  task automatic case_asid_alias();
    satp_t one;
    satp_t two;
    $display("case: ASID switch with aliased addresses");
    one = '{mode: SATP_SV39, asid: 16'd1, ppn: RootB + 44'h10};
    two = '{mode: SATP_SV39, asid: 16'd2, ppn: RootC + 44'h10};
    map_page(one, 48'h0000_7000_0000, 44'h23000, 0, FlagsRx);
    map_page(two, 48'h0000_7000_0000, 44'h23100, 0, FlagsRx);
    for (int round = 0; round < 2; round++) begin
      set_context(PRIV_S, SATP_SV39, 16'd1, one.ppn);
      redirect(48'h0000_7000_0200);
      fetch_run(48'h0000_7000_0200, 3);
      wait_idle();
      set_context(PRIV_S, SATP_SV39, 16'd2, two.ppn);
      redirect(48'h0000_7000_0200);
      fetch_run(48'h0000_7000_0200, 3);
      wait_idle();
    end
  endtask

  task automatic wait_read(logic [PaWidth-1:6] line);
    int unsigned count;
    count = 0;
    while (!(ar_valid && ar_ready && (ar_addr[PaWidth-1:6] == line)) && (count < 2000)) begin
      tick();
      count++;
    end
  endtask

  task automatic case_fence_i_during_fill();
    $display("case: fence.i during a fill of the same line");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 25;
    u_l2.max_latency = 25;
    for (int lat = 0; lat < 3; lat++) begin
      vaddr_t pc;
      pc = 48'h0000_1100_0000 + 48'(lat) * 64;
      redirect(pc);
      wait_read(pc[PaWidth-1:6]);
      tick(lat * 10);
      store_line(pc[PaWidth-1:6]);
      fence_pending = 1;
      redirect(pc);
      wait_idle();
    end
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
  endtask

  task automatic case_invalidation_race();
    $display("case: invalidation racing a fill in every cycle");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 4;
    u_l2.max_latency = 4;
    for (int delay = 0; delay < 16; delay++) begin
      vaddr_t pc;
      pc = 48'h0000_1200_0000 + 48'(delay) * 64 + 48'(delay % 2) * 32;
      redirect(pc);
      wait_read(pc[PaWidth-1:6]);
      tick(delay);
      inval_queue.push_back(pc[PaWidth-1:6]);
      inval_store.push_back(1'b1);
      wait_idle();
      fetch_one(pc);
    end
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
  endtask

  task automatic case_eviction_in_flight();
    int unsigned earlier;
    $display("case: eviction with both beats in flight");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    for (int k = 0; k < 8; k++) begin
      fetch_one(48'h0000_1300_0140 + 48'(k) * 4096);
    end
    earlier = evicts_seen;
    u_l2.min_latency = 30;
    u_l2.max_latency = 30;
    redirect(48'h0000_1300_8140);
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 8; k++) begin
        req_queue.push_back('{pc: 48'h0000_1300_0140 + 48'(k) * 4096, redirect: 1'b0,
                            noncanonical: 1'b0});
      end
    end
    wait_idle();
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
    if (evicts_seen == earlier) begin
      fail("a full set was filled without an eviction broadcast");
    end
  endtask

  task automatic case_buffers_full();
    int unsigned count;
    int unsigned reads_before;
    $display("case: eight busy miss buffers and a ninth miss");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    reads_before = ar_seen;
    u_l2.hold    = 1;
    for (int k = 0; k < 8; k++) begin
      prefetch_queue.push_back(48'h0000_1400_0000 + 48'(k) * 64);
    end
    tick(40);
    redirect(48'h0000_1500_0000);
    req_queue.push_back('{pc: 48'h0000_1600_0000, redirect: 1'b0, noncanonical: 1'b0});
    tick(20);
    inval_queue.push_back(line_addr_t'(48'h0000_1500_0000 >> 6));
    inval_store.push_back(1'b1);
    count = 0;
`ifndef FLU_GATE_LEVEL
    while ((dut.u_miss.busy_q != '1) && (count < 100)) begin
      tick();
      count++;
    end
    tick(20);
    if (dut.u_miss.busy_q != '1) begin
      fail("the miss buffers never filled up");
    end
`else
    // Every buffer holds one read, and the L2 returns none while it holds,
    // so eight reads seen at the port mean eight busy buffers
    while ((ar_seen - reads_before < 8) && (count < 100)) begin
      tick();
      count++;
    end
    tick(20);
    if (ar_seen - reads_before != 8) begin
      fail($sformatf("%0d reads issued while the L2 held, not 8", ar_seen - reads_before));
    end
`endif
    u_l2.hold = 0;
    wait_idle();
  endtask

  function automatic int reads_of(logic [PaWidth-1:6] line);
    return reads_of_line.exists(line) ? reads_of_line[line] : 0;
  endfunction

`ifndef FLU_GATE_LEVEL
  function automatic int ways_holding(logic [PaWidth-1:0] pa);
    ic_set_t set;
    int      count;
    set   = pa[LineLsb+:IcSetWidth];
    count = 0;
    for (int w = 0; w < IcWays; w++) begin
      if (dut.u_store.valid_q[set][w] && (tag_word(
              w, set
          ) [35:0] == pa[PaWidth-1:LineLsb+IcSetWidth])) begin
        count++;
      end
    end
    return count;
  endfunction
`endif

  // A prefetch fills the line while a fetch of it misses in F2 in the
  // install cycle, or reads its tags in that cycle; every offset is swept,
  // with the fetch as a redirect and as the request after one
  task automatic case_install_races();
    int unsigned miss_before;
    int unsigned read_before;
    $display("case: fetch meeting the install of its line");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 8;
    u_l2.max_latency = 8;
    miss_before      = cover_miss_at_install;
    read_before      = cover_read_at_install;
    // The beats come with random gaps, so every offset is tried three times
    for (int half = 0; half < 6; half++) begin
      for (int delay = 0; delay < 24; delay++) begin
        vaddr_t pc;
        pc = 48'h0000_1900_0000 + 48'(half * 24 + delay) * 64;
        prefetch_queue.push_back(pc);
        wait_read(pc[PaWidth-1:6]);
        tick(delay);
        // A redirect read defers a beat that arrives with it, so the tag
        // read in the install cycle comes from the request after a redirect
        if (half < 4) begin
          redirect(pc + 48'(half % 2 * 32));
        end else begin
          redirect(pc - 48'd32);
          req_queue.push_back('{pc: pc + 48'(half % 2 * 32), redirect: 1'b0, noncanonical: 1'b0});
        end
        wait_idle();
        if (reads_of(pc[PaWidth-1:6]) != 1) begin
          fail($sformatf("line %h read %0d times", pc[PaWidth-1:6], reads_of(pc[PaWidth-1:6])));
        end
`ifndef FLU_GATE_LEVEL
        if (ways_holding(pc) != 1) begin
          fail($sformatf("line %h held in %0d ways", pc[PaWidth-1:6], ways_holding(pc)));
        end
`endif
      end
    end
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
`ifndef FLU_GATE_LEVEL
    if (cover_miss_at_install == miss_before) begin
      fail("no fetch missed in F2 in the install cycle of its line");
    end
    if (cover_read_at_install == read_before) begin
      fail("no fetch read its tags in the install cycle of its line");
    end
`endif
  endtask

  // The demand fetch waits for its first beat when the line is invalidated
  task automatic case_kill_before_beat();
    $display("case: invalidation between the read address and the first beat");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency   = 30;
    u_l2.max_latency   = 30;
    strict_after_inval = 1;
    for (int k = 0; k < 4; k++) begin
      vaddr_t pc;
      pc = 48'h0000_1a00_0000 + 48'(k) * 64 + 48'(k % 2) * 32;
      redirect(pc);
      wait_read(pc[PaWidth-1:6]);
      tick(2 + k * 5);
      inval_queue.push_back(pc[PaWidth-1:6]);
      inval_store.push_back(1'b1);
      wait_idle();
      if (reads_of(pc[PaWidth-1:6]) != 2) begin
        fail($sformatf("killed line %h read %0d times, expected 2", pc[PaWidth-1:6],
                       reads_of(pc[PaWidth-1:6])));
      end
    end

    // The invalidation swept across the last beat
    u_l2.min_latency = 6;
    u_l2.max_latency = 6;
    for (int delay = 0; delay < 16; delay++) begin
      vaddr_t pc;
      pc = 48'h0000_1a01_0000 + 48'(delay) * 64;
      redirect(pc);
      wait_read(pc[PaWidth-1:6]);
      tick(delay);
      inval_queue.push_back(pc[PaWidth-1:6]);
      inval_store.push_back(1'b1);
      wait_idle();
      fetch_one(pc);
`ifndef FLU_GATE_LEVEL
      if (ways_holding(pc) != 1) begin
        fail($sformatf("line %h held in %0d ways", pc[PaWidth-1:6], ways_holding(pc)));
      end
`endif
    end
    strict_after_inval = 0;
    u_l2.min_latency   = 3;
    u_l2.max_latency   = 20;
  endtask

  // Handshakes are sampled at falling edges, where the signals that the
  // next rising edge takes are already stable
  task automatic wait_burst_id(logic [PaWidth-1:6] line, output logic [MissIdWidth-1:0] id,
                               output bit found);
    int unsigned count;
    found = 0;
    count = 0;
    while (!found && (count < 2000)) begin
      @(negedge clk);
      if (ar_valid && ar_ready && (ar_addr[PaWidth-1:6] == line)) begin
        id    = ar_id;
        found = 1;
      end
      count++;
    end
  endtask

  task automatic wait_first_beat(logic [MissIdWidth-1:0] id, output bit found);
    int unsigned count;
    found = 0;
    count = 0;
    while (!found && (count < 2000)) begin
      @(negedge clk);
      found = r_valid && r_ready && (r_id == id) && !r_last;
      count++;
    end
  endtask

  // The last beat of each fill is held in the L2 and released from six
  // cycles before to six cycles after the invalidation of its line is
  // offered. Both are placed at falling edges counted from the first beat,
  // so the sweep meets the kill cycle whatever the random stream.
  task automatic case_inval_at_last_beat();
    int unsigned earlier;
    $display("case: invalidation in the cycle of the last beat");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency   = 6;
    u_l2.max_latency   = 6;
    u_l2.steady        = 1;
    strict_after_inval = 1;
    earlier            = cover_kill_at_install;
    for (int lead = -6; lead <= 6; lead++) begin
      vaddr_t                 pc;
      logic [MissIdWidth-1:0] id;
      bit                     found;
      pc = 48'h0000_1a03_0000 + 48'(lead + 6) * 64;
      u_l2.hold_last = 1;
      redirect(pc);
      wait_burst_id(pc[PaWidth-1:6], id, found);
      if (found) wait_first_beat(id, found);
      if (!found) begin
        fail($sformatf("no first beat of line %h", pc[PaWidth-1:6]));
        u_l2.hold_last = 0;
        wait_idle();
        continue;
      end

      for (int step = 0; step <= 12; step++) begin
        @(negedge clk);
        if (step == 6) begin
          inval_queue.push_back(pc[PaWidth-1:6]);
          inval_store.push_back(1'b1);
        end
        if (step == 6 + lead) u_l2.hold_last = 0;
      end
      wait_idle();
      fetch_one(pc);
`ifndef FLU_GATE_LEVEL
      if (ways_holding(pc) != 1) begin
        fail($sformatf("line %h held in %0d ways", pc[PaWidth-1:6], ways_holding(pc)));
      end
`endif
    end
    u_l2.hold_last     = 0;
    u_l2.steady        = 0;
    strict_after_inval = 0;
    u_l2.min_latency   = 3;
    u_l2.max_latency   = 20;
`ifndef FLU_GATE_LEVEL
    $display("kills in the install cycle in the sweep: %0d", cover_kill_at_install - earlier);
    if (cover_kill_at_install == earlier) begin
      fail("no invalidation met the last beat of its line in the sweep");
    end
`endif
  endtask

  // fence.i while a prefetch of the stored line is between its read
  // address and its last beat
  task automatic case_fence_i_during_prefetch();
    $display("case: fence.i during a prefetch of the stored line");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 12;
    u_l2.max_latency = 12;
    for (int k = 0; k < 3; k++) begin
      vaddr_t pc;
      pc = 48'h0000_1b00_0000 + 48'(k) * 64;
      prefetch_queue.push_back(pc);
      wait_read(pc[PaWidth-1:6]);
      tick(k * 5);
      store_line(pc[PaWidth-1:6]);
      fence_pending = 1;
      redirect(pc);
      wait_idle();
      if (reads_of(pc[PaWidth-1:6]) != 2) begin
        fail($sformatf("line %h read %0d times around fence.i, expected 2", pc[PaWidth-1:6],
                       reads_of(pc[PaWidth-1:6])));
      end
    end
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
  endtask

  // The L2 holds the read address channel while the read of a line waits in
  // the AR register, and the line is invalidated or fence.i comes, before a
  // demand fetch of the line. The waiting read leaves after the kill and
  // brings the new bytes, so it must be the only burst of the line.
  task automatic case_kill_in_ar_register();
    $display("case: kill while the read waits in the AR register");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency   = 30;
    u_l2.max_latency   = 30;
    strict_after_inval = 1;
    for (int k = 0; k < 24; k++) begin
      vaddr_t      pc;
      bit          from_prefetch;
      bit          by_fence;
      int unsigned count;
      pc            = 48'h0000_1a02_0000 + 48'(k) * 64 + 48'(k % 2) * 32;
      from_prefetch = (k % 3) != 0;
      by_fence      = (k % 4) == 3;
      u_l2.hold_address = 1;
      tick(2);
      if (from_prefetch) begin
        prefetch_queue.push_back(pc);
      end else begin
        redirect(pc);
      end
      count = 0;
      while (!(ar_valid && (ar_addr[PaWidth-1:6] == pc[PaWidth-1:6])) && (count < 200)) begin
        tick();
        count++;
      end
      if (count >= 200) begin
        fail($sformatf("no read address of line %h", pc[PaWidth-1:6]));
      end
      tick(k % 3);
      store_line(pc[PaWidth-1:6]);
      if (by_fence) begin
        fence_pending = 1;
        redirect(pc);
      end else begin
        inval_queue.push_back(pc[PaWidth-1:6]);
        inval_store.push_back(1'b0);
        tick(3);
        redirect(pc);
      end
      tick(2 + k % 5);
      u_l2.hold_address = 0;
      wait_idle();
      if (reads_of(pc[PaWidth-1:6]) != 1) begin
        fail($sformatf("line %h read %0d times, expected 1", pc[PaWidth-1:6],
                       reads_of(pc[PaWidth-1:6])));
      end
    end
    strict_after_inval = 0;
    u_l2.min_latency   = 3;
    u_l2.max_latency   = 20;
  endtask

  // A redirect to a cached line meets the last beat of a fill of another
  // line, from several cycles before to several after, in the same set and
  // in another set. The hit must come back as fast as without the fill.
  task automatic case_redirect_at_fill();
    $display("case: redirect hit around the last beat of another fill");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 6;
    u_l2.max_latency = 6;
    u_l2.steady      = 1;
    for (int same_set = 0; same_set < 2; same_set++) begin
      for (int lead = -4; lead <= 4; lead++) begin
        vaddr_t                 target;
        vaddr_t                 other;
        logic [MissIdWidth-1:0] id;
        bit                     found;
        target = 48'h0000_1c00_0000 + 48'(same_set * 16 + lead + 4) * 64 + 48'd32;
        other  = 48'h0000_1c10_0000 + 48'(same_set * 16 + lead + 4) * 64 +
                 48'(same_set ? 0 : 2048);
        fetch_one(target);
        u_l2.hold_last = 1;
        redirect(other);
        wait_burst_id(other[PaWidth-1:6], id, found);
        if (found) wait_first_beat(id, found);
        if (!found) begin
          fail($sformatf("no first beat of line %h", other[PaWidth-1:6]));
          u_l2.hold_last = 0;
          wait_idle();
          continue;
        end
        for (int step = 0; step <= 12; step++) begin
          @(negedge clk);
          if (step == 4) u_l2.hold_last = 0;
          if (step == 4 + lead) begin
            redirect_req.pc           = target;
            redirect_req.redirect     = 1'b1;
            redirect_req.noncanonical = 1'b0;
            redirect_partial          = 0;
            redirect_pending          = 1;
          end
        end
        wait_idle();
        $display("  same set %0d, redirect %0d cycles from the last beat release: %0d cycles",
                 same_set, lead, last_redirect_latency);
        if (last_redirect_latency != 2) begin
          fail($sformatf("redirect hit %0d cycles from a fill took %0d cycles", lead,
                         last_redirect_latency));
        end
      end
    end
    u_l2.steady = 0;

    // A redirect to a cached line while the replay queue is full of
    // requests that wait for a miss
    u_l2.min_latency = 40;
    u_l2.max_latency = 40;
    for (int k = 0; k < 4; k++) begin
      vaddr_t      target;
      vaddr_t      other;
      int unsigned stalls;
      target = 48'h0000_1c20_0000 + 48'(k) * 64;
      other  = 48'h0000_1c30_0000 + 48'(k) * 256;
      fetch_one(target);
      redirect(other);
      fetch_run(other, 6);
      tick(12 + k);
      stalls = redirect_stalls;
      redirect(target);
      wait_idle();
      $display("  redirect behind a full replay queue: %0d cycles, held %0d cycles",
               last_redirect_latency, redirect_stalls - stalls);
      if ((last_redirect_latency != 2) || (redirect_stalls != stalls)) begin
        fail($sformatf("redirect hit behind a full replay queue held %0d cycles, took %0d",
                       redirect_stalls - stalls, last_redirect_latency));
      end
    end
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
  endtask

  // Two redirects in consecutive cycles while both beats of another line's
  // fill arrive, the first beat with the first redirect. After a fence.i
  // the target and the filled line both take way 0, so a write of either
  // beat in the second redirect's read cycle would take its data read.
  task automatic case_redirect_behind_held_beat();
    $display("case: redirect in the cycle after a redirect that held a beat");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 2;
    u_l2.max_latency = 2;
    u_l2.steady      = 1;
    for (int lead = -2; lead <= 2; lead++) begin
      vaddr_t                 target;
      vaddr_t                 other;
      logic [MissIdWidth-1:0] id;
      bit                     found;
      target = 48'h0000_1c40_0000 + 48'(lead + 2) * 128 + 48'd8;
      other  = 48'h0000_1c50_0000 + 48'(lead + 2) * 128 + 48'd64;
      fence_pending = 1;
      redirect(target);
      wait_idle();
      u_l2.hold = 1;
      redirect(other);
      wait_burst_id(other[PaWidth-1:6], id, found);
      if (!found) begin
        fail($sformatf("no read of line %h", other[PaWidth-1:6]));
        u_l2.hold = 0;
        wait_idle();
        continue;
      end
      tick(8);
      for (int step = -3; step <= 4; step++) begin
        @(negedge clk);
        if (step == 0) u_l2.hold = 0;
        if ((step == lead) || (step == lead + 1)) begin
          redirect_req.pc           = (step == lead) ? target - 48'd4 : target;
          redirect_req.redirect     = 1'b1;
          redirect_req.noncanonical = 1'b0;
          redirect_partial          = 0;
          redirect_pending          = 1;
        end
      end
      wait_idle();
      $display("  first redirect %0d cycles from the beat release: %0d cycles", lead,
               last_redirect_latency);
      if (last_redirect_latency != 2) begin
        fail($sformatf("redirect behind a redirect %0d cycles from a fill's beats took %0d cycles",
                       lead, last_redirect_latency));
      end
    end
    u_l2.steady      = 0;
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
  endtask

  // Four redirects to cached lines, one to three cycles apart, inside a run
  // of back-to-back beats of six prefetched lines. After a fence.i the
  // targets and the prefetched lines all take way 0 of their sets, so a
  // beat written in a redirect's read cycle would take its data read. Every
  // redirect window that shows must come 2 cycles after its request.
  task automatic case_redirect_in_beat_run();
    int unsigned stalled;
    $display("case: redirects inside a run of back-to-back beats");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 2;
    u_l2.max_latency = 2;
    u_l2.steady      = 1;
    stalled          = 0;
    for (int gap = 1; gap <= 3; gap++) begin
      for (int lead = 0; lead <= 3; lead++) begin
        vaddr_t      base;
        vaddr_t      target  [4];
        int unsigned ar_before;
        int unsigned windows_before;
        int unsigned waited;
        base = 48'h0000_1c60_0000 + 48'((gap * 4 + lead) * 4096);
        foreach (target[k]) begin
          target[k] = base + 48'(k * 64 + ((k + lead) % 2) * 32 + 4);
        end

        fence_pending = 1;
        foreach (target[k]) begin
          fetch_one(target[k]);
        end

        // Six prefetched lines wait in the L2 until the run starts
        u_l2.hold = 1;
        ar_before = ar_seen;
        for (int k = 0; k < 6; k++) begin
          prefetch_queue.push_back(base + 48'h800 + 48'(k * 64));
        end
        waited = 0;
        while ((ar_seen < ar_before + 6) && (waited < 200)) begin
          tick();
          waited++;
        end
        if (ar_seen < ar_before + 6) begin
          fail($sformatf("%0d of 6 prefetch reads sent", ar_seen - ar_before));
          u_l2.hold = 0;
          wait_idle();
          continue;
        end
        tick(4);

        worst_redirect_latency = 0;
        windows_before         = redirect_windows;
        for (int step = 0; step <= 20; step++) begin
          @(negedge clk);
          if (step == 0) u_l2.hold = 0;
          if (r_valid && !r_ready) stalled++;
          for (int j = 0; j < 4; j++) begin
            if (step == 2 + lead + j * gap) begin
              redirect_req.pc           = target[j];
              redirect_req.redirect     = 1'b1;
              redirect_req.noncanonical = 1'b0;
              redirect_partial          = 0;
              redirect_pending          = 1;
            end
          end
        end
        wait_idle();
        $display("  redirects %0d cycles apart from beat %0d: %0d windows, worst %0d cycles, last %0d cycles",
                 gap, lead + 1, redirect_windows - windows_before, worst_redirect_latency,
                 last_redirect_latency);
        if ((worst_redirect_latency != 2) || (last_redirect_latency != 2)) begin
          fail($sformatf("redirect %0d cycles apart in a run of beats took %0d cycles", gap,
                         worst_redirect_latency));
        end
      end
    end
    $display("  cycles with a beat held on the R channel: %0d", stalled);
    u_l2.steady      = 0;
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
  endtask

  // Six prefetched lines of the region at base wait in the L2 until a case
  // releases them as one run of beats
  task automatic hold_prefetch_run(vaddr_t base, output bit sent);
    int unsigned ar_before;
    int unsigned waited;
    u_l2.hold = 1;
    ar_before = ar_seen;
    for (int k = 0; k < 6; k++) begin
      prefetch_queue.push_back(base + 48'h800 + 48'(k * 64));
    end
    waited = 0;
    while ((ar_seen < ar_before + 6) && (waited < 200)) begin
      tick();
      waited++;
    end
    sent = ar_seen >= ar_before + 6;
    if (!sent) begin
      fail($sformatf("%0d of 6 prefetch reads sent", ar_seen - ar_before));
      u_l2.hold = 0;
      wait_idle();
    end
  endtask

  // Straddling redirects to cached lines in a run of back-to-back beats.
  // First, an invalidation of another line has its lookup near the
  // redirect's read, and the window must still bring its next parcel and
  // show 2 cycles after its request. Then the next line is missing, and
  // the next window, read again after its fill while the beats of other
  // lines go on, must show within 4 cycles of the fill's last beat. After a
  // fence.i every line takes way 0, so a beat written in either read cycle
  // would take the read.
  task automatic case_straddle_in_beat_run();
    $display("case: straddling redirects inside a run of back-to-back beats");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    u_l2.min_latency = 2;
    u_l2.max_latency = 2;
    u_l2.steady      = 1;
    for (int lead = -3; lead <= 1; lead++) begin
      for (int crossing = 0; crossing < 2; crossing++) begin
        vaddr_t      base;
        vaddr_t      target;
        bit          sent;
        int unsigned windows_before;
        int unsigned next_before;
        base   = 48'h0000_1d40_0000 + 48'(((lead + 3) * 2 + crossing) * 4096);
        target = base + (crossing ? 48'h3e : 48'h1e);
        fence_pending = 1;
        fetch_one(target);
        fetch_one(next_window(target));
        hold_prefetch_run(base, sent);
        if (!sent) continue;
        tick(4);
        worst_redirect_latency = 0;
        windows_before         = redirect_windows;
        next_before            = next_valid_seen;
        for (int step = 0; step <= 16; step++) begin
          @(negedge clk);
          if (step == 0) u_l2.hold = 0;
          if (step == 3) begin
            redirect_req.pc           = target;
            redirect_req.redirect     = 1'b1;
            redirect_req.noncanonical = 1'b0;
            redirect_partial          = 0;
            redirect_pending          = 1;
          end
          if (step == 3 + lead) begin
            inval_queue.push_back(line_addr_t'((base + 48'h1_0000) >> 6));
            inval_store.push_back(1'b0);
          end
        end
        wait_idle();
        $display("  invalidation %0d cycles from the redirect, next line %0d: %0d cycles, next parcel %0d",
                 lead, crossing, worst_redirect_latency, next_valid_seen - next_before);
        if ((redirect_windows != windows_before + 1) || (worst_redirect_latency != 2) ||
            (next_valid_seen != next_before + 1)) begin
          fail($sformatf("straddling redirect with an invalidation %0d cycles away took %0d cycles, next parcel %0d",
                         lead, worst_redirect_latency, next_valid_seen - next_before));
        end
      end
    end

    for (int round = 0; round < 8; round++) begin
      vaddr_t                 base;
      vaddr_t                 target;
      line_addr_t             next_line;
      bit                     sent;
      bit                     id_known;
      logic [MissIdWidth-1:0] id;
      longint unsigned        last_beat;
      longint unsigned        shown;
      base      = 48'h0000_1d50_0000 + 48'(round * 4096);
      target    = base + 48'h3e;
      next_line = line_addr_t'(next_window(target) >> 6);
      fence_pending = 1;
      fetch_one(target);
      hold_prefetch_run(base, sent);
      if (!sent) continue;
      redirect(target);
      fetch_run(target, 1);
      id_known  = 0;
      last_beat = 0;
      shown     = 0;
      for (int step = 0; step <= 60 && shown == 0; step++) begin
        @(negedge clk);
        if (step == 6) u_l2.hold = 0;
        if (ar_valid && ar_ready && (ar_addr[PaWidth-1:6] == next_line)) begin
          id       = ar_id;
          id_known = 1;
        end
        if (id_known && r_valid && r_ready && r_last && (r_id == id)) begin
          last_beat = cycle;
        end
        if ((last_beat != 0) && fetch_resp_valid && fetch_resp_ready &&
            (fetch_resp.window == next_window(target) >> WindowLsb)) begin
          shown = cycle;
        end
      end
      wait_idle();
      $display("  next line missing, round %0d: next window %0d cycles after its last beat", round,
               (shown != 0 && last_beat != 0) ? int'(shown - last_beat) : -1);
      if ((last_beat == 0) || (shown == 0) || (shown - last_beat > 4)) begin
        fail($sformatf("next window of a straddling redirect showed %0d cycles after its fill",
                       (shown != 0 && last_beat != 0) ? int'(shown - last_beat) : -1));
      end
    end
    u_l2.steady      = 0;
    u_l2.min_latency = 3;
    u_l2.max_latency = 20;
  endtask

  // Waits until no read address waits at the port and no burst is open, so
  // that no fill of a case lands after the next case's fence.i
  task automatic wait_reads_done();
    int unsigned count;
    count = 0;
    while ((ar_valid || (burst_busy.sum() with (int'(item)) != 0)) && (count < 2000)) begin
      tick();
      count++;
    end
    if (count >= 2000) begin
      fail("reads still open after 2000 cycles");
    end
  endtask

  // A prefetch of a ninth line of the next line's set of a straddling
  // redirect waits behind a read held in the AR register, and the hold is
  // released from 2 cycles before to 3 after the redirect is presented, so
  // that the victim choice falls around the redirect's F1 and F2 cycles.
  // The next line is the pseudo-LRU victim of its set. When the victim is
  // chosen in or after the cycle in which the redirect is taken, the
  // redirect must bring the next parcel 2 cycles after it is taken, and
  // neither it nor the request after it may read the next line again.
  task automatic case_straddle_next_victim();
    int unsigned earlier;
    int unsigned checked;
    $display("case: victim choice in the next line's set of a straddling redirect");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    earlier = cover_victim_at_straddle;
    checked = 0;
    for (int round = 0; round < 18; round++) begin
      int          lead;
      vaddr_t      base;
      vaddr_t      target;
      vaddr_t      next_pc;
      vaddr_t      ninth;
      line_addr_t  ninth_line;
      int unsigned reads_before;
      int unsigned next_before;
      int unsigned waited;
      lead       = int'(round % 6) - 2;
      base       = 48'h0000_1e00_0000 + 48'(round) * 48'h1_0000;
      target     = base + 48'h7fe;
      next_pc    = base + 48'h800;
      ninth      = next_pc + 48'h8000;
      ninth_line = line_addr_t'(ninth >> 6);

      // The next line is filled first and seven more lines of its set after
      // it, so the tree points at the next line
      wait_reads_done();
      fence_pending = 1;
      fetch_one(next_pc);
      for (int k = 1; k < IcWays; k++) begin
        fetch_one(next_pc + 48'(k) * 48'h1000);
      end
      fetch_one(base + 48'h7c0);

      // The ninth line's buffer waits behind another line's read in the AR
      // register
      u_l2.hold_address = 1;
      prefetch_queue.push_back(base + 48'h40);
      tick(8);
      ar_valid_at.delete(ninth_line);
      prefetch_queue.push_back(ninth);
      tick(8);

      reads_before = reads_of(next_pc[PaWidth-1:6]);
      next_before  = next_valid_seen;
      for (int step = 0; step <= 8; step++) begin
        @(negedge clk);
        if (step == 4) begin
          redirect_req.pc           = target;
          redirect_req.redirect     = 1'b1;
          redirect_req.noncanonical = 1'b0;
          redirect_partial          = 0;
          redirect_pending          = 1;
        end
        if (step == 5) begin
          req_queue.push_back('{pc: next_window(target), redirect: 1'b0, noncanonical: 1'b0});
        end
        if (step == 5 + lead) u_l2.hold_address = 0;
      end
      u_l2.hold_address = 0;
      wait_idle();
      waited = 0;
      while (!ar_valid_at.exists(ninth_line) && (waited < 200)) begin
        tick();
        waited++;
      end
      wait_reads_done();

      // The ninth line's victim was chosen the cycle before its read address
      // showed
      if (!ar_valid_at.exists(ninth_line)) begin
        fail($sformatf("no read address of line %h", ninth_line));
        continue;
      end
      $display("  victim chosen %0d cycles from the redirect taken: next line read %0d times, next parcel %0d, %0d cycles",
               longint'(ar_valid_at[ninth_line] - 1) - longint'(last_redirect_accepted),
               reads_of(next_pc[PaWidth-1:6]) - reads_before, next_valid_seen - next_before,
               last_redirect_latency);
      if (ar_valid_at[ninth_line] - 1 < last_redirect_accepted) continue;
      checked++;
      if ((reads_of(next_pc[PaWidth-1:6]) != reads_before) ||
          (next_valid_seen != next_before + 1) || (last_redirect_latency != 2)) begin
        fail($sformatf("victim chosen %0d cycles after a straddling redirect was taken: next line read %0d times more, next parcel %0d, %0d cycles",
                       ar_valid_at[ninth_line] - 1 - last_redirect_accepted,
                       reads_of(next_pc[PaWidth-1:6]) - reads_before,
                       next_valid_seen - next_before, last_redirect_latency));
      end
    end
    if (checked == 0) begin
      fail("no victim choice came after a straddling redirect was taken");
    end
`ifndef FLU_GATE_LEVEL
    $display("  victim choices due in a straddle's F1 or F2: %0d", cover_victim_at_straddle - earlier);
    if (cover_victim_at_straddle == earlier) begin
      fail("no victim choice was due in the next line's set in a straddle's F1 or F2");
    end
`endif
  endtask

  // A straddling redirect whose line comes slowly from the L2. Its next line
  // is either missing as well, and then installed long before the line, or
  // present. While the redirect waits, prefetches of eight more lines of
  // the next line's set take their victims one after another, so that the
  // tree reaches the next line's way. After the redirect is taken the next
  // line must be read only when it was missing, and once, and the straddling
  // window must bring its next parcel within 4 cycles of its line's last
  // beat.
  task automatic case_restart_line_held();
    $display("case: lines of a waiting straddling redirect under prefetches into the next set");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    for (int round = 0; round < 4; round++) begin
      bit          present;
      vaddr_t      base;
      vaddr_t      target;
      vaddr_t      next_pc;
      line_addr_t  line;
      line_addr_t  next_line;
      int unsigned next_reads;
      int unsigned next_before;
      int unsigned line_reads;
      int unsigned waited;
      int unsigned raced;
      present   = (round % 2) == 1;
      base      = 48'h0000_1f00_0000 + 48'(round) * 48'h10_0000;
      target    = base + 48'h7fe;
      next_pc   = base + 48'h800;
      line      = line_addr_t'(target >> 6);
      next_line = line_addr_t'(next_pc >> 6);

      // A full set of the next line's set, the next line in way 0 when it
      // is present
      wait_reads_done();
      fence_pending = 1;
      if (present) begin
        fetch_one(next_pc);
      end else begin
        fetch_one(next_pc + 48'h8000);
      end
      for (int k = 1; k < IcWays; k++) begin
        fetch_one(next_pc + 48'(k) * 48'h1000);
      end

      line_latency[line] = 200;
      next_reads  = reads_of(next_pc[PaWidth-1:6]);
      line_reads  = reads_of(target[PaWidth-1:6]);
      next_before = next_valid_seen;
      last_beat_at.delete(line);
      last_beat_at.delete(next_line);
      redirect(target);
      fetch_run(target, 1);

      // A missing next line is installed first
      waited = 0;
      while (!present && !last_beat_at.exists(next_line) && (waited < 100)) begin
        tick();
        waited++;
      end
      tick(4);

      // Eight prefetches into the next line's set, one victim at a time
      raced = 0;
      for (int k = 0; k < IcWays; k++) begin
        vaddr_t pc;
        pc = next_pc + 48'(k + 9) * 48'h1000;
        ar_valid_at.delete(line_addr_t'(pc >> 6));
        prefetch_queue.push_back(pc);
        waited = 0;
        while (!ar_valid_at.exists(line_addr_t'(pc >> 6)) && (waited < 60)) begin
          tick();
          waited++;
        end
        if (!last_beat_at.exists(line)) raced++;
        tick(2);
      end
      wait_idle();
      wait_reads_done();
      line_latency.delete(line);

      $display("  next line %0s: read %0d times after the redirect, next parcel %0d, window %0d cycles after the last beat, %0d prefetches while waiting",
               present ? "present" : "missing", reads_of(next_pc[PaWidth-1:6]) - next_reads,
               next_valid_seen - next_before,
               last_beat_at.exists(line) ? longint'(last_redirect_shown - last_beat_at[line]) : -1,
               raced);
      if (raced != IcWays) begin
        fail($sformatf("%0d of %0d prefetches came while the redirect waited", raced, IcWays));
      end
      if (reads_of(target[PaWidth-1:6]) != line_reads + 1) begin
        fail($sformatf("line %h read %0d times", line, reads_of(target[PaWidth-1:6]) - line_reads));
      end
      if ((reads_of(next_pc[PaWidth-1:6]) != next_reads + (present ? 0 : 1)) ||
          (next_valid_seen != next_before + 1) || !last_beat_at.exists(line) ||
          (last_redirect_shown - last_beat_at[line] > 4)) begin
        fail($sformatf("waiting straddling redirect, next line %0s: next line read %0d times, next parcel %0d, window %0d cycles after the last beat",
                       present ? "present" : "missing",
                       reads_of(next_pc[PaWidth-1:6]) - next_reads, next_valid_seen - next_before,
                       last_beat_at.exists(line) ? longint'(last_redirect_shown - last_beat_at[line]) : -1));
      end
    end
  endtask

  // A back-end restart to a straddling target whose two lines are present.
  // A prefetch of a ninth line of the target line's set, or of the next
  // line's set, waits behind a read held in the AR register, and the hold
  // is released from 3 cycles before to 2 after the restart's transfer
  // cycle, a cycle ahead of its flush and request. The line that the
  // restart needs is the pseudo-LRU victim of its set. Unless the ninth
  // line's read address was valid by the transfer cycle, the restart must
  // bring its window with the next parcel 2 cycles after its request is
  // taken, and neither line may be read again.
  task automatic case_victim_at_restart_transfer();
    int unsigned due;
    int unsigned checked;
    $display("case: victim choice in the transfer cycle of a back-end restart");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    due     = 0;
    checked = 0;
    for (int round = 0; round < 24; round++) begin
      bit          next_set;
      int          lead;
      vaddr_t      base;
      vaddr_t      target;
      vaddr_t      line_pc;
      vaddr_t      next_pc;
      vaddr_t      needed;
      vaddr_t      other;
      vaddr_t      ninth;
      vaddr_t      blocker;
      line_addr_t  ninth_line;
      line_addr_t  blocker_line;
      int unsigned line_reads;
      int unsigned next_reads;
      int unsigned next_before;
      int unsigned waited;
      longint      chosen;
      next_set     = (round % 2) == 1;
      lead         = int'((round / 2) % 6) - 3;
      base         = 48'h0000_2e00_0000 + 48'(round) * 48'h1_0000;
      target       = base + 48'h7fe;
      line_pc      = base + 48'h7c0;
      next_pc      = base + 48'h800;
      needed       = next_set ? next_pc : line_pc;
      other        = next_set ? line_pc : next_pc;
      ninth        = needed + 48'h8000;
      ninth_line   = line_addr_t'(ninth >> 6);
      blocker      = base + 48'h40;
      blocker_line = line_addr_t'(blocker >> 6);

      // The needed line is filled first and seven more lines of its set
      // after it, so the tree points at it
      wait_reads_done();
      fence_pending = 1;
      fetch_one(needed);
      for (int k = 1; k < IcWays; k++) begin
        fetch_one(needed + 48'(k) * 48'h1000);
      end
      fetch_one(other);

      // The ninth line's buffer waits behind another line's read in the AR
      // register
      u_l2.hold_address = 1;
      ar_sent_at.delete(blocker_line);
      prefetch_queue.push_back(blocker);
      tick(8);
      ar_valid_at.delete(ninth_line);
      prefetch_queue.push_back(ninth);
      tick(8);

      line_reads  = reads_of(line_pc[PaWidth-1:6]);
      next_reads  = reads_of(next_pc[PaWidth-1:6]);
      next_before = next_valid_seen;
      redirect_back = 1;
      for (int step = 0; step <= 8; step++) begin
        @(negedge clk);
        if (step == 4) begin
          redirect_req.pc           = target;
          redirect_req.redirect     = 1'b1;
          redirect_req.noncanonical = 1'b0;
          redirect_partial          = 0;
          redirect_pending          = 1;
        end
        if (step == 6) begin
          req_queue.push_back('{pc: next_window(target), redirect: 1'b0, noncanonical: 1'b0});
        end
        if (step == 6 + lead) u_l2.hold_address = 0;
      end
      u_l2.hold_address = 0;
      wait_idle();
      redirect_back = 0;
      waited = 0;
      while (!ar_valid_at.exists(ninth_line) && (waited < 200)) begin
        tick();
        waited++;
      end
      wait_reads_done();

      if (!ar_valid_at.exists(ninth_line) || !ar_sent_at.exists(blocker_line)) begin
        fail($sformatf("no read address of line %h or %h", ninth_line, blocker_line));
        continue;
      end

      // The ninth line could take its victim from the cycle in which the
      // held read transferred, and took it the cycle before its own read
      // address showed
      chosen = longint'(ar_valid_at[ninth_line] - 1) - longint'(last_back_restart);
      if (ar_sent_at[blocker_line] == last_back_restart) due++;
      $display("  %0s set: victim due %0d, chosen %0d cycles from the transfer: lines read %0d and %0d times, next parcel %0d, %0d cycles",
               next_set ? "next line's" : "target's",
               longint'(ar_sent_at[blocker_line]) - longint'(last_back_restart), chosen,
               reads_of(line_pc[PaWidth-1:6]) - line_reads, reads_of(next_pc[PaWidth-1:6]) - next_reads,
               next_valid_seen - next_before, last_redirect_latency);
      if (ar_valid_at[ninth_line] <= last_back_restart) continue;
      checked++;
      if ((reads_of(line_pc[PaWidth-1:6]) != line_reads) ||
          (reads_of(next_pc[PaWidth-1:6]) != next_reads) ||
          (next_valid_seen != next_before + 1) || (last_redirect_latency != 2) ||
          (last_redirect_accepted != last_back_restart + 1)) begin
        fail($sformatf("victim in the %0s set chosen %0d cycles from a restart's transfer: lines read %0d and %0d times more, next parcel %0d, %0d cycles",
                       next_set ? "next line's" : "target's", chosen,
                       reads_of(line_pc[PaWidth-1:6]) - line_reads,
                       reads_of(next_pc[PaWidth-1:6]) - next_reads,
                       next_valid_seen - next_before, last_redirect_latency));
      end
    end
    $display("  victim choices due in a transfer cycle: %0d, rounds checked: %0d", due, checked);
    if (due == 0) begin
      fail("no victim choice was due in a restart's transfer cycle");
    end
  endtask

  // Invalidation of a cached line around the data read of a fetch of it
  task automatic case_inval_at_data_read();
    int unsigned earlier;
    $display("case: invalidation in the data read of a window");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    earlier = cover_inval_at_data_read;
    for (int offset = 0; offset < 8; offset++) begin
      vaddr_t pc;
      pc = 48'h0000_1c00_0000 + 48'(offset) * 64;
      fetch_one(pc);
      if (offset < 4) begin
        inval_queue.push_back(pc[PaWidth-1:6]);
        inval_store.push_back(1'b1);
        tick(offset);
        redirect(pc);
      end else begin
        redirect(pc);
        tick(offset - 4);
        inval_queue.push_back(pc[PaWidth-1:6]);
        inval_store.push_back(1'b1);
      end
      fetch_run(pc, 2);
      wait_idle();
      fetch_one(pc);
    end
`ifndef FLU_GATE_LEVEL
    if (cover_inval_at_data_read == earlier) begin
      fail("no invalidation met the data read of its line");
    end
`endif
  endtask

  // A straddling window held in F3 while the line of its next parcel is
  // invalidated must leave without the next parcel
  task automatic case_next_line_inval();
    vaddr_t      pc;
    int unsigned earlier;
    int unsigned waited;
    $display("case: next line invalidated under a held straddling window");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    pc = 48'h0000_1d00_003e;
    fetch_one(pc);
    fetch_one(next_window(pc));
    fetch_one(pc);
    earlier    = next_valid_seen;
    ready_rate = 0;
    redirect(pc);
    waited = 0;
`ifndef FLU_GATE_LEVEL
    while (!(dut.u_f3.f3_valid_q && dut.u_f3.f3_resp_q.next_valid) && (waited < 100)) begin
`else
    while (!(fetch_resp_valid && fetch_resp.next_valid) && (waited < 100)) begin
`endif
      tick();
      waited++;
    end
    if (waited >= 100) begin
      fail("the straddling window did not reach F3 with its next parcel");
    end
    inval_queue.push_back(line_addr_t'(next_window(pc) >> 6));
    inval_store.push_back(1'b0);
    tick(6);
`ifndef FLU_GATE_LEVEL
    if (dut.u_f3.f3_resp_q.next_valid) begin
`else
    if (fetch_resp_valid && fetch_resp.next_valid) begin
`endif
      fail("the next parcel stayed valid after its line was invalidated");
    end
    ready_rate = 100;
    wait_idle();
    if (next_valid_seen != earlier) begin
      fail("a next parcel was delivered after its line was invalidated");
    end
  endtask

  task automatic case_axi_error();
    $display("case: AXI error response");
    set_context(PRIV_M, SATP_BARE, '0, '0);
    error_line[line_addr_t'(48'h0000_1700_0000>>6)] = 1;
    expect_fault(48'h0000_1700_0000, "RRESP error");
    error_line.delete(line_addr_t'(48'h0000_1700_0000 >> 6));
    fetch_one(48'h0000_1700_0000);
  endtask

  task automatic case_parity();
    logic        [PaWidth-1:0] pa;
    int                        way;
    ic_set_t                   set;
    int unsigned               tag_before;
    int unsigned               data_before;
    $display("case: tag and data parity");
`ifdef FLU_GATE_LEVEL
    $display("gate level: parity case left out, it flips bits inside the arrays");
`else
    set_context(PRIV_M, SATP_BARE, '0, '0);

    pa  = 48'h0000_1800_0280;
    set = pa[LineLsb+:IcSetWidth];
    fetch_one(pa);
    way = find_way(pa);
    if (way < 0) begin
      fail("line not cached for the tag parity case");
    end else begin
      tag_before = tag_errors_seen;
      flip_tag_bit(way, set, 3);
      fetch_one(pa);
      if (tag_errors_seen != tag_before + 1) begin
        fail("tag parity error not reported");
      end
    end

    pa  = 48'h0000_1800_02c0;
    set = pa[LineLsb+:IcSetWidth];
    fetch_one(pa);
    way = find_way(pa);
    if (way < 0) begin
      fail("line not cached for the data parity case");
    end else begin
      data_before = data_errors_seen;
      case (way)
        0: dut.u_store.g_way[0].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
        1: dut.u_store.g_way[1].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
        2: dut.u_store.g_way[2].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
        3: dut.u_store.g_way[3].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
        4: dut.u_store.g_way[4].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
        5: dut.u_store.g_way[5].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
        6: dut.u_store.g_way[6].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
        default:
        dut.u_store.g_way[7].g_half[0].u_data.g_64x256.g_column[0].u_macro.mem[set][77] ^= 1'b1;
      endcase
      fetch_one(pa);
      if (data_errors_seen != data_before + 1) begin
        fail("data parity error not reported");
      end
    end
`endif
  endtask

  task automatic case_reset_in_traffic();
    satp_t satp;
    $display("case: reset with a walk and a fill outstanding");
    satp = '{mode: SATP_SV39, asid: 16'd11, ppn: RootA + 44'h20};
    map_page(satp, 48'h0000_6100_0000, 44'h24000, 0, FlagsRx);
    map_page(satp, 48'h0000_6100_1000, 44'h24001, 0, FlagsRx);
    set_context(PRIV_S, SATP_SV39, 16'd11, satp.ppn);
    fetch_one(48'h0000_6100_0000);
    u_walker.min_latency = 40;
    u_walker.max_latency = 40;
    u_l2.min_latency     = 40;
    u_l2.max_latency     = 40;
    redirect(48'h0000_6100_0800);
    req_queue.push_back('{pc: 48'h0000_6100_1000, redirect: 1'b0, noncanonical: 1'b0});
    tick(15);
`ifndef FLU_GATE_LEVEL
    if (!(dut.u_miss.busy_q != '0 && dut.u_itlb.busy_q)) begin
      fail("reset case did not reach a walk and a fill in flight");
    end
`endif

    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    req_queue.delete();
    prefetch_queue.delete();
    redirect_pending     = 0;
    stopped              = 0;
    // Reset clears every valid bit without a broadcast
    foreach (owner_valid[s, w]) begin
      owner_valid[s][w] = 0;
    end
    u_walker.min_latency = 2;
    u_walker.max_latency = 10;
    u_l2.min_latency     = 3;
    u_l2.max_latency     = 20;
    tick(3);
    @(negedge clk);
    rst_n                  = 1'b1;

    // Access in the first cycle after reset
    ctx                    = ctx_next;
    fetch_req_valid        = 1'b1;
    fetch_req.ftq          = ftq_next;
    fetch_req.pc           = 48'h0000_6100_1040;
    fetch_req.carried      = 1'b0;
    fetch_req.redirect     = 1'b1;
    fetch_req.noncanonical = 1'b0;
    ftq_next               = ftq_inc(ftq_next, 1);
    wait_idle();
    fetch_one(48'h0000_6100_0840);
  endtask

  // The window past the hole is reached from below by a sequential request
  // marked non-canonical, or by a straddle whose next page the second ITLB
  // port would otherwise translate as the bottom of the upper half (Sv48) or
  // as page 0 (M mode)
  task automatic case_hole();
    satp_t       satp;
    int unsigned faults_before;
    int unsigned next_before;
    $display("case: fetch into the non-canonical hole");
    satp = '{mode: SATP_SV48, asid: 16'd13, ppn: RootB + 44'h40};
    map_page(satp, 48'h7fff_ffff_f000, 44'h25000, 0, FlagsRx);
    map_page(satp, 48'h8000_0000_0000, 44'h25001, 0, FlagsRx);
    set_context(PRIV_S, SATP_SV48, 16'd13, satp.ppn);
    fetch_one(48'h8000_0000_0000);
    fetch_one(48'h7fff_ffff_ffc0);

    faults_before = fault_seen;
    redirect(48'h7fff_ffff_ffc0);
    req_queue.push_back('{pc: 48'h7fff_ffff_ffe0, redirect: 1'b0, noncanonical: 1'b0});
    req_queue.push_back('{pc: 48'h8000_0000_0000, redirect: 1'b0, noncanonical: 1'b1});
    wait_idle();
    if (fault_seen != faults_before + 1) begin
      fail("sequential request past the hole gave no fault window");
    end

    next_before = next_fault_seen;
    fetch_one(48'h7fff_ffff_fffe);
    if (next_fault_seen != next_before + 1) begin
      fail("straddle into the hole under Sv48 gave no next-page fault");
    end

    set_context(PRIV_M, SATP_BARE, '0, '0);
    fetch_one(48'h0000_0000_0000);
    fetch_one(48'hffff_ffff_ffc0);
    next_before = next_fault_seen;
    fetch_one(48'hffff_ffff_fffe);
    if (next_fault_seen != next_before + 1) begin
      fail("straddle past 2^48 in M mode gave no next-page fault");
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    cfg                = '0;
    ctx                = '0;
    ctx_next           = '0;
    ftq_next           = '0;
    redirect_pending   = 0;
    fence_pending      = 0;
    sfence_pending     = 0;
    stopped            = 0;
    strict_after_inval = 0;
    cycle              = 0;
    last_progress      = 0;
    redirect_stalls    = 0;
    redirect_windows   = 0;
    foreach (owner_valid[s, w]) begin
      owner_valid[s][w] = 0;
      evict_count[s][w] = 0;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    tick(2);

    case_hits_and_misses();
    case_straddle();
    case_random(300);
    case_sv48();
    case_itlb_faults();
    case_itlb_replacement();
    case_sfence_during_walk();
    case_asid_alias();
    case_fence_i_during_fill();
    case_invalidation_race();
    case_install_races();
    case_kill_before_beat();
    case_fence_i_during_prefetch();
    case_kill_in_ar_register();
    case_redirect_at_fill();
    case_inval_at_data_read();
    case_next_line_inval();
    case_eviction_in_flight();
    case_buffers_full();
    case_axi_error();
    case_parity();
    case_inval_at_last_beat();
    case_reset_in_traffic();
    case_hole();
    case_redirect_behind_held_beat();
    case_redirect_in_beat_run();
    case_straddle_in_beat_run();
    case_straddle_next_victim();
    case_restart_line_held();
    case_victim_at_restart_transfer();

    $display("responses %0d, faults %0d, next parcels %0d, next faults %0d, evictions %0d",
             responses, fault_seen, next_valid_seen, next_fault_seen, evicts_seen);
    $display("misses %0d, walks %0d, reads %0d, tag errors %0d, data errors %0d", misses_seen,
             itlb_misses_seen, ar_seen, tag_errors_seen, data_errors_seen);
    // Accepted in cycle 1, valid in cycle 3, transferred at the end of it
    $display("shortest redirect to window: %0d cycles after acceptance", min_redirect_latency);
    if (min_redirect_latency != 2) begin
      fail("a redirect that hits did not return its window in cycle 3");
    end
`ifdef FLU_GATE_LEVEL
    $display("gate level: event counts, way counts and the in-flight check of the reset case left out");
`else
    $display("prefetch buffers %0d, overlapped demand misses %0d, waits for a buffer %0d",
             cover_prefetch_alloc, cover_shadow_miss, cover_wait_buffer);
    $display("lost reads %0d, killed buffers %0d, windows read again from F3 %0d", cover_lost_read,
             cover_kill, cover_rewind);
    $display("F2 misses in an install cycle %0d, tag reads in an install cycle %0d",
             cover_miss_at_install, cover_read_at_install);
    $display("kills in an install cycle %0d, invalidations in a data read %0d, evictions in a tag read %0d",
             cover_kill_at_install, cover_inval_at_data_read, cover_evict_at_tag_read);
    if (cover_kill_at_install == 0) begin
      fail("no invalidation met the last beat of its line");
    end
    if (cover_evict_at_tag_read == 0) begin
      fail("no eviction met the tag read of its way");
    end
`endif
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #(2 * WatchdogCycles);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
