// ============================================================================
// tb_top.sv
// Top-level testbench of the instruction front end
// ============================================================================

module tb_top;

  timeunit 1ns;
  timeprecision 1ps;

  import flu_pkg::*;
  import tb_pkg::*;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                    clk;
  logic                    rst_n;

  logic [RenameWidth-1:0]  rename_valid;
  rename_uop_t             rename_uop [RenameWidth];
  logic                    rename_ready;

  logic                    resolve_valid;
  logic                    resolve_ready;
  resolve_t                resolve;
  logic                    retire_valid;
  logic                    retire_ready;
  ftq_ptr_t                retire_ftq;
  logic                    redirect_valid;
  logic                    redirect_ready;
  redirect_t               redirect;

  logic                    walk_req_valid;
  logic                    walk_req_ready;
  walk_req_t               walk_req;
  logic                    walk_resp_valid;
  logic                    walk_resp_ready;
  walk_resp_t              walk_resp;

  logic                    axi_ar_valid;
  logic                    axi_ar_ready;
  logic [PaWidth-1:0]      axi_ar_addr;
  logic [MissIdWidth-1:0]  axi_ar_id;
  logic [7:0]              axi_ar_len;
  logic [2:0]              axi_ar_size;
  logic [1:0]              axi_ar_burst;
  logic [3:0]              axi_ar_cache;
  logic [2:0]              axi_ar_prot;
  logic                    axi_r_valid;
  logic                    axi_r_ready;
  logic [AxiDataWidth-1:0] axi_r_data;
  logic [MissIdWidth-1:0]  axi_r_id;
  logic [1:0]              axi_r_resp;
  logic                    axi_r_last;

  logic                    inval_valid;
  logic                    inval_ready;
  line_addr_t              inval_line;

  logic                    cfg_valid;
  logic                    cfg_ready;
  logic                    cfg_write;
  logic [CfgAddrWidth-1:0] cfg_addr;
  logic [CfgDataWidth-1:0] cfg_wdata;
  logic                    cfg_rvalid;
  logic [CfgDataWidth-1:0] cfg_rdata;

  event_t                  events;
  logic                    count_events;
  logic                    count_lookups_off;
  logic                    count_stepped;
  logic                    count_lookups_on;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  flu_top dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .rename_valid_o   (rename_valid),
    .rename_uop_o     (rename_uop),
    .rename_ready_i   (rename_ready),
    .resolve_valid_i  (resolve_valid),
    .resolve_ready_o  (resolve_ready),
    .resolve_i        (resolve),
    .retire_valid_i   (retire_valid),
    .retire_ready_o   (retire_ready),
    .retire_ftq_i     (retire_ftq),
    .redirect_valid_i (redirect_valid),
    .redirect_ready_o (redirect_ready),
    .redirect_i       (redirect),
    .walk_req_valid_o (walk_req_valid),
    .walk_req_ready_i (walk_req_ready),
    .walk_req_o       (walk_req),
    .walk_resp_valid_i(walk_resp_valid),
    .walk_resp_ready_o(walk_resp_ready),
    .walk_resp_i      (walk_resp),
    .axi_ar_valid_o   (axi_ar_valid),
    .axi_ar_ready_i   (axi_ar_ready),
    .axi_ar_addr_o    (axi_ar_addr),
    .axi_ar_id_o      (axi_ar_id),
    .axi_ar_len_o     (axi_ar_len),
    .axi_ar_size_o    (axi_ar_size),
    .axi_ar_burst_o   (axi_ar_burst),
    .axi_ar_cache_o   (axi_ar_cache),
    .axi_ar_prot_o    (axi_ar_prot),
    .axi_r_valid_i    (axi_r_valid),
    .axi_r_ready_o    (axi_r_ready),
    .axi_r_data_i     (axi_r_data),
    .axi_r_id_i       (axi_r_id),
    .axi_r_resp_i     (axi_r_resp),
    .axi_r_last_i     (axi_r_last),
    .inval_valid_i    (inval_valid),
    .inval_ready_o    (inval_ready),
    .inval_line_i     (inval_line),
    .cfg_valid_i      (cfg_valid),
    .cfg_ready_o      (cfg_ready),
    .cfg_write_i      (cfg_write),
    .cfg_addr_i       (cfg_addr),
    .cfg_wdata_i      (cfg_wdata),
    .cfg_rvalid_o     (cfg_rvalid),
    .cfg_rdata_o      (cfg_rdata),
    .events_o         (events)
  );

  // --------------------------------------------------------------------------
  // Models and drivers
  // --------------------------------------------------------------------------

  tb_backend backend (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .rename_valid_i  (rename_valid),
    .rename_uop_i    (rename_uop),
    .rename_ready_o  (rename_ready),
    .resolve_valid_o (resolve_valid),
    .resolve_ready_i (resolve_ready),
    .resolve_o       (resolve),
    .retire_valid_o  (retire_valid),
    .retire_ready_i  (retire_ready),
    .retire_ftq_o    (retire_ftq),
    .redirect_valid_o(redirect_valid),
    .redirect_ready_i(redirect_ready),
    .redirect_o      (redirect)
  );

  tb_l2 l2 (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .ar_valid_i (axi_ar_valid),
    .ar_ready_o (axi_ar_ready),
    .ar_addr_i  (axi_ar_addr),
    .ar_id_i    (axi_ar_id),
    .ar_len_i   (axi_ar_len),
    .ar_size_i  (axi_ar_size),
    .ar_burst_i (axi_ar_burst),
    .ar_cache_i (axi_ar_cache),
    .ar_prot_i  (axi_ar_prot),
    .r_valid_o  (axi_r_valid),
    .r_ready_i  (axi_r_ready),
    .r_data_o   (axi_r_data),
    .r_id_o     (axi_r_id),
    .r_resp_o   (axi_r_resp),
    .r_last_o   (axi_r_last)
  );

  tb_walker walker (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .req_valid_i  (walk_req_valid),
    .req_ready_o  (walk_req_ready),
    .req_i        (walk_req),
    .resp_valid_o (walk_resp_valid),
    .resp_ready_i (walk_resp_ready),
    .resp_o       (walk_resp)
  );

  tb_inval inval (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .valid_o (inval_valid),
    .ready_i (inval_ready),
    .line_o  (inval_line)
  );

  tb_cfg cfg (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .valid_o  (cfg_valid),
    .ready_i  (cfg_ready),
    .write_o  (cfg_write),
    .addr_o   (cfg_addr),
    .wdata_o  (cfg_wdata),
    .rvalid_i (cfg_rvalid),
    .rdata_i  (cfg_rdata)
  );

  tb_events event_counters (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .enable_i      (count_events),
    .lookups_off_i (count_lookups_off),
    .stepped_i     (count_stepped),
    .lookups_on_i  (count_lookups_on),
    .events_i      (events)
  );

  // --------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // --------------------------------------------------------------------------

  longint unsigned cycle;
  int unsigned     check_failures;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  longint unsigned progress_instructions;
  longint unsigned progress_cycle;

  initial begin
    cycle                 = 0;
    progress_instructions = 0;
    progress_cycle        = 0;
  end

  // A run ends after 20,000 cycles without a delivered instruction, or at
  // the cycle limit of the test
  always @(posedge clk) begin
    cycle++;
    if (backend.instructions != progress_instructions || !backend.enabled) begin
      progress_instructions = backend.instructions;
      progress_cycle        = cycle;
    end
    if (config_h != null && cycle > progress_cycle + 20000) begin
      backend.report();
      $fatal(1, "watchdog: test %s delivered no instruction for 20000 cycles, %0d of %0d delivered",
             config_h.test_name, backend.instructions, trace_h.records.size());
    end
    if (config_h != null && cycle > config_h.watchdog_cycles) begin
      backend.report();
      $fatal(1, "watchdog: test %s stopped after %0d cycles with %0d of %0d instructions delivered",
             config_h.test_name, cycle, backend.instructions, trace_h.records.size());
    end
  end

  // --------------------------------------------------------------------------
  // Port rules in and out of reset
  // --------------------------------------------------------------------------

  // The block leaves reset at the second rising edge after rst_n rises.
  // Until then no ready or valid output is high and the events are zero.
  int unsigned edges_since_release;
  int unsigned fence_fills_killed;

  initial begin
    edges_since_release = 0;
    fence_fills_killed  = 0;
  end

  function automatic void check_in_reset();
    if (redirect_ready === 1'b1 || resolve_ready === 1'b1 || retire_ready === 1'b1 || inval_ready === 1'b1 ||
        cfg_ready === 1'b1 || walk_resp_ready === 1'b1 || axi_r_ready === 1'b1) begin
      check_failures++;
      $error("a ready output is high while the block is in reset (redirect %b resolve %b retire %b inval %b cfg %b walk %b r %b, rst_n %b)",
             redirect_ready, resolve_ready, retire_ready, inval_ready, cfg_ready, walk_resp_ready, axi_r_ready, rst_n);
    end
    if (rename_valid !== '0 || walk_req_valid !== 1'b0 || axi_ar_valid !== 1'b0 || cfg_rvalid !== 1'b0 ||
        events !== '0) begin
      check_failures++;
      $error("a valid output or an event is not zero while the block is in reset");
    end
  endfunction

  // A flop that starts at a random value with its reset already low sees no
  // reset edge in simulation and clears at the first clock edge, so the
  // check starts at the second edge of each reset
  int unsigned edges_in_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (edges_in_reset > 0) check_in_reset();
      edges_in_reset++;
    end else begin
      edges_in_reset = 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release = 0;
    end else begin
      if (edges_since_release < 1000) edges_since_release++;
      if (edges_since_release <= 2) check_in_reset();
    end
  end

  // Bursts killed by invalidations and fence.i may be requested again. The
  // kill is applied at the falling edge after the transfer, once the L2
  // model has taken a request of the same edge. A fence.i also kills the
  // request valid at the AR port then. An invalidation kills it only with
  // the L2 model's strict_line_kill clear, because that request transfers
  // after the invalidation and reads the new bytes.
  bit              kill_line_due;
  bit              kill_all_due;
  longint unsigned kill_address;

  initial begin
    kill_line_due = 0;
    kill_all_due  = 0;
    kill_address  = 0;
  end

  always @(posedge clk) begin
    kill_line_due = 0;
    kill_all_due  = 0;
    if (rst_n && inval_valid && inval_ready) begin
      kill_line_due = 1;
      kill_address  = {inval_line, {LineLsb{1'b0}}};
    end
    if (rst_n && redirect_valid && redirect_ready && redirect.kind == RDR_FENCE_I) kill_all_due = 1;
  end

  always @(negedge clk) begin
    if (rst_n && kill_line_due) begin
      l2.kill_line(kill_address);
      if (axi_ar_valid && (64'(axi_ar_addr) >> LineLsb) == (kill_address >> LineLsb) && !l2.strict_line_kill) begin
        l2.kill_waiting_request();
      end
    end
    if (rst_n && kill_all_due) begin
      if (l2.outstanding.size() > 0) fence_fills_killed++;
      l2.kill_all();
      if (axi_ar_valid) l2.kill_waiting_request();
    end
  end

  // --------------------------------------------------------------------------
  // Transfers since the last reset
  // --------------------------------------------------------------------------

  // A walk response or R beat must answer a request made since the last
  // reset, and no request may come before the first redirect after it
  int unsigned edges_out_of_reset;
  bit          redirect_since_reset;
  int unsigned first_redirect_edge;
  bit          walk_since_reset;
  bit          burst_since_reset [MissBuffers];
  int unsigned stale_walk_responses;
  int unsigned stale_beats;
  int unsigned early_requests;

  initial begin
    stale_walk_responses = 0;
    stale_beats          = 0;
    early_requests       = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_out_of_reset   = 0;
      redirect_since_reset = 0;
      first_redirect_edge  = 0;
      walk_since_reset     = 0;
      foreach (burst_since_reset[i]) burst_since_reset[i] = 0;
    end else begin
      if (edges_out_of_reset < 1000) edges_out_of_reset++;
      if (redirect_valid && redirect_ready && !redirect_since_reset) begin
        redirect_since_reset = 1;
        first_redirect_edge  = edges_out_of_reset;
      end
      if (walk_resp_valid && walk_resp_ready) begin
        if (!walk_since_reset) stale_walk_responses++;
        walk_since_reset = 0;
      end
      if (walk_req_valid && walk_req_ready) begin
        if (!redirect_since_reset) early_requests++;
        walk_since_reset = 1;
      end
      if (axi_r_valid && axi_r_ready) begin
        if (!burst_since_reset[axi_r_id]) stale_beats++;
        else if (axi_r_last) burst_since_reset[axi_r_id] = 0;
      end
      if (axi_ar_valid && axi_ar_ready) begin
        if (!redirect_since_reset) early_requests++;
        burst_since_reset[axi_ar_id] = 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stretches of uop-cache lookups off and on
  // --------------------------------------------------------------------------

  // A stretch runs from a redirect transfer to the next redirect, a reset,
  // or a write that changes uop_cache_off while single_step is clear.
  // Lookups are off in it when the redirect sets single_step or
  // uop_cache_off was written at or before the redirect's edge. After such
  // a write a mispredict transfer starts the next stretch, because every
  // entry of its new path is allocated after the write.
  // Counting starts at the fourth edge after the transfer. The events of
  // old-path requests of the transfer cycle show at the first, and the two
  // more allow for a flush that is registered inside the block and for the
  // flushed entries allocated before a write, which may use either value.
  // Counting ends at the edge that ends the stretch, whose events come from
  // earlier requests.
  localparam int unsigned StretchMargin = 4;

  typedef enum int unsigned {
    StretchNone,
    StretchOn,
    StretchOff,
    StretchStep
  } stretch_e;

  stretch_e        stretch;
  int unsigned     stretch_edges;
  bit              uop_cache_off_written;

  // The first redirect after a reset with lookups on finds the uop cache
  // empty, so the entries of its path come from the legacy path and count
  // as misses. cold_armed holds until a uop of that path reaches rename,
  // and the check is made for each reset at the next reset or at the end.
  bit              cold_due;
  bit              cold_armed;
  bit              cold_delivered;
  longint unsigned cold_base;
  int unsigned     cold_starts;
  int unsigned     cold_counted;

  initial begin
    stretch               = StretchNone;
    stretch_edges         = 0;
    uop_cache_off_written = 0;
    cold_due              = 1;
    cold_armed            = 0;
    cold_delivered        = 0;
    cold_base             = 0;
    cold_starts           = 0;
    cold_counted          = 0;
    count_lookups_off     = 1'b0;
    count_stepped         = 1'b0;
    count_lookups_on      = 1'b0;
  end

  function automatic void close_cold_start();
    if (!cold_delivered) return;
    cold_starts++;
    if (event_counters.uop_cache_miss > cold_base) cold_counted++;
    cold_delivered = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_cold_start();
      stretch               = StretchNone;
      stretch_edges         = 0;
      uop_cache_off_written = 0;
      cold_due              = 1;
      cold_armed            = 0;
      count_lookups_off    <= 1'b0;
      count_stepped        <= 1'b0;
      count_lookups_on     <= 1'b0;
    end else begin
      // Cold start
      if (cold_armed && rename_valid[0] && rename_ready) begin
        cold_delivered = 1;
        cold_armed     = 0;
      end
      if (resolve_valid && resolve_ready && resolve.kind == RES_MISPREDICT) cold_armed = 0;

      // Disable bit
      if (cfg_valid && cfg_ready && cfg_write && cfg_addr == CFG_DISABLE) begin
        uop_cache_off_written = cfg_wdata[4];
        if ((stretch == StretchOff && !cfg_wdata[4]) || (stretch == StretchOn && cfg_wdata[4])) begin
          stretch = StretchNone;
        end
        if (cfg_wdata[4]) cold_armed = 0;
      end

      // Mispredict after a write that ended the stretch
      if (resolve_valid && resolve_ready && resolve.kind == RES_MISPREDICT && stretch == StretchNone) begin
        stretch       = uop_cache_off_written ? StretchOff : StretchOn;
        stretch_edges = 0;
      end

      // Redirect
      if (redirect_valid && redirect_ready) begin
        if (redirect.single_step) stretch = StretchStep;
        else if (uop_cache_off_written) stretch = StretchOff;
        else stretch = StretchOn;
        stretch_edges = 0;
        cold_armed    = cold_due && stretch == StretchOn;
        if (cold_armed) cold_base = event_counters.uop_cache_miss;
        cold_due      = 0;
      end

      if (stretch_edges < StretchMargin) stretch_edges++;
      count_lookups_off <= stretch_edges >= StretchMargin && stretch inside {StretchOff, StretchStep};
      count_stepped     <= stretch_edges >= StretchMargin && stretch == StretchStep;
      count_lookups_on  <= stretch_edges >= StretchMargin && stretch == StretchOn;
    end
  end

  // --------------------------------------------------------------------------
  // Line monitor and fault injection
  // --------------------------------------------------------------------------

  // Requests and beats of one watched line, and accepted invalidations, in
  // cycles of this monitor
  longint unsigned monitor_cycle;
  bit              watch_on;
  longint unsigned watch_address;
  bit              watch_id [MissBuffers];
  longint unsigned watch_requests[$];
  longint unsigned watch_beats[$];
  longint unsigned inval_accepted[$];
  longint unsigned redirect_accepted[$];

  initial begin
    monitor_cycle = 0;
    watch_on      = 0;
    watch_address = 0;
    foreach (watch_id[i]) watch_id[i] = 0;
  end

  always @(posedge clk) begin
    monitor_cycle++;
    if (rst_n) begin
      if (axi_ar_valid && axi_ar_ready && watch_on &&
          (64'(axi_ar_addr) >> LineLsb) == (watch_address >> LineLsb)) begin
        watch_requests.push_back(monitor_cycle);
        watch_id[axi_ar_id] = 1;
      end
      if (axi_r_valid && axi_r_ready && watch_id[axi_r_id]) begin
        watch_beats.push_back(monitor_cycle);
        if (axi_r_last) watch_id[axi_r_id] = 0;
      end
      if (inval_valid && inval_ready) inval_accepted.push_back(monitor_cycle);
      if (redirect_valid && redirect_ready) redirect_accepted.push_back(monitor_cycle);
    end
  end

  // One bit of the stored data or tag of every way of a set is flipped at
  // a falling edge, away from the array's own writes
  bit          inject_data;
  bit          inject_tag;
  int unsigned inject_set;
  int unsigned inject_bit;

  initial begin
    inject_data = 0;
    inject_tag  = 0;
    inject_set  = 0;
    inject_bit  = 0;
  end

  // The netlist has no arrays to reach, so a gate-level run leaves the
  // injection out and the parity test fails there
`ifndef FLU_GATE_LEVEL
  for (genvar way = 0; way < 8; way++) begin : g_inject
    for (genvar half = 0; half < 2; half++) begin : g_half
      always @(negedge clk) begin
        if (inject_data) begin
          dut.u_icache.u_store.g_way[way].g_half[half].u_data.g_64x256.g_column[0].u_macro.mem[inject_set][inject_bit] ^= 1'b1;
        end
      end
    end
    always @(negedge clk) begin
      if (inject_tag) dut.u_icache.u_store.g_tag[way].u_tag.mem_q[inject_set][inject_bit] ^= 1'b1;
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Test helpers
  // --------------------------------------------------------------------------

  function automatic void expect_true(bit condition, string message);
    if (!condition) begin
      check_failures++;
      $error("check failed: %s", message);
    end else begin
      $display("check passed: %s", message);
    end
  endfunction

  // Disable bits of the configuration register
  function automatic logic [CfgDataWidth-1:0] disable_word(cfg_t value);
    logic [CfgDataWidth-1:0] word;
    word    = '0;
    word[0] = value.l0_btb_off;
    word[1] = value.tage_off;
    word[2] = value.ind_off;
    word[3] = value.ras_off;
    word[4] = value.uop_cache_off;
    word[5] = value.loop_buffer_off;
    word[6] = value.fusion_off;
    word[7] = value.sp_tracker_off;
    word[8] = value.prefetch_off;
    return word;
  endfunction

  task automatic configure(cfg_t value);
    bit ok;
    logic [CfgDataWidth-1:0] readback;
    if (uop_cache_variant) begin
      value.uop_cache_off   = 1'b0;
      value.loop_buffer_off = 1'b1;
    end
    if (no_uop_cache_variant) value.uop_cache_off = 1'b1;
    cfg.write(CFG_DISABLE, disable_word(value), ok);
    expect_true(ok, "configuration write accepted");
    cfg.write(CFG_FUSE_DISABLE, {{(CfgDataWidth-7){1'b0}}, value.fuse_pair_off}, ok);
    expect_true(ok, "fusion configuration write accepted");
    cfg.read(CFG_DISABLE, readback, ok);
    expect_true(ok && readback == disable_word(value), "configuration reads back");
    cfg.read(CFG_ID, readback, ok);
    expect_true(ok && readback == 32'h464C_5501, "identification register reads 0x464C5501");
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_done();
    while (!backend.done) @(posedge clk);
  endtask

  // Instruction rate between the n-th deliveries of two marked PCs
  function automatic real mark_rate(longint unsigned begin_pc, longint unsigned end_pc, int unsigned n);
    int begin_index;
    int end_index;
    int seen_begin;
    int seen_end;
    begin_index = -1;
    end_index   = -1;
    seen_begin  = 0;
    seen_end    = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] == begin_pc && ++seen_begin == int'(n) && begin_index < 0) begin_index = i;
      if (backend.mark_hit_pc[i] == end_pc && ++seen_end == int'(n) && end_index < 0) end_index = i;
    end
    if (begin_index < 0 || end_index < 0 || backend.mark_cycle[end_index] <= backend.mark_cycle[begin_index]) begin
      return 0.0;
    end
    return real'(backend.mark_count[end_index] - backend.mark_count[begin_index]) /
           real'(backend.mark_cycle[end_index] - backend.mark_cycle[begin_index]);
  endfunction

  function automatic void load_program();
    string base;
    int    count;
    base  = config_h.program_base;
    count = memory_h.load({base, ".img"});
    expect_true(count > 0, $sformatf("memory image %s.img loaded (%0d words)", base, count));
    count = trace_h.load({base, ".trace"});
    expect_true(count > 0, $sformatf("trace %s.trace loaded (%0d records)", base, count));
    count = symbols_h.load({base, ".sym"});
    expect_true(count > 0, $sformatf("symbols %s.sym loaded (%0d)", base, count));
  endfunction

  // The reference model and the instruction-set simulator must agree on
  // which encodings are legal. Traps that depend on machine state (CSR
  // access, wfi with TW, ecall, ebreak) are left out.
  function automatic void model_against_trace();
    flu_ref_model_pkg::flu_ref_model model;
    int unsigned disagreements;
    model = new();
    disagreements = 0;
    foreach (trace_h.records[i]) begin
      tb_record record;
      flu_pkg::uop_t decoded;
      record = trace_h.records[i];
      if (record.trap && record.cause != 2) continue;
      decoded = flu_ref_model_pkg::flu_ref_model::decode(record.encoding, record.pc);
      if (!record.trap && decoded.cls == CLS_FAULT) begin
        disagreements++;
        $error("model: pc %h encoding %h commits in the trace but decodes as illegal", record.pc, record.encoding);
      end
      if (!record.trap && record.written_register != 0 && decoded.cls != CLS_FAULT && decoded.cls != CLS_VSET &&
          decoded.dst != {(record.written_register >= 'h80) ? RC_FP : RC_INT, 6'(record.written_register & 'h1F)}) begin
        disagreements++;
        $error("model: pc %h encoding %h writes register %h in the trace, the model's destination is %h",
               record.pc, record.encoding, record.written_register, decoded.dst);
      end
      if (record.trap && decoded.cls != CLS_FAULT && decoded.cls != CLS_SYSTEM && decoded.cls != CLS_VALU &&
          decoded.cls != CLS_VMEM) begin
        disagreements++;
        $error("model: pc %h encoding %h traps as illegal in the trace but decodes as legal",
               record.pc, record.encoding);
      end
    end
    expect_true(disagreements == 0, "reference model agrees with the trace on legality and destinations");
  endfunction

  function automatic logic [31:0] vector_encoding(logic [5:0] funct6, bit vm, logic [4:0] vs2,
                                                  logic [4:0] vs1, logic [2:0] funct3, logic [4:0] vd);
    return {funct6, vm, vs2, vs1, funct3, vd, 7'b1010111};
  endfunction

  // Crack counts of the common cases against the table of the
  // specification, at LMUL 1, 2, 4 and 8 and SEW 32
  function automatic void model_counts();
    flu_ref_model_pkg::flu_ref_model model;
    flu_pkg::uop_t uops[$];
    int unsigned   mismatches;
    string         names  [11] = '{"plain", "plain masked", "macc masked", "widen", "narrow", "cmp",
                                   "red", "gather", "slideup", "slide1up", "compress"};
    int            counts [11][4] = '{'{1, 2, 4, 8}, '{2, 4, 8, 16}, '{2, 4, 8, 16}, '{2, 4, 8, -1},
                                      '{2, 4, 8, -1}, '{1, 2, 4, 8}, '{1, 2, 4, 8}, '{2, 6, 20, 72},
                                      '{2, 5, 14, 44}, '{2, 5, 11, 23}, '{2, 5, 14, 44}};
    logic [31:0]   encodings [11];
    model      = new();
    mismatches = 0;
    encodings[0]  = vector_encoding(6'b000000, 1, 5'd16, 5'd24, 3'b000, 5'd8);
    encodings[1]  = vector_encoding(6'b000000, 0, 5'd16, 5'd24, 3'b000, 5'd8);
    encodings[2]  = vector_encoding(6'b101101, 0, 5'd16, 5'd24, 3'b010, 5'd8);
    encodings[3]  = vector_encoding(6'b110001, 1, 5'd8, 5'd24, 3'b010, 5'd16);
    encodings[4]  = vector_encoding(6'b101100, 1, 5'd16, 5'd24, 3'b000, 5'd8);
    encodings[5]  = vector_encoding(6'b011000, 1, 5'd16, 5'd24, 3'b000, 5'd1);
    encodings[6]  = vector_encoding(6'b000000, 1, 5'd16, 5'd2, 3'b010, 5'd1);
    encodings[7]  = vector_encoding(6'b001100, 1, 5'd16, 5'd24, 3'b000, 5'd8);
    encodings[8]  = vector_encoding(6'b001110, 1, 5'd16, 5'd5, 3'b100, 5'd8);
    encodings[9]  = vector_encoding(6'b001110, 1, 5'd16, 5'd5, 3'b110, 5'd8);
    encodings[10] = vector_encoding(6'b010111, 1, 5'd16, 5'd1, 3'b010, 5'd8);
    foreach (encodings[c]) begin
      for (int lmul = 0; lmul < 4; lmul++) begin
        vtype_t vtype;
        int     expected;
        vtype       = '0;
        vtype.vsew  = 3'd2;
        vtype.vlmul = 3'(lmul);
        vtype.vta   = (c != 1);
        vtype.vma   = (c != 1);
        model.expand(encodings[c], 64'h8000_0000, vtype, uops);
        expected = counts[c][lmul];
        if (expected < 0 ? !(uops.size() == 1 && uops[0].cls == CLS_FAULT) : uops.size() != expected) begin
          mismatches++;
          $error("model: %s at LMUL %0d gives %0d uops, the specification %0d", names[c], 1 << lmul,
                 uops.size(), expected);
        end
      end
    end
    expect_true(mismatches == 0, "reference model crack counts match the specification's table");
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  cfg_t settings;

  task automatic start_and_finish();
    backend.enabled = 1;
    wait_done();
  endtask

  // Straight-line code from the decoders at 4.5 instructions per cycle
  task automatic test_straight_ipc();
    real rate;
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("measure_begin"));
    backend.mark_pc.push_back(symbols_h.get("measure_end"));
    start_and_finish();
    rate = mark_rate(symbols_h.get("measure_begin"), symbols_h.get("measure_end"), 2);
    $display("result: straight_ipc %0.3f instructions per cycle (target 4.5)", rate);
    expect_true(rate >= 4.5, "legacy decode delivers at least 4.5 instructions per cycle");
  endtask

  // Mispredict to first correct-path uop on an I-cache hit
  task automatic test_mispredict_latency();
    int unsigned measured;
    int unsigned worst;
    longint unsigned warm_count;
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("warm_done"));
    start_and_finish();

    // Redirects of the first eight iterations may miss in the I-cache
    warm_count = mark_count_of(symbols_h.get("warm_done"), 8);
    measured   = 0;
    worst      = 0;
    foreach (backend.latency_target[i]) begin
      if (warm_count != 0 && backend.latency_instructions[i] > warm_count &&
          (backend.latency_target[i] == symbols_h.get("hit_target") ||
           backend.latency_target[i] == symbols_h.get("straddle_target"))) begin
        measured++;
        if (backend.latency[i] > worst) worst = backend.latency[i];
      end
    end
    $display("result: %0d warm mispredicts to the marked targets, worst %0d cycles (limit 9)",
             measured, worst);
    expect_true(measured >= 4, $sformatf("%0d measured redirects to marked targets", measured));
    expect_true(worst <= 9 && measured > 0, "mispredict reaches rename within 9 cycles on an I-cache hit");
  endtask

  function automatic longint unsigned mark_cycle_of(longint unsigned pc, int unsigned n);
    int unsigned seen;
    seen = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] == pc && ++seen == n) return backend.mark_cycle[i];
    end
    return 0;
  endfunction

  function automatic longint unsigned mark_count_of(longint unsigned pc, int unsigned n);
    int unsigned seen;
    seen = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] == pc && ++seen == n) return backend.mark_count[i];
    end
    return 0;
  endfunction

  // The predictor learns nothing during its table sweep after reset, and the
  // entries it holds back then are trained only once the sweep ends. A
  // program started before BP_READY is still cold at its tenth iteration.
  task automatic wait_bp_ready();
    bit                      ok;
    logic [CfgDataWidth-1:0] status;
    int unsigned             polls;
    status = '0;
    polls  = 0;
    do begin
      cfg.read(CFG_STATUS, status, ok);
      polls++;
    end while (ok && !status[1] && polls < 1000);
    expect_true(ok && status[1], "predictor reports BP_READY before the program starts");
  endtask

  // Cycles per taken jump in a warm chain of jumps, over 50 iterations
  task automatic test_taken_branch(bit main_btb);
    real             per_jump;
    longint unsigned first;
    longint unsigned final_cycle;
    settings.l0_btb_off      = main_btb;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    wait_bp_ready();
    backend.mark_pc.push_back(symbols_h.get("chain_begin"));
    start_and_finish();
    first       = mark_cycle_of(symbols_h.get("chain_begin"), 11);
    final_cycle = mark_cycle_of(symbols_h.get("chain_begin"), 61);
    per_jump    = 0.0;
    if (first != 0 && final_cycle > first) begin
      per_jump = real'(final_cycle - first) / real'(50 * symbols_h.get("chain_taken"));
    end
    $display("result: %s %0.3f cycles per taken jump (limit %0d)", main_btb ? "main BTB" : "L0 BTB",
             per_jump, main_btb ? 2 : 1);
    expect_true(per_jump > 0.0 && per_jump <= (main_btb ? 2.0 : 1.0),
                main_btb ? "taken branch costs one bubble on a main BTB hit"
                         : "taken branch costs no bubble on an L0 hit");
  endtask

  // Fault uops and traps checked by the back end against the trace
  task automatic test_program_only();
    configure(settings);
    start_and_finish();
  endtask

  // The trace must hold a 32-bit instruction across a window boundary and a
  // fetch page fault of one across a page boundary, tval on the second page
  task automatic test_straddle_fault();
    int unsigned window_straddles;
    int unsigned page_straddles;
    configure(settings);
    start_and_finish();
    window_straddles = 0;
    page_straddles   = 0;
    foreach (trace_h.records[i]) begin
      tb_record record;
      record = trace_h.records[i];
      if (!record.trap && record.length() == 4 && record.pc[4:1] == 4'hF && record.pc[11:5] != 7'h7F) begin
        window_straddles++;
      end
      if (record.trap && record.cause == 12 && record.pc[11:0] == 12'hFFE && record.tval == record.pc + 2) begin
        page_straddles++;
      end
    end
    expect_true(window_straddles > 0, "a 32-bit instruction straddling two windows was delivered");
    expect_true(page_straddles == 1, "one fetch page fault at a page straddle, tval on the second page");
    expect_true(backend.instructions == trace_h.records.size(), "every record of the trace delivered");
  endtask

  // The same virtual PC must run different code under two ASIDs
  task automatic test_asid_switch();
    int unsigned     first_asid     [longint unsigned];
    logic [31:0]     first_encoding [longint unsigned];
    int unsigned     aliased;
    int unsigned     switches;
    int unsigned     asid;
    configure(settings);
    start_and_finish();
    aliased  = 0;
    switches = 0;
    asid     = 0;
    foreach (trace_h.records[i]) begin
      tb_record record;
      record = trace_h.records[i];
      if ((record.flags & TraceSatp) != 0) begin
        switches++;
        asid = int'(record.satp[59:44]);
      end
      if (record.priv == 3 || record.trap) continue;
      if (!first_asid.exists(record.pc)) begin
        first_asid[record.pc]     = asid;
        first_encoding[record.pc] = record.encoding;
      end else if (first_asid[record.pc] != asid && first_encoding[record.pc] != record.encoding) begin
        aliased++;
      end
    end
    expect_true(switches >= 6, $sformatf("%0d satp writes in the trace", switches));
    expect_true(aliased > 0, $sformatf("%0d deliveries of other code at a virtual PC under another ASID", aliased));
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Fill outstanding at fence.i of the same line. On the first pass the
  // cold predictor runs fetch past the fence.i into the patched line, whose
  // burst the L2 holds until the fence.i redirect has been sent, so the
  // case does not depend on the L2 latency drawn.
  task automatic test_fence_i();
    longint unsigned site;
    int unsigned     held;
    int unsigned     met_line;
    config_h.l2_latency_min = 60;
    config_h.l2_latency_max = 120;
    site = symbols_h.get("patch_site");
    backend.hold_kinds[RDR_FENCE_I] = 1;
    l2.hold_address = site;
    l2.hold_valid   = 1;
    configure(settings);
    backend.enabled = 1;
    held     = 0;
    met_line = 0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        int unsigned sent;
        int unsigned waited;
        held++;
        waited = 0;
        while (l2.hold_valid && !l2.line_outstanding(site) && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        if (l2.hold_valid && l2.line_outstanding(site)) met_line++;
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
        l2.hold_valid = 0;
      end
      @(posedge clk);
    end
    l2.hold_valid = 0;
    expect_true(backend.redirects_sent >= 4, "fence.i redirects sent");
    $display("result: %0d fence.i redirects, %0d with the patched line's burst held, %0d met an outstanding burst",
             held, met_line, fence_fills_killed);
    expect_true(held == 3, "three fence.i redirects, each held");
    expect_true(met_line == 1, "the first fence.i was sent with the burst of the patched line outstanding");
    expect_true(fence_fills_killed > 0, "a fence.i met a fill in flight");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Return mispredicts after the deep repair
  task automatic test_ras_repair();
    int unsigned return_mispredicts;
    configure(settings);
    // The returns must be in the BTB before the deep mispredict, and the
    // tables are written only after the sweep that follows reset
    wait_bp_ready();
    start_and_finish();
    return_mispredicts = backend.mispredicts_after(symbols_h.get("deep_branch"), CF_RET);
    $display("result: %0d return mispredicts after the repaired branch", return_mispredicts);
    expect_true(backend.mispredicts_of(symbols_h.get("deep_branch")) >= 1, "deep branch was mispredicted");
    expect_true(return_mispredicts == 0, "returns predicted correctly after RAS repair");
  endtask

  // Reset while fills are outstanding, an access in the first cycle after
  // it, then a clean run of the program from its start
  task automatic test_reset_traffic();
    int unsigned waited;
    int unsigned sent_before;
    bit          busy_at_reset;
    config_h.l2_latency_min = 20;
    config_h.l2_latency_max = 60;

    // The block comes out of reset with every mechanism enabled and is
    // redirected in its first cycle, before any configuration write, so the
    // whole test runs with the reset configuration
    settings                    = '0;
    backend.model.fusion_on     = 1'b1;
    backend.model.sp_tracker_on = 1'b1;
    configure(settings);
    backend.enabled = 1;
    // The program stays in the I-cache, so its lines are invalidated until
    // a refill is in flight
    repeat (150 + (config_h.next(StreamTest) % 200)) @(posedge clk);
    waited = 0;
    while (l2.outstanding.size() == 0 && !walker.busy && waited < 2000) begin
      if (waited % 32 == 0 && inval.idle()) begin
        for (longint unsigned address = symbols_h.get("_start"); address <= symbols_h.get("trap_vector");
             address += 64) begin
          inval.push(address);
        end
      end
      @(posedge clk);
      waited++;
    end
    busy_at_reset = l2.outstanding.size() > 0 || walker.busy;
    $display("reset at cycle %0d with %0d bursts outstanding and walker busy %0d", cycle,
             l2.outstanding.size(), walker.busy);
    expect_true(busy_at_reset, "reset met a burst or a walk in flight");

    backend.enabled = 0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    backend.restart();
    backend.enabled = 1;
    sent_before = inval.sent;
    rst_n <= 1'b1;
    @(posedge clk);
    inval.push(symbols_h.get("_start") + 64'h400);
    wait_done();
    expect_true(backend.reset_first_offer_cycle == backend.reset_release_cycle + 1,
                "redirect offered in the first cycle after reset");
    expect_true(inval.sent == sent_before + 1, "invalidation offered in the first cycle after reset taken");
  endtask

  // Reset under Sv48 while a walk and a burst are both in flight, a
  // redirect in the first cycle after reset, then a clean run from the start
  task automatic test_reset_walk();
    int unsigned waited;
    int unsigned walks_before;
    int unsigned bursts_at_reset;
    bit          walk_at_reset;
    longint unsigned code_line;
    config_h.walk_latency_min = 60;
    config_h.walk_latency_max = 100;
    config_h.l2_latency_min   = 40;
    config_h.l2_latency_max   = 120;

    // The block comes out of reset with every mechanism enabled, so the
    // whole test runs with the reset configuration
    settings                    = '0;
    config_h.fusion_on          = 1'b1;
    config_h.sp_tracker_on      = 1'b1;
    backend.model.fusion_on     = 1'b1;
    backend.model.sp_tracker_on = 1'b1;
    backend.hold_kinds[RDR_SFENCE_VMA] = 1;
    configure(settings);
    backend.enabled = 1;

    // At each sfence.vma the translated line is invalidated and its refill
    // held in the L2, so that the walk after the flush meets the burst
    code_line = symbols_h.get("page_code");
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        int unsigned sent;
        l2.hold_address = code_line;
        l2.hold_valid   = 1;
        invalidate(code_line);
        waited = 0;
        while (!l2.line_outstanding(code_line) && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
        waited = 0;
        while (!(walker.busy && l2.outstanding.size() > 0) && waited < 400) begin
          @(posedge clk);
          waited++;
        end
        if (walker.busy && l2.outstanding.size() > 0) break;
        l2.hold_valid = 0;
      end
      @(posedge clk);
    end
    walk_at_reset   = walker.busy;
    bursts_at_reset = l2.outstanding.size();
    walks_before    = walker.walks;
    $display("result: reset at cycle %0d after %0d of %0d records, walker busy %0d, %0d bursts outstanding",
             cycle, backend.instructions, trace_h.records.size(), walk_at_reset, bursts_at_reset);
    expect_true(walk_at_reset && bursts_at_reset > 0, "reset met a walk and a burst in flight");

    backend.enabled = 0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    l2.hold_valid = 0;
    backend.hold_kinds[RDR_SFENCE_VMA] = 0;
    backend.restart();
    backend.instructions = 0;
    void'(memory_h.load({config_h.program_base, ".img"}));
    backend.enabled = 1;
    rst_n <= 1'b1;
    wait_done();
    $display("result: first redirect after reset taken at edge %0d, %0d walks after reset", first_redirect_edge,
             walker.walks - walks_before);
    expect_true(first_redirect_edge == 3, "redirect offered in the first cycle after reset taken at its end");
    expect_true(stale_walk_responses == 0 && stale_beats == 0,
                $sformatf("no walk response (%0d) or R beat (%0d) from before the reset taken",
                          stale_walk_responses, stale_beats));
    expect_true(early_requests == 0, "no walk or AR request before the first redirect after reset");
    expect_true(walker.walks > walks_before, "the program walked again after reset");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered after reset");
  endtask

  // Traps at stack adjustments that have not retired. The handler in the
  // program moves sp and runs a vector instruction, and its xret restarts
  // the adjustment, which must apply once.
  task automatic test_trap_sp_adjust();
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_pc.push_back(symbols_h.get("overflow_trap_site"));
    backend.trap_at_limit   = 6;
    backend.trap_handler_pc = symbols_h.get("trap_vector");
    configure(settings);
    start_and_finish();
    $display("result: %0d traps at adjustments, %0d handler instructions, %0d sync uops",
             backend.traps_injected, backend.handler_records, backend.sync_uops);
    expect_true(backend.traps_injected == 6, "six traps taken at unretired adjustments");
    // The handler holds seven instructions up to its mret
    expect_true(backend.handler_records == 6 * 7, "the handler ran in full after every trap");
    expect_true(backend.sync_uops > 0, "sync uops delivered");
    expect_true(backend.sp_delta_checks > 0, "stack delta of every uop compared with the model");
    expect_true(backend.instructions == trace_h.records.size(), "every record and handler instruction delivered");
  endtask

  // A page remapped to other code by the program, then sfence.vma. Each
  // flush is held so that fetch runs ahead into the old code first.
  task automatic test_sfence_remap();
    longint unsigned remap_page;
    logic [31:0]     seen [longint unsigned];
    int unsigned     changes;
    int unsigned     flushes;
    int unsigned     forms [4];
    int unsigned     ran_ahead;
    int unsigned     held;
    remap_page = symbols_h.get("remap_va") >> 12;
    backend.hold_kinds[RDR_SFENCE_VMA] = 1;
    configure(settings);
    backend.enabled = 1;
    ran_ahead = 0;
    held      = 0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        int unsigned sent;
        bit          old_code;
        held++;
        old_code = 0;
        repeat (40) begin
          @(posedge clk);
          for (int slot = 0; slot < RenameWidth; slot++) begin
            if (rename_valid[slot] && (64'(rename_uop[slot].pc) >> 12) == remap_page) old_code = 1;
          end
        end
        if (old_code) ran_ahead++;
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end
      @(posedge clk);
    end

    // Code at the remapped page changes after every flush
    changes = 0;
    flushes = 0;
    foreach (forms[i]) forms[i] = 0;
    foreach (trace_h.records[i]) begin
      tb_record record;
      record = trace_h.records[i];
      if (record.trap) continue;
      if (record.encoding[6:0] == 7'h73 && record.encoding[14:12] == 3'b000 &&
          record.encoding[31:25] == 7'b0001001) begin
        flushes++;
        forms[{record.encoding[19:15] != 5'd0, record.encoding[24:20] != 5'd0}]++;
      end
      if ((record.pc >> 12) == remap_page) begin
        if (seen.exists(record.pc) && seen[record.pc] != record.encoding) changes++;
        seen[record.pc] = record.encoding;
      end
    end
    $display("result: %0d sfence.vma (forms %0d %0d %0d %0d), %0d code changes at the remapped page, %0d flushes with the old code fetched ahead",
             flushes, forms[0], forms[1], forms[2], forms[3], changes, ran_ahead);
    expect_true(flushes >= 8 && held == flushes, "eight sfence.vma redirects, each held");
    expect_true(forms[0] > 0 && forms[1] > 0 && forms[2] > 0 && forms[3] > 0, "every sfence.vma operand form");
    expect_true(changes >= 7, "the code at the remapped page changed after each remap");
    expect_true(ran_ahead > 0, "old code of the remapped page reached rename behind a held sfence.vma");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Every fusion pair, stack adjustments, rebased accesses, sync uops and a
  // delta overflow. With restart set, the first adjustments at the two
  // marked sites are restarted once by a refetch taken at them.
  task automatic test_fusion_sp(bit restart);
    int unsigned kinds;
    if (restart) begin
      backend.refetch_at_pc.push_back(symbols_h.get("adjust_site"));
      backend.refetch_at_pc.push_back(symbols_h.get("overflow_site"));
      backend.refetch_at_limit = 6;
    end
    configure(settings);
    start_and_finish();
    kinds = 0;
    for (int kind = 1; kind < 8; kind++) if (backend.fused_kinds[kind] > 0) kinds++;
    $display("result: %0d fused pairs of %0d kinds, %0d sync uops, %0d refetches at adjustments",
             backend.fused_pairs, kinds, backend.sync_uops, backend.refetches_injected);
    expect_true(kinds == 7, $sformatf("all seven fusion pairs delivered fused (%0d kinds)", kinds));
    expect_true(backend.sync_uops > 0, "sync uops delivered");
    expect_true(backend.sp_delta_checks > 0, "stack delta of every uop compared with the model");
    if (restart) expect_true(backend.refetches_injected == 6, "six adjustments restarted by a refetch");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Code patched by the program. The store's bytes reach the L2 model when
  // the test applies them, and the refetch after the CSR write or fence.i
  // waits until the test releases it.
  //   0  write and invalidation 0 to 23 cycles after the store reaches
  //      rename, while the line is fetched ahead from the I-cache
  //   1  line invalidated and refetched with its old bytes held in the L2,
  //      then written, released and invalidated 0 to 7 cycles later
  //   2  as 1 with the refetch sent first, so that the correct-path fetch
  //      waits on the killed buffer and retries
  //   3  fence.i sent while a burst of the old bytes of the line is held
  task automatic test_patch(int unsigned mode);
    longint unsigned site;
    int unsigned     iteration;
    int unsigned     handled;
    int unsigned     fills_met;
    int unsigned     retried;
    int unsigned     met_fence;
    int unsigned     placement [3];
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    if (mode == 3) begin
      backend.hold_kinds[RDR_FENCE_I] = 1;
    end else begin
      backend.hold_kinds[RDR_CSR_REFETCH] = 1;
      backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    end
    if (mode != 0) begin
      config_h.l2_latency_min = 4;
      config_h.l2_latency_max = 4;
    end
    watch_address = site;
    watch_on      = 1;
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    iteration = 0;
    handled   = 0;
    fills_met = 0;
    retried   = 0;
    met_fence = 0;
    foreach (placement[i]) placement[i] = 0;
    while (!backend.done) begin
      if (backend.deferred_taken > handled) begin
        int unsigned     requests;
        int unsigned     sent;
        int unsigned     waited;
        longint unsigned request_cycle;
        handled++;
        case (mode)
          0: begin
            backend.apply_deferred_stores();
            repeat (iteration % 24) @(posedge clk);
            invalidate(site);
            backend.redirect_releases++;
          end
          1, 2, 3: begin
            l2.hold_valid   = 1;
            l2.hold_address = site;
            requests = watch_requests.size();
            invalidate(site);
            if (mode == 2) backend.redirect_releases++;
            waited = 0;
            while (watch_requests.size() == requests && waited < 400) begin
              @(posedge clk);
              waited++;
            end
            if (watch_requests.size() > requests) fills_met++;
            request_cycle = monitor_cycle;
            backend.apply_deferred_stores();
            requests = watch_requests.size();
            if (mode == 1) begin
              repeat (iteration % 3) @(posedge clk);
              l2.hold_valid = 0;
              repeat ((iteration / 3) % 8) @(posedge clk);
              invalidate(site);
              // Beats of the held burst before the invalidation
              begin
                int unsigned beats;
                beats = 0;
                foreach (watch_beats[i]) if (watch_beats[i] >= request_cycle && watch_beats[i] < inval_accepted[$]) beats++;
                placement[beats > 2 ? 2 : beats]++;
              end
              backend.redirect_releases++;
            end else if (mode == 2) begin
              invalidate(site);
              repeat (iteration % 6) @(posedge clk);
              l2.hold_valid = 0;
              waited = 0;
              while (watch_requests.size() == requests && waited < 400) begin
                @(posedge clk);
                waited++;
              end
              if (watch_requests.size() > requests) retried++;
            end else begin
              if (l2.line_outstanding(site)) met_fence++;
              sent = backend.redirects_sent;
              backend.redirect_releases++;
              while (backend.redirects_sent == sent && !backend.done) @(posedge clk);
              repeat (iteration % 6) @(posedge clk);
              l2.hold_valid = 0;
            end
          end
          default: ;
        endcase
        iteration++;
      end
      @(posedge clk);
    end
    l2.hold_valid = 0;
    $display("result: %0d patches, %0d fills of the old line held, %0d retried requests, %0d fence.i with the burst outstanding",
             handled, fills_met, retried, met_fence);
    if (mode == 1) begin
      $display("result: invalidations after 0, 1 and 2 beats of the held burst: %0d %0d %0d", placement[0],
               placement[1], placement[2]);
    end
    expect_true(handled >= 32, $sformatf("%0d code patches handled", handled));
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
    if (mode != 0) expect_true(fills_met * 2 >= handled, "a fill of the old line was in flight in half of the patches");
    if (mode == 1) expect_true(placement[0] > 0 && placement[1] > 0 && placement[2] > 0,
                               "invalidations before, between and after the beats of the fill");
    if (mode == 2) expect_true(retried * 2 >= handled, "the killed fetch requested the line again");
    if (mode == 3) expect_true(met_fence * 2 >= handled, "fence.i met the burst of its own line");
  endtask

  // The patched line invalidated in the cycle in which the last beat of its
  // refetch, which holds the old bytes, transfers. The beat is held until
  // the invalidation is offered, so both are valid from the same edge.
  task automatic test_inval_last_beat();
    longint unsigned site;
    int unsigned     handled;
    int unsigned     aligned;
    int unsigned     requested;
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    config_h.l2_latency_min = 4;
    config_h.l2_latency_max = 4;
    watch_address = site;
    watch_on      = 1;
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled   = 0;
    aligned   = 0;
    requested = 0;
    while (!backend.done) begin
      if (backend.deferred_taken > handled) begin
        int unsigned requests;
        int unsigned beats;
        int unsigned waited;
        int unsigned sent;
        handled++;

        // Refetch of the old bytes with its last beat held
        l2.hold_address    = site;
        l2.hold_last_valid = 1;
        requests = watch_requests.size();
        invalidate(site);
        waited = 0;
        while (watch_requests.size() == requests && waited < 400) begin
          @(posedge clk);
          waited++;
        end
        if (watch_requests.size() > requests) requested++;
        backend.apply_deferred_stores();
        beats  = watch_beats.size();
        waited = 0;
        while (watch_beats.size() == beats && waited < 400) begin
          @(posedge clk);
          waited++;
        end

        // Last beat and invalidation offered from the same edge
        @(posedge clk);
        sent = inval.sent;
        l2.hold_last_valid = 0;
        inval.push(site);
        waited = 0;
        while ((inval.sent == sent || watch_beats.size() < beats + 2) && waited < 400) begin
          @(posedge clk);
          waited++;
        end
        if (watch_beats.size() >= beats + 2 && inval_accepted[$] == watch_beats[beats+1]) aligned++;
        backend.redirect_releases++;
      end
      @(posedge clk);
    end
    l2.hold_last_valid = 0;
    $display("result: %0d patches, %0d refetches of the old line, %0d invalidations in the cycle of its last beat",
             handled, requested, aligned);
    expect_true(handled >= 32, $sformatf("%0d code patches handled", handled));
    expect_true(requested == handled, "the old line was requested again after every patch");
    expect_true(aligned * 2 >= handled, "the invalidation met the last beat in half of the patches");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  task automatic invalidate(longint unsigned address);
    int unsigned sent;
    sent = inval.sent;
    inval.push(address);
    while (inval.sent == sent) @(posedge clk);
    @(posedge clk);
  endtask

  // A demand fetch of a line that the L2 answers with SLVERR gets an
  // access-fault uop, taken by the back end as the trace's trap
  task automatic test_axi_error();
    memory_h.add_region(64'h4000_0000, 64'h1000);
    memory_h.set_line_error(64'h4000_0000);
    memory_h.set_line_error(64'h4000_0040);
    configure(settings);
    start_and_finish();
    $display("result: %0d error beats", l2.error_responses);
    expect_true(l2.error_responses > 0, "the L2 answered with error beats");
    expect_true(backend.instructions == trace_h.records.size(), "every record, the fetch faults included, delivered");
  endtask

  // SLVERR on the line that holds the first half of a straddling redirect
  // target, and on the line that holds the second half of a straddling
  // instruction reached in sequence. The fault uop of the second carries
  // the next-page tval.
  task automatic test_axi_error_straddle();
    int unsigned first_half;
    int unsigned second_half;
    memory_h.add_region(64'h3FFF_F000, 64'h3000);
    memory_h.set_line_error(64'h3FFF_FFC0);
    memory_h.set_line_error(64'h4000_1000);
    configure(settings);
    start_and_finish();
    first_half  = 0;
    second_half = 0;
    foreach (trace_h.records[i]) begin
      tb_record record;
      record = trace_h.records[i];
      if (record.trap && record.cause == 1 && record.pc == 64'h3FFF_FFFE && record.tval == record.pc) first_half++;
      if (record.trap && record.cause == 1 && record.pc == 64'h4000_0FFE && record.tval == 64'h4000_1000) begin
        second_half++;
      end
    end
    $display("result: %0d error beats, %0d faults at a first half and %0d at a second half in the trace",
             l2.error_responses, first_half, second_half);
    expect_true(first_half == 3 && second_half == 3, "three access faults of each kind in the trace");
    expect_true(l2.error_responses > 0, "the L2 answered with error beats");
    expect_true(backend.instructions == trace_h.records.size(), "every record, the fetch faults included, delivered");
  endtask

  // Parity errors injected into the data and the tags of two lines of the
  // second pass; the block must read them again and count the events
  task automatic test_parity();
    longint unsigned data_line;
    longint unsigned tag_line;
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("measure_end"));
    data_line = symbols_h.get("measure_begin") + 64'h500;
    tag_line  = symbols_h.get("measure_begin") + 64'h600;
    backend.enabled = 1;
    while (backend.mark_hit_pc.size() < 1 && !backend.done) @(posedge clk);
    @(negedge clk);
    inject_set  = int'((data_line >> LineLsb) & 63);
    inject_bit  = 2;
    inject_data = 1;
    @(negedge clk);
    inject_data = 0;
    inject_set  = int'((tag_line >> LineLsb) & 63);
    inject_bit  = 3;
    inject_tag  = 1;
    @(negedge clk);
    inject_tag  = 0;
    wait_done();
    repeat (10) @(posedge clk);
    $display("result: %0d data and %0d tag parity events", event_counters.data_parity_error,
             event_counters.tag_parity_error);
    expect_true(event_counters.data_parity_error > 0, "data parity error counted");
    expect_true(event_counters.tag_parity_error > 0, "tag parity error counted");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered after the parity errors");
  endtask

  // Code under Sv48; each sfence.vma is sent while a walk is outstanding
  task automatic test_sfence_walk();
    int unsigned met_walk;
    int unsigned handled;
    config_h.walk_latency_min = 40;
    config_h.walk_latency_max = 60;
    backend.hold_kinds[RDR_SFENCE_VMA] = 1;
    configure(settings);
    backend.enabled = 1;
    met_walk = 0;
    handled  = 0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        int unsigned waited;
        int unsigned sent;
        waited = 0;
        while (!walker.busy && waited < 300) begin
          @(posedge clk);
          waited++;
        end
        if (walker.busy) met_walk++;
        handled++;
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end
      @(posedge clk);
    end
    $display("result: %0d sfence.vma, %0d sent during a walk, %0d walks", handled, met_walk, walker.walks);
    expect_true(handled >= 6, "six sfence.vma redirects");
    expect_true(met_walk * 2 >= handled, "sfence.vma met an outstanding walk in half of the cases");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Vtype tags
  // --------------------------------------------------------------------------

  // Repeated restarts of one instruction at the head of an FTQ entry whose
  // four vsetvl wait in the uop queue. Each restart names the same entry,
  // because a trap-and-redirect rewinds the tail to the retire pointer. While
  // a restart is held, rename takes nothing until a vsetvl of that entry
  // shows at the port, so the vsetvl have left the sequencer when the flush
  // drops them. The run must still deliver the whole program.
  localparam int unsigned TagRestarts = 8;

  task automatic test_vsetvl_tags();
    int unsigned held;
    int unsigned queued;
    int unsigned same_entry;
    ftq_ptr_t    first_ftq;
    backend.refetch_at_pc.push_back(symbols_h.get("tag_site"));
    backend.refetch_at_limit        = TagRestarts;
    backend.hold_kinds[RDR_REFETCH] = 1;
    configure(settings);
    backend.enabled = 1;
    held       = 0;
    queued     = 0;
    same_entry = 0;
    first_ftq  = '0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        ftq_ptr_t    entry;
        bit          seen;
        int unsigned waited;
        int unsigned sent;
        entry = backend.redirect_queue[0].ftq;
        if (held == 0) first_ftq = entry;
        if (entry == first_ftq) same_entry++;
        held++;

        // The same trace record may be restarted again
        backend.injected_index.delete();

        // Groups without a vsetvl of the entry are taken by one-cycle ready
        // pulses, and the first one with it is held at the port
        config_h.rename_ready_percent = 0;
        seen   = 0;
        waited = 0;
        while (!seen && waited < 400) begin
          @(negedge clk);
          config_h.rename_ready_percent = 0;
          for (int slot = 0; slot < RenameWidth; slot++) begin
            if (rename_valid[slot] && rename_uop[slot].uop.cls == CLS_VSET && rename_uop[slot].ftq == entry) begin
              seen = 1;
            end
          end
          if (!seen && rename_valid != '0 && !rename_ready) config_h.rename_ready_percent = 100;
          waited++;
        end
        if (seen) queued++;
        config_h.rename_ready_percent = 100;
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end
      @(posedge clk);
    end
    $display("result: %0d restarts, %0d into the first entry, %0d with a vsetvl of the entry queued, %0d vtype returns",
             held, same_entry, queued, backend.vtype_returns_sent);
    expect_true(held == TagRestarts && backend.refetches_injected == TagRestarts,
                $sformatf("%0d restarts of the instruction at tag_site", TagRestarts));
    expect_true(same_entry == held, "every restart named the same FTQ entry");
    expect_true(queued == held, "a vsetvl of the restarted entry was queued at every restart");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Masked floating-point multiply-add
  // --------------------------------------------------------------------------

  // Crack lengths of the masked floating-point multiply-adds at LMUL 1/8 to
  // 8 against the specification's table, with no uop reading more than
  // three registers (v0 counted when vm is 0)
  function automatic void model_fma_counts();
    flu_ref_model_pkg::flu_ref_model model;
    flu_pkg::uop_t uops[$];
    int unsigned   mismatches;
    logic [2:0]    lmul_codes [7] = '{3'b101, 3'b110, 3'b111, 3'b000, 3'b001, 3'b010, 3'b011};
    int            counts     [2][7] = '{'{5, 5, 5, 5, 10, 20, 40}, '{5, 5, 5, 10, 20, 40, -1}};
    logic [31:0]   encodings  [2];
    model      = new();
    mismatches = 0;
    encodings[0] = vector_encoding(6'b101100, 0, 5'd24, 5'd16, 3'b001, 5'd8);
    encodings[1] = vector_encoding(6'b111100, 0, 5'd24, 5'd16, 3'b001, 5'd8);
    foreach (encodings[form]) begin
      foreach (lmul_codes[index]) begin
        vtype_t vtype;
        vtype       = '0;
        vtype.vlmul = lmul_codes[index];
        vtype.vsew  = (index < 3) ? 3'd0 : 3'd2;
        model.expand(encodings[form], 64'h8000_0000, vtype, uops);
        if (counts[form][index] < 0 ? !(uops.size() == 1 && uops[0].cls == CLS_FAULT)
                                    : uops.size() != counts[form][index]) begin
          mismatches++;
          $error("model: masked %s multiply-add at vlmul %b gives %0d uops, the specification %0d",
                 form == 0 ? "single-width" : "widening", lmul_codes[index], uops.size(), counts[form][index]);
        end
        foreach (uops[i]) begin
          int reads;
          reads = 0;
          for (int source = 0; source < 3; source++) if (uops[i].src[source].rclass != RC_NONE) reads++;
          if (uops[i].cls != CLS_FAULT && !uops[i].vec.vm) reads++;
          if (reads > 3) begin
            mismatches++;
            $error("model: uop %0d of a masked multiply-add reads %0d registers", i, reads);
          end
        end
      end
    end
    expect_true(mismatches == 0, "reference model cracks masked floating-point multiply-adds by the specification");
  endfunction

  // Every masked floating-point multiply-add, .vv and .vf, at LMUL 1 and 8,
  // and the widening ones at LMUL 1/2 to 4, each checked uop by uop
  // against the model by the back end
  task automatic test_masked_fma();
    int unsigned seen [64][8][2];
    int unsigned missing;
    int unsigned masked;
    vtype_t      vtype;
    model_fma_counts();
    configure(settings);
    start_and_finish();

    foreach (seen[f, l, scalar]) seen[f][l][scalar] = 0;
    masked = 0;
    vtype  = '0;
    foreach (trace_h.records[i]) begin
      tb_record    record;
      logic [31:0] encoding;
      record   = trace_h.records[i];
      encoding = record.encoding;
      if (!record.trap && encoding[6:0] == 7'h57 && (encoding[14:12] == 3'b001 || encoding[14:12] == 3'b101) &&
          (encoding[31:29] == 3'b101 || encoding[31:28] == 4'b1111) && !encoding[25]) begin
        seen[encoding[31:26]][vtype.vlmul][encoding[14]]++;
        masked++;
      end
      if ((record.flags & TraceVtype) != 0) vtype = flu_ref_model_pkg::flu_ref_model::vtype_from_csr(record.vtype);
    end
    missing = 0;
    for (int f = 6'b101000; f <= 6'b101111; f++) begin
      for (int scalar = 0; scalar < 2; scalar++) begin
        if (seen[f][3'b000][scalar] == 0 || seen[f][3'b011][scalar] == 0) missing++;
      end
    end
    for (int f = 6'b111100; f <= 6'b111111; f++) begin
      for (int scalar = 0; scalar < 2; scalar++) begin
        if (seen[f][3'b111][scalar] == 0 || seen[f][3'b000][scalar] == 0 || seen[f][3'b001][scalar] == 0 ||
            seen[f][3'b010][scalar] == 0) missing++;
      end
    end
    $display("result: %0d masked floating-point multiply-adds, %0d forms missing an LMUL", masked, missing);
    expect_true(missing == 0, "each masked form in .vv and .vf at every LMUL of the plan");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Walker model on tables built here, Sv39 and Sv48, every leaf size
  function automatic void walker_selfcheck();
    tb_page_tables sv39;
    tb_page_tables sv48;
    walk_req_t     request;
    walk_resp_t    response;
    int unsigned   failures;
    failures = 0;
    sv39 = new(memory_h, SATP_SV39, 64'h8f00_0000);
    sv39.map(64'h4000_0000, 64'h8001_0000, 0, PteV | PteR | PteX | PteA);
    sv39.map(64'h4020_0000, 64'h8020_0000, 1, PteV | PteX | PteA | PteU);
    sv39.map(64'h8000_0000, 64'h8000_0000, 2, PteV | PteX | PteG);
    request      = '0;
    request.satp = sv39.satp(16'd5);

    request.vpn = 36'h4_0000;
    response = walker.walk(request);
    if (response.ppn != 44'h80010 || response.level != 0 || !response.x || !response.a ||
        response.page_fault || response.access_fault) failures++;
    request.vpn = 36'h4_0213;
    response = walker.walk(request);
    if (response.ppn != 44'h80200 || response.level != 1 || !response.u || response.page_fault) failures++;
    request.vpn = 36'h8_0123;
    response = walker.walk(request);
    if (response.ppn != 44'h80000 || response.level != 2 || !response.g || response.a) failures++;
    request.vpn = 36'h4_0001;
    response = walker.walk(request);
    if (!response.page_fault) failures++;

    // Misaligned 2 MiB leaf
    sv39.map(64'h4040_0000, 64'h8030_1000, 1, PteV | PteX | PteA);
    request.vpn = 36'h4_0400;
    response = walker.walk(request);
    if (!response.page_fault) failures++;

    // Root outside memory
    request.satp.ppn = 44'h1000;
    response = walker.walk(request);
    if (!response.access_fault) failures++;

    sv48 = new(memory_h, SATP_SV48, 64'h8f10_0000);
    sv48.map(64'h7000_0000_0000, 64'h8001_0000, 0, PteV | PteX | PteA);
    sv48.map(64'h0080_0000_0000, 64'h0, 3, PteV | PteX | PteA);
    request.satp = sv48.satp(16'd9);
    request.vpn = 36'h7_0000_0000;
    response = walker.walk(request);
    if (response.ppn != 44'h80010 || response.level != 0 || response.page_fault) failures++;
    request.vpn = 36'h0_0801_2345;
    response = walker.walk(request);
    if (response.ppn != 44'h0 || response.level != 3 || response.page_fault) failures++;
    request.vpn = 36'h1_0000_0000;
    response = walker.walk(request);
    if (!response.page_fault) failures++;

    expect_true(failures == 0, $sformatf("walker model on testbench-built tables (%0d failures)", failures));
  endfunction

  // --------------------------------------------------------------------------
  // Uop sources by rename cycle
  // --------------------------------------------------------------------------

  localparam int SourceUopCache = 0;
  localparam int SourceLoop     = 1;
  localparam int SourceDecoder  = 2;
  localparam int SourceRom      = 3;

  // The event counts are kept under the back end's number of the cycle whose
  // port values they sit beside. The lines may lag the port by a cycle, so
  // every lookup below is widened by that lag.
  int unsigned uop_cache_at [longint unsigned];
  int unsigned loop_at      [longint unsigned];
  int unsigned decoder_at   [longint unsigned];
  int unsigned rom_at       [longint unsigned];

  always @(negedge clk) begin
    if (rst_n && !$isunknown(events)) begin
      if (events.uops_uop_cache != '0) uop_cache_at[backend.cycle + 1] = events.uops_uop_cache;
      if (events.uops_loop != '0) loop_at[backend.cycle + 1] = events.uops_loop;
      if (events.uops_decoder != '0) decoder_at[backend.cycle + 1] = events.uops_decoder;
      if (events.uops_rom != '0) rom_at[backend.cycle + 1] = events.uops_rom;
    end
  end

  function automatic longint unsigned uops_from(int source, longint unsigned first, longint unsigned final_cycle);
    longint unsigned total;
    total = 0;
    for (longint unsigned at = first; at <= final_cycle; at++) begin
      case (source)
        SourceUopCache: if (uop_cache_at.exists(at)) total += uop_cache_at[at];
        SourceLoop:     if (loop_at.exists(at)) total += loop_at[at];
        SourceRom:      if (rom_at.exists(at)) total += rom_at[at];
        default:        if (decoder_at.exists(at)) total += decoder_at[at];
      endcase
    end
    return total;
  endfunction

  function automatic bit source_near(int source, longint unsigned at);
    return uops_from(source, (at > 0) ? at - 1 : 0, at + 1) > 0;
  endfunction

  // Deliveries of a marked PC whose cycle shows uops of the source
  function automatic int unsigned marks_from(int source, longint unsigned pc);
    int unsigned count;
    count = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] == pc && source_near(source, backend.mark_cycle[i])) count++;
    end
    return count;
  endfunction

  function automatic int unsigned marks_of(longint unsigned pc);
    int unsigned count;
    count = 0;
    foreach (backend.mark_hit_pc[i]) if (backend.mark_hit_pc[i] == pc) count++;
    return count;
  endfunction

  function automatic void expect_uop_cache_delivered();
    $display("result: %0d uops from the uop cache, %0d from the decoders, %0d replayed", event_counters.uops_uop_cache,
             event_counters.uops_decoder, event_counters.uops_loop);
    expect_true(event_counters.uops_uop_cache > 0, "the uop cache delivered uops to rename");
  endfunction

  // --------------------------------------------------------------------------
  // Uop-cache tests
  // --------------------------------------------------------------------------

  // Rename slots filled by a hot loop over 20,000 cycles from the 500th
  // iteration, with the share of the source that must deliver it. Without
  // fill_target the fill is only reported.
  task automatic test_hot_loop_from(int source, bit uop_cache_on, bit loop_buffer_on, bit fill_target = 1);
    longint unsigned head;
    int              first;
    int              final_index;
    int              heads;
    real             fill;
    real             share;
    longint unsigned slots;
    string           source_name;
    string           target_text;
    settings.uop_cache_off   = !uop_cache_on;
    settings.loop_buffer_off = !loop_buffer_on;
    configure(settings);
    head = symbols_h.get("loop_head");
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
    share = 0.0;
    if (first >= 0 && final_index > first) begin
      slots = backend.mark_slots[final_index] - backend.mark_slots[first];
      fill  = real'(slots) / real'(backend.mark_cycle[final_index] - backend.mark_cycle[first]);
      share = real'(uops_from(source, backend.mark_cycle[first] + 1, backend.mark_cycle[final_index])) / real'(slots);
    end
    source_name = (source == SourceLoop) ? "loop buffer" : "uop cache";
    if (fill_target) target_text = "target 5.6";
    else target_text = "no target";
    $display("result: %s fills %0.3f of 6 rename slots per cycle (%s), %0.3f of them from the %s",
             config_h.test_name, fill, target_text, share, source_name);
    expect_true(final_index > first && first >= 0, "measurement window of 20,000 cycles reached");
    expect_true(share >= 0.9, $sformatf("the %s delivered the measured loop (share %0.3f)", source_name, share));
    if (fill_target) expect_true(fill >= 5.6, "hot loop fills at least 5.6 of 6 rename slots per cycle");
  endtask

  // Mispredict to a uop-cache hit at a marked target, warm after 32 passes.
  // The limit of 5 cycles holds for a uop-cache hit, so restarts that the
  // legacy path serves are counted and reported apart.
  task automatic test_latency_uop_cache(string target_name);
    int unsigned     measured;
    int unsigned     from_cache;
    int unsigned     worst;
    int unsigned     legacy_worst;
    longint unsigned warm_count;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("warm_done"));
    start_and_finish();
    warm_count   = mark_count_of(symbols_h.get("warm_done"), 32);
    measured     = 0;
    from_cache   = 0;
    worst        = 0;
    legacy_worst = 0;
    foreach (backend.latency_target[i]) begin
      if (warm_count != 0 && backend.latency_instructions[i] > warm_count &&
          backend.latency_target[i] == symbols_h.get(target_name)) begin
        measured++;
        if (source_near(SourceUopCache, backend.latency_cycle[i])) begin
          from_cache++;
          if (backend.latency[i] > worst) worst = backend.latency[i];
        end else if (backend.latency[i] > legacy_worst) begin
          legacy_worst = backend.latency[i];
        end
      end
    end
    $display("result: %0d warm mispredicts to %s, %0d of them served by the uop cache, worst %0d cycles (limit 5)",
             measured, target_name, from_cache, worst);
    $display("result: %0d served by the legacy path, worst %0d cycles", measured - from_cache, legacy_worst);
    expect_true(measured >= 4, $sformatf("%0d measured redirects to the marked target", measured));
    expect_true(from_cache * 2 >= measured && from_cache > 0,
                $sformatf("the uop cache delivered the target after %0d of %0d redirects", from_cache, measured));
    expect_true(worst <= 5 && from_cache > 0, "mispredict reaches rename within 5 cycles on a uop-cache hit");
  endtask

  // Trim after BP2 with a stack adjustment behind the taken branch
  task automatic test_uc_trim();
    longint unsigned branch;
    int unsigned     taken_from_cache;
    int unsigned     taken;
    branch = symbols_h.get("trim_branch");
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(branch);
    start_and_finish();
    taken_from_cache = 0;
    taken            = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_pred_taken[i]) begin
        taken++;
        if (source_near(SourceUopCache, backend.mark_cycle[i])) taken_from_cache++;
      end
    end
    $display("result: %0d BP2 overrides, %0d predicted-taken branches, %0d of them delivered by the uop cache, %0d sp checks",
             event_counters.bp2_override, taken, taken_from_cache, backend.sp_delta_checks);
    expect_true(event_counters.bp2_override >= 50, "BP2 overrode BP1 at least 50 times");
    expect_true(taken_from_cache >= 50, "the taken branch came from the uop cache at least 50 times");
    expect_true(backend.sp_delta_checks > 0, "stack delta of every uop compared with the model");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A patched window looked up ahead while rename is held, then invalidated
  // before its delivery. It is the third of three short entries.
  task automatic test_uc_stale_hint();
    longint unsigned site;
    int unsigned     handled;
    int unsigned     sent;
    int unsigned     hop_from_cache;
    longint unsigned held_uops;
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    backend.mark_pc.push_back(symbols_h.get("hop_first"));
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled   = 0;
    held_uops = 0;
    while (!backend.done) begin
      if (backend.redirect_held() && backend.deferred_taken > handled) begin
        longint unsigned delivered;
        handled++;
        backend.ready_hold = 1;
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
        delivered = backend.uops_delivered;
        repeat (100) @(posedge clk);
        held_uops += backend.uops_delivered - delivered;
        backend.apply_deferred_stores();
        invalidate(site);
        repeat (handled % 8) @(posedge clk);
        backend.ready_hold = 0;
      end
      @(posedge clk);
    end
    hop_from_cache = marks_from(SourceUopCache, symbols_h.get("hop_first"));
    $display("result: %0d patches invalidated behind a held rename, %0d of %0d first hops from the uop cache",
             handled, hop_from_cache, marks_of(symbols_h.get("hop_first")));
    expect_true(handled >= 24, $sformatf("%0d patches handled", handled));
    expect_true(held_uops == 0, "no uop reached rename while it was held");
    expect_true(hop_from_cache >= 24, "the entries ahead of the patched window came from the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Shortened hits at a taken branch after a vsetvli, and a window reached
  // under two LMULs
  task automatic test_uc_vtype();
    int unsigned short_hits;
    int unsigned join_hits;
    int unsigned taken;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("vtype_branch"));
    backend.mark_pc.push_back(symbols_h.get("vtype_join"));
    start_and_finish();
    short_hits = 0;
    taken      = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] == symbols_h.get("vtype_branch") && backend.mark_pred_taken[i]) begin
        taken++;
        if (source_near(SourceUopCache, backend.mark_cycle[i])) short_hits++;
      end
    end
    join_hits = marks_from(SourceUopCache, symbols_h.get("vtype_join"));
    $display("result: %0d predicted-taken branches, %0d of them and %0d shared windows delivered by the uop cache",
             taken, short_hits, join_hits);
    expect_true(short_hits >= 20, "shortened hits ending at the taken branch");
    expect_true(join_hits >= 20, "the shared window came from the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A two-window loop is delivered once per iteration by the uop cache, then
  // entered cold again after each invalidation of its line
  task automatic test_uc_cold_loop();
    longint unsigned head;
    longint unsigned slots;
    longint unsigned cached;
    longint unsigned previous;
    int unsigned     restarts;
    int unsigned     refilled;
    head = symbols_h.get("loop_head");
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(head);
    backend.enabled = 1;
    while (backend.mark_hit_pc.size() < 150 && !backend.done) @(posedge clk);

    // Steady state: every uop of iterations 20 to 120 from the uop cache
    // Wrong-path uops after a mispredict fill slots too, so the uop-cache
    // count lies between the program's uops and the slots filled
    slots  = backend.mark_slots[119] - backend.mark_slots[19];
    cached = uops_from(SourceUopCache, backend.mark_cycle[19] + 1, backend.mark_cycle[119] + 1);
    $display("result: iterations 20 to 120 filled %0d slots for %0d instructions, %0d uops from the uop cache",
             slots, backend.mark_count[119] - backend.mark_count[19], cached);
    expect_true(backend.mark_count[119] - backend.mark_count[19] == 100 * 16, "100 iterations of 16 instructions");
    expect_true(cached + 2 * RenameWidth >= 100 * 16 && cached <= slots + RenameWidth,
                "the uop cache delivered every uop of the warm iterations once");

    // Cold restarts, each made by an invalidation of the loop's line
    restarts = 0;
    refilled = 0;
    previous = event_counters.uops_uop_cache;
    while (restarts < 40 && !backend.done) begin
      invalidate(head);
      restarts++;
      repeat (600 + restarts % 7) @(posedge clk);
      if (event_counters.uops_uop_cache > previous) refilled++;
      previous = event_counters.uops_uop_cache;
    end
    wait_done();
    $display("result: %0d cold restarts, %0d of them delivered from the uop cache again", restarts, refilled);
    expect_true(restarts == 40, "forty cold restarts of the loop");
    expect_true(refilled >= 30, "the loop was filled and hit again after most restarts");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A straddling instruction after a uop-cache window whose successor is
  // legacy-only, then a loop whose head straddles
  task automatic test_uc_straddle_switch();
    int unsigned first_half;
    int unsigned loop_heads;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("switch_head"));
    backend.mark_pc.push_back(symbols_h.get("straddle_head"));
    start_and_finish();
    first_half = marks_from(SourceUopCache, symbols_h.get("switch_head"));
    loop_heads = marks_from(SourceUopCache, symbols_h.get("straddle_head"));
    $display("result: %0d first windows and %0d straddling loop heads from the uop cache, %0d path switches",
             first_half, loop_heads, event_counters.path_switch);
    expect_true(first_half >= 100, "the window holding the first half came from the uop cache");
    expect_true(event_counters.path_switch >= 200, "delivery switched paths at the straddle");
    expect_true(loop_heads >= 100, "the straddling loop head came from the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A window entered both at parcel 0 and through the second half of a
  // straddling instruction, so that the uop cache holds it with start 0 and
  // with start -1, and the sequential entry meets the start-0 mark
  task automatic test_uc_overlap_switch();
    longint unsigned body;
    int unsigned     body_from_cache;
    body = symbols_h.get("overlap_body");
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(body);
    start_and_finish();
    body_from_cache = marks_from(SourceUopCache, body);
    $display("result: overlap_body %0d of %0d times from the uop cache, %0d path switches",
             body_from_cache, marks_of(body), event_counters.path_switch);
    expect_true(marks_of(body) == 400, "the overlapped window ran 400 times");
    expect_true(body_from_cache >= 100, "the window entered at parcel 0 came from the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Main BTB alias of a taken branch on a window held in the uop cache
  task automatic test_uc_btb_alias();
    int unsigned plain_from_cache;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("alias_plain"));
    start_and_finish();
    plain_from_cache = marks_from(SourceUopCache, symbols_h.get("alias_plain"));
    $display("result: %0d decode redirects, %0d aliased windows from the uop cache", event_counters.decode_redirect,
             plain_from_cache);
    expect_true(event_counters.decode_redirect >= 20, "decode redirected at the false BTB hits");
    expect_true(plain_from_cache >= 20, "the aliased window came from the uop cache");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // fence.i released 0 to 11 cycles after it reaches rename, while the
  // patched window of its own line is decoded and filled behind it
  task automatic test_uc_fence_i_fill();
    longint unsigned site;
    int unsigned     handled;
    int unsigned     ran_ahead;
    int unsigned     sent;
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_FENCE_I] = 1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled   = 0;
    ran_ahead = 0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        bit seen;
        seen = 0;
        repeat (handled % 12) begin
          @(posedge clk);
          for (int slot = 0; slot < RenameWidth; slot++) begin
            if (rename_valid[slot] && 64'(rename_uop[slot].pc) == site) seen = 1;
          end
        end
        if (seen) ran_ahead++;
        handled++;
        backend.apply_deferred_stores();
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end
      @(posedge clk);
    end
    $display("result: %0d fence.i released 0 to 11 cycles late, the patched window behind %0d of them", handled,
             ran_ahead);
    expect_true(handled >= 24, $sformatf("%0d fence.i redirects", handled));
    expect_true(ran_ahead >= 6, "the old patched window reached rename behind a held fence.i");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A window invalidated 2 to 13 cycles after the refetch that fetches it
  // from the I-cache, so that the invalidation meets its read, decode, fill
  // and commit; the patch after it must then be fetched, never a stale way
  task automatic test_uc_inval_race();
    longint unsigned site;
    longint unsigned probe_target;
    longint unsigned second_target;
    int unsigned     handled;
    int unsigned     offsets [int];
    int unsigned     covered;
    site          = symbols_h.get("patch_site");
    probe_target  = symbols_h.get("probe_site") + 4;
    second_target = symbols_h.get("second_site") + 4;
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("probe_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("second_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled = 0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        longint unsigned target;
        longint unsigned released;
        int unsigned     sent;
        target = backend.redirect_queue[0].target;
        if (target == second_target) begin
          sent = backend.redirects_sent;
          backend.redirect_releases++;
          while (backend.redirects_sent == sent) @(posedge clk);
          repeat (handled % 12) @(posedge clk);
          invalidate(site);
          offsets[int'(inval_accepted[$]) - int'(redirect_accepted[$])]++;
          handled++;
        end else begin
          if (target != probe_target) backend.apply_deferred_stores();
          invalidate(site);
          sent = backend.redirects_sent;
          backend.redirect_releases++;
          while (backend.redirects_sent == sent) @(posedge clk);
        end
      end
      @(posedge clk);
    end
    covered = 0;
    for (int offset = 2; offset <= 13; offset++) if (offsets.exists(offset)) covered++;
    $display("result: %0d invalidations in flight, %0d of the offsets 2 to 13 cycles after the refetch covered",
             handled, covered);
    foreach (offsets[offset]) $display("result: offset %0d cycles: %0d invalidations", offset, offsets[offset]);
    expect_true(handled >= 36, $sformatf("%0d invalidations of the window in flight", handled));
    expect_true(l2.duplicate_requests == 0, "no line requested twice while its burst was live");
    expect_true(covered == 12, "invalidations 2 to 13 cycles after the refetch transfer");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A window held in the uop cache whose line eight lines of its set evict,
  // then patched; its refetch without an invalidation shows the eviction
  task automatic test_uc_evict();
    longint unsigned site;
    int unsigned     handled;
    int unsigned     evictions;
    int unsigned     sent;
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("probe_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    backend.mark_pc.push_back(site);
    watch_address = site;
    watch_on      = 1;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled = 0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        if (backend.redirect_queue[0].target != symbols_h.get("probe_site") + 4) begin
          handled++;
          backend.apply_deferred_stores();
          invalidate(site);
        end
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end
      @(posedge clk);
    end

    // A request of the line with no invalidation since the one before it
    // follows an eviction
    evictions = 0;
    for (int i = 1; i < watch_requests.size(); i++) begin
      bit invalidated;
      invalidated = 0;
      foreach (inval_accepted[j]) begin
        if (inval_accepted[j] > watch_requests[i-1] && inval_accepted[j] <= watch_requests[i]) invalidated = 1;
      end
      if (!invalidated) evictions++;
    end
    $display("result: %0d patches, %0d requests of the patched line, %0d of them after an eviction, %0d of %0d calls from the uop cache",
             handled, watch_requests.size(), evictions, marks_from(SourceUopCache, site), marks_of(site));
    expect_true(handled >= 32, $sformatf("%0d patches handled", handled));
    expect_true(evictions >= 16, "the patched line was evicted and requested again in half of the patches");
    expect_true(marks_from(SourceUopCache, site) >= 32, "the patched window came from the uop cache before its eviction");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // The line of a cached window invalidated with the patch in the cycle of
  // the refetch that targets it, or one or two cycles before, so that the
  // broadcast meets the delivery check of the first request. A later
  // invalidation may legally let the old uops through, because the target
  // is read in cycle 1.
  task automatic test_uc_check_inval();
    longint unsigned site;
    int unsigned     handled;
    int unsigned     offsets [int];
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("probe_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    backend.mark_pc.push_back(site);
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled = 0;
    while (!backend.done) begin
      // The refetch after the probe changes nothing
      if (backend.redirect_held() && backend.redirect_queue[0].target == symbols_h.get("probe_site") + 4) begin
        int unsigned sent;
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end else if (backend.redirect_held() && backend.deferred_taken > handled) begin
        int unsigned sent;
        int unsigned invals;
        sent   = backend.redirects_sent;
        invals = inval.sent;
        backend.apply_deferred_stores();

        // Once no retire or return is queued ahead of it, a released
        // redirect is offered at the next edge and taken at the one after,
        // as is an invalidation pushed in the same cycle
        @(negedge clk);
        while (backend.retire_queue.size() > 0 || backend.resolve_queue.size() > 0) @(negedge clk);
        case (handled % 3)
          0: begin
            inval.push(site);
            backend.redirect_releases++;
          end
          1: begin
            inval.push(site);
            @(negedge clk);
            backend.redirect_releases++;
          end
          default: begin
            inval.push(site);
            repeat (2) @(negedge clk);
            backend.redirect_releases++;
          end
        endcase
        while (backend.redirects_sent == sent || inval.sent == invals) @(posedge clk);
        @(posedge clk);
        offsets[int'(inval_accepted[$]) - int'(redirect_accepted[$])]++;
        handled++;
      end
      @(posedge clk);
    end
    foreach (offsets[offset]) $display("result: invalidation %0d cycles after the refetch: %0d times", offset,
                                       offsets[offset]);
    $display("result: %0d patches, %0d of %0d passes over the window from the uop cache", handled,
             marks_from(SourceUopCache, site), marks_of(site));
    expect_true(handled >= 32, $sformatf("%0d patches handled", handled));
    expect_true(offsets.exists(0) && offsets[0] >= 8, "eight invalidations in the cycle of the refetch transfer");
    expect_true(marks_from(SourceUopCache, site) >= 32,
                "the window came from the uop cache after the refetches that change nothing");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Loops at one virtual address under two ASIDs, each held in the uop
  // cache, with ASID switches and no sfence.vma between them
  task automatic test_uc_asid_alias();
    longint unsigned head;
    int unsigned     from_cache [int unsigned];
    int unsigned     runs [int unsigned];
    int unsigned     runs_from_cache [int unsigned];
    head = 64'h4000_0000 + (symbols_h.get("alias_loop_a") & 64'hFFF);
    backend.mark_pc.push_back(head);
    settings.loop_buffer_off = 1'b1;
    test_asid_switch();
    foreach (backend.mark_hit_pc[i]) begin
      int unsigned asid;
      int unsigned run;
      asid = 0;
      run  = 0;
      for (int record = 0; record < int'(backend.mark_count[i]) && record < trace_h.records.size(); record++) begin
        if ((trace_h.records[record].flags & TraceSatp) != 0) begin
          asid = int'(trace_h.records[record].satp[59:44]);
          run++;
        end
      end
      runs[run]++;
      if (!source_near(SourceUopCache, backend.mark_cycle[i])) continue;
      from_cache[asid]++;
      runs_from_cache[run]++;
    end
    foreach (runs[run]) $display("result: run %0d: %0d loop heads, %0d from the uop cache", run, runs[run],
                                 runs_from_cache.exists(run) ? runs_from_cache[run] : 0);
    foreach (from_cache[asid]) $display("result: ASID %0d: the aliased loop head %0d times from the uop cache", asid,
                                         from_cache[asid]);
    expect_true(from_cache.exists(1) && from_cache[1] >= 50 && from_cache.exists(2) && from_cache[2] >= 50,
                "the aliased loop came from the uop cache under both ASIDs");
  endtask

  // Reset while the uop cache delivers, with a redirect and an
  // invalidation in the first cycle after it, then the program from its start
  task automatic test_uc_reset_delivery();
    longint unsigned before_reset;
    int unsigned     sent_before;
    int unsigned     waited;
    bit              delivering;
    // The loop buffer is off until the reset so that the uop cache delivers
    // the hot loop; the reset restores the reset configuration
    settings                 = '0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    waited     = 0;
    delivering = 0;
    while (!delivering && waited < 40000 && !backend.done) begin
      @(negedge clk);
      delivering = backend.instructions > 6000 && events.uops_uop_cache != '0 && rename_valid != '0;
      waited++;
    end
    $display("result: reset at cycle %0d after %0d instructions, uop cache delivering %0d", cycle,
             backend.instructions, delivering);
    expect_true(delivering, "reset asserted in a cycle of uop-cache delivery");

    backend.enabled = 0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    backend.restart();
    backend.enabled = 1;
    before_reset = event_counters.uops_uop_cache;
    sent_before  = inval.sent;
    rst_n <= 1'b1;
    @(posedge clk);
    inval.push(symbols_h.get("loop_head"));
    wait_done();
    expect_true(backend.reset_first_offer_cycle == backend.reset_release_cycle + 1,
                "redirect offered in the first cycle after reset");
    expect_true(inval.sent == sent_before + 1, "invalidation offered in the first cycle after reset taken");
    expect_true(event_counters.uops_uop_cache > before_reset, "the uop cache delivered again after the reset");
  endtask

  // --------------------------------------------------------------------------
  // Uop-cache cases of the design review
  // --------------------------------------------------------------------------

  // One data bit or one tag bit of every way of a set flipped at the single
  // falling edge between two rising edges
  task automatic flip_parity(bit data, longint unsigned address);
    @(posedge clk);
    inject_set = int'((address >> LineLsb) & 63);
    inject_bit = data ? 2 : 3;
    if (data) inject_data = 1;
    else inject_tag = 1;
    @(posedge clk);
    inject_data = 0;
    inject_tag  = 0;
  endtask

  // A window held in the uop cache is patched in memory, and only a parity
  // error of its line, found by a read of the line's other entry, removes
  // the old uops. A data bit and a tag bit are flipped in turn.
  task automatic test_uc_parity();
    longint unsigned site;
    longint unsigned data_before;
    longint unsigned tag_before;
    int unsigned     handled;
    int unsigned     data_found;
    int unsigned     tag_found;
    int unsigned     cached_passes;
    int unsigned     cached_count;
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("warm_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("probe_site"));
    backend.mark_pc.push_back(site);
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled       = 0;
    data_found    = 0;
    tag_found     = 0;
    cached_passes = 0;
    cached_count  = 0;
    data_before   = 0;
    tag_before    = 0;
    while (!backend.done) begin
      if (backend.redirect_held()) begin
        int unsigned sent;
        if (backend.redirect_queue[0].target == symbols_h.get("refetch_site") + 4) begin
          if (marks_from(SourceUopCache, site) > cached_count) cached_passes++;
          cached_count = marks_from(SourceUopCache, site);
          backend.apply_deferred_stores();
          data_before = event_counters.data_parity_error;
          tag_before  = event_counters.tag_parity_error;
          flip_parity(handled % 2 == 0, site);
          handled++;
        end else if (backend.redirect_queue[0].target == symbols_h.get("probe_site") + 4) begin
          // The probe's refetch waits for the error found by its read
          int unsigned waited;
          waited = 0;
          while (event_counters.data_parity_error == data_before && event_counters.tag_parity_error == tag_before &&
                 waited < 200) begin
            @(posedge clk);
            waited++;
          end
          if (handled % 2 == 1 && event_counters.data_parity_error > data_before) data_found++;
          if (handled % 2 == 0 && event_counters.tag_parity_error > tag_before) tag_found++;
        end
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end
      @(posedge clk);
    end
    $display("result: %0d patches, data errors found after %0d and tag errors after %0d, window cached before %0d",
             handled, data_found, tag_found, cached_passes);
    expect_true(handled >= 24, $sformatf("%0d patches handled", handled));
    expect_true(data_found == handled / 2 && tag_found == handled / 2,
                "every flipped bit raised its parity event before the patched window was fetched");
    expect_true(cached_passes >= 20, "the patched window came from the uop cache before the parity error");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // One vector loop reached under a vsetvli and after vsetvl of three
  // vtypes, the last one followed by a vsetvli in the same entry. Each
  // call runs sixteen iterations, and the calls of a pass come in that order.
  task automatic test_uc_vtype_return();
    int unsigned from_cache [4];
    int unsigned heads;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("vector_loop"));
    start_and_finish();
    foreach (from_cache[i]) from_cache[i] = 0;
    heads = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (source_near(SourceUopCache, backend.mark_cycle[i])) from_cache[(heads / 16) % 4]++;
      heads++;
    end
    $display("result: %0d loop heads, from the uop cache after vsetvli m1 %0d, vsetvl m1 %0d, vsetvl m4 %0d, vsetvl m8 and vsetvli m2 %0d, %0d vtype returns",
             heads, from_cache[0], from_cache[1], from_cache[2], from_cache[3], backend.vtype_returns_sent);
    expect_true(heads == 40 * 4 * 16, "sixteen iterations in each of four calls in each of 40 passes");
    expect_true(from_cache[0] >= 100, "the vector loop came from the uop cache under a known vtype");
    expect_true(backend.vtype_returns_sent >= 120, "a vtype return for every vsetvl");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A window held in the uop cache whose direct jump the main BTB has lost
  // to a false hit of an aliased window. BP2 then finds the L0 BTB's jump
  // not taken and removes it. Four calls per pass: one that trains the
  // jump, two after a refetch, and one after the alias and a second refetch.
  task automatic test_uc_jump(bit l0_btb_off);
    longint unsigned head;
    int unsigned     jumps_predicted;
    int unsigned     warm_from_cache;
    int unsigned     cold_legacy;
    int unsigned     calls;
    head = symbols_h.get("jump_window");
    backend.refetch_after_pc.push_back(symbols_h.get("warm_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("cold_site"));
    settings.loop_buffer_off = 1'b1;
    settings.l0_btb_off      = l0_btb_off;
    configure(settings);
    backend.mark_pc.push_back(head);
    backend.mark_pc.push_back(symbols_h.get("jump_site"));
    start_and_finish();
    warm_from_cache = 0;
    cold_legacy     = 0;
    calls           = 0;
    jumps_predicted = 0;
    foreach (backend.mark_hit_pc[i]) begin
      bit cached;
      if (backend.mark_hit_pc[i] != head) begin
        if ((calls % 4 == 2 || calls % 4 == 3) && backend.mark_pred_taken[i]) jumps_predicted++;
        continue;
      end
      cached = source_near(SourceUopCache, backend.mark_cycle[i]);
      if ((calls % 4 == 1 || calls % 4 == 2) && cached) warm_from_cache++;
      if (calls % 4 == 3 && !cached) cold_legacy++;
      calls++;
    end
    $display("result: %0d calls, %0d warm calls from the uop cache, %0d calls after the alias from the decoders, %0d decode redirects",
             calls, warm_from_cache, cold_legacy, event_counters.decode_redirect);
    $display("result: the jump predicted taken in %0d of the warm calls", jumps_predicted);
    expect_true(calls == 160, "the jump window was called four times in each of 40 passes");
    expect_true(warm_from_cache >= 20, "the jump window came from the uop cache after the training");
    expect_true(cold_legacy >= 10, "the call after the alias went to the decoders");
    expect_true(event_counters.decode_redirect >= 50, "decode redirected at the false hits and at the lost jump");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Unpredictable mispredicts to a window whose branch at parcel 7 is taken
  // in the first half of each phase, so that the window is cached with its
  // end there, and not taken in the second half, where the restart entry
  // ends past the cached end. A fence.i between phases clears the uop
  // cache. The back-end model matches every PC with the reference log.
  task automatic test_uc_flip_target();
    longint unsigned target;
    longint unsigned branch;
    longint unsigned warm_count;
    int unsigned     flipped;
    int unsigned     flipped_from_cache;
    int unsigned     kept;
    int unsigned     kept_from_cache;
    int unsigned     worst;
    int unsigned     rest_from_cache;
    int unsigned     rest_legacy;
    int unsigned     split;
    target = symbols_h.get("flip_target");
    branch = symbols_h.get("flip_branch");
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("phase_done"));
    backend.mark_pc.push_back(branch + 4);
    start_and_finish();
    warm_count         = mark_count_of(symbols_h.get("phase_done"), 1);
    flipped            = 0;
    flipped_from_cache = 0;
    kept               = 0;
    kept_from_cache    = 0;
    worst              = 0;
    split              = 0;
    foreach (backend.latency_target[i]) begin
      longint unsigned index;
      bit              not_taken;
      bit              found;
      bit              cached;
      if (warm_count == 0 || backend.latency_instructions[i] <= warm_count ||
          backend.latency_target[i] != target) continue;

      // Outcome of the branch from the reference log
      index     = backend.latency_instructions[i];
      found     = 0;
      not_taken = 0;
      for (longint unsigned k = index; k + 1 < trace_h.records.size() && k < index + 8 && !found; k++) begin
        if (trace_h.records[k].pc == branch) begin
          found     = 1;
          not_taken = trace_h.records[k+1].pc == branch + trace_h.records[k].length();
        end
      end
      expect_true(found, $sformatf("branch found after the restart at record %0d", index));
      cached = source_near(SourceUopCache, backend.latency_cycle[i]);
      if (not_taken) begin
        flipped++;
        if (cached) begin
          flipped_from_cache++;
          if (backend.latency[i] > worst) worst = backend.latency[i];

          // The part past the cached end from the decoders shows a split
          foreach (backend.mark_hit_pc[m]) begin
            if (backend.mark_hit_pc[m] == branch + 4 && backend.mark_count[m] > index &&
                backend.mark_count[m] <= index + 8) begin
              if (source_near(SourceDecoder, backend.mark_cycle[m])) split++;
              break;
            end
          end
        end
      end else begin
        kept++;
        if (cached) kept_from_cache++;
      end
    end
    $display("result: %0d warm mispredicts to the target with the branch taken, %0d of them from the uop cache",
             kept, kept_from_cache);
    rest_from_cache = marks_from(SourceUopCache, branch + 4);
    rest_legacy     = marks_from(SourceDecoder, branch + 4);
    $display("result: %0d with the branch not taken, %0d of them from the uop cache, worst %0d cycles (limit 5)",
             flipped, flipped_from_cache, worst);
    $display("result: the part past the branch %0d times from the uop cache, %0d times from the decoders, %0d of them right after a restart served by the uop cache",
             rest_from_cache, rest_legacy, split);
    expect_true(kept_from_cache >= 4, "the target came from the uop cache with the branch taken");
    expect_true(flipped_from_cache >= 4, "the target came from the uop cache with the branch not taken");
    expect_true(split >= 4, "restarts served by the uop cache whose entry ended past the cached end");
    expect_true(worst <= 5, "mispredict reaches rename within 5 cycles when the entry ends past the cached end");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Sequential fetch out of the translated range
  // --------------------------------------------------------------------------

  int unsigned upper_walks;

  initial upper_walks = 0;

  // Walks of a VPN with address bit 47 set under Sv48, which no program
  // uses
  always @(posedge clk) begin
    if (rst_n && walk_req_valid && walk_req_ready && walk_req.satp.mode == SATP_SV48 && walk_req.vpn[35]) begin
      upper_walks++;
    end
  end

  // A run of straight code that ends at 2^47 under Sv48, or at 2^48 in M
  // mode, four times. The next fetch must fault. Under Sv48 the program
  // maps the address at 2^47 as if it were canonical, and in M mode the
  // testbench places code at address 0, so a fetch that drops the upper
  // bits delivers the wrong fault or instructions.
  task automatic test_noncanonical(bit bare);
    longint unsigned limit;
    int unsigned     cause;
    int unsigned     faults;
    limit = bare ? 64'h1_0000_0000_0000 : 64'h8000_0000_0000;
    cause = bare ? 1 : 12;
    if (bare) begin
      memory_h.add_region(64'hFFFF_FFFF_F000, 64'h1000);
      memory_h.add_region(64'h0, 64'h1000);
      for (longint unsigned address = 0; address < 64'h1000; address += 4) begin
        memory_h.write_instruction(address, 32'h0016_0613);
      end
    end
    configure(settings);
    start_and_finish();
    faults = 0;
    foreach (trace_h.records[i]) begin
      if (trace_h.records[i].trap && trace_h.records[i].pc == limit && trace_h.records[i].cause == cause) faults++;
    end
    $display("result: %0d fetch faults at %h in the trace, %0d walks above 2^47", faults, limit, upper_walks);
    expect_true(faults == 4, "four fetch faults at the end of the range in the trace");
    expect_true(bare || upper_walks == 0, "no walk of the address at 2^47");
    expect_true(backend.instructions == trace_h.records.size(), "every record, the faults included, delivered");
  endtask

  // --------------------------------------------------------------------------
  // Vtype return in the cycle of a trap
  // --------------------------------------------------------------------------

  // Sixteen traps at the instruction after a vsetvl of the same entry, each
  // offered with that vsetvl's return, then sixteen passes without a trap.
  // A return lost with its tag still live would stall vector decode.
  task automatic test_vtype_trap();
    config_h.vtype_delay_min = 20;
    config_h.vtype_delay_max = 20;
    backend.pair_vtype_trap = 1;
    backend.trap_at_pc.push_back(symbols_h.get("trap_site"));
    backend.trap_at_limit   = 16;
    backend.trap_handler_pc = symbols_h.get("trap_vector");
    configure(settings);
    start_and_finish();
    $display("result: %0d traps, %0d of them with a vtype return in the same cycle, %0d vtype returns",
             backend.traps_injected, backend.vtype_trap_pairs, backend.vtype_returns_sent);
    expect_true(backend.traps_injected == 16, "sixteen traps after a vsetvl");
    expect_true(backend.vtype_trap_pairs >= 12, "a vtype return transferred in the cycle of the trap");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A branch between a vsetvl and its vector uses, mispredicted after the
  // vsetvl's return has arrived, so that the restart restores an unknown
  // vtype whose return is kept. A restart that waited for another return
  // would stall vector decode.
  task automatic test_vtype_restore();
    longint unsigned branch;
    int unsigned     mispredicts;
    int unsigned     unknown;
    branch = symbols_h.get("restore_branch");
    configure(settings);
    start_and_finish();
    mispredicts = 0;
    unknown     = 0;
    foreach (backend.resolution_pc[i]) begin
      if (backend.resolution_pc[i] == branch) begin
        mispredicts++;
        if (backend.resolution_unknown[i]) unknown++;
      end
    end
    $display("result: %0d mispredicts of the branch after the vsetvl, %0d with an unknown vtype, %0d vtype returns",
             mispredicts, unknown, backend.vtype_returns_sent);
    expect_true(unknown >= 10, "mispredicts that restore an unknown vtype after its return");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Page and access faults forced in the walker for two code pages under
  // Sv48, twice each. The back end takes each fault uop and restarts the
  // instruction, and the page is mapped again after the second fault.
  task automatic test_walk_faults();
    longint unsigned page_vpn;
    longint unsigned access_vpn;
    page_vpn   = (64'h7F00_0000_0000 >> 12) + 2;
    access_vpn = (64'h7F00_0000_0000 >> 12) + 4;
    walker.force_fault(page_vpn, 1);
    walker.force_fault(access_vpn, 2);
    backend.accept_fetch_faults = 1;
    configure(settings);
    backend.enabled = 1;
    while (!backend.done) begin
      if (backend.forced_page_faults >= 2) walker.clear_fault(page_vpn);
      if (backend.forced_access_faults >= 2) walker.clear_fault(access_vpn);
      @(posedge clk);
    end
    $display("result: %0d forced page faults and %0d forced access faults taken, %0d walks",
             backend.forced_page_faults, backend.forced_access_faults, walker.walks);
    expect_true(backend.forced_page_faults == 2, "two forced page faults delivered as fault uops");
    expect_true(backend.forced_access_faults == 2, "two forced access faults delivered as fault uops");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // The stack tracker disabled while the delta of a frame is not zero. One
  // sync uop must carry the delta, after which no uop is rebased and every
  // uop carries a delta of zero.
  task automatic test_sp_disable();
    bit ok;
    config_h.sp_tracker_on      = 1;
    backend.model.sp_tracker_on = 1;
    settings.sp_tracker_off     = 1'b0;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("adjust_done"));
    backend.enabled = 1;
    while (backend.mark_hit_pc.size() == 0 && !backend.done) @(posedge clk);
    backend.tracker_disable_pending = 1;
    settings.sp_tracker_off         = 1'b1;
    cfg.write(CFG_DISABLE, disable_word(settings), ok);
    expect_true(ok, "disable write accepted");
    wait_done();
    $display("result: %0d sync uops, %0d of them for the disable, %0d sp_delta checks", backend.sync_uops,
             backend.disable_syncs, backend.sp_delta_checks);
    expect_true(backend.disable_syncs == 1, "one sync uop carried the delta at the disable");
    expect_true(backend.sp_delta_checks > 0, "stack delta compared with the model before the disable");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Loops of a vsetvl and a vector add with the reset configuration
  task automatic test_vsetvl_loop();
    int unsigned vsetvl_records;
    configure(settings);
    start_and_finish();
    vsetvl_records = 0;
    foreach (trace_h.records[i]) begin
      if (!trace_h.records[i].trap && backend.is_vsetvl(trace_h.records[i].encoding)) vsetvl_records++;
    end
    $display("result: %0d vtype returns for %0d vsetvl, %0d uops from the uop cache, %0d replayed",
             backend.vtype_returns_sent, vsetvl_records, event_counters.uops_uop_cache, event_counters.uops_loop);
    expect_true(vsetvl_records >= 24 && backend.vtype_returns_sent == vsetvl_records,
                "a vtype return for each vsetvl of the program");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Loop-buffer tests
  // --------------------------------------------------------------------------

  // Exits of a marked branch predicted taken within 16 cycles of replayed
  // uops, which covers the restart of a delivery path after the replay
  function automatic int unsigned exits_after_replay(longint unsigned pc);
    int unsigned count;
    count = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] == pc && backend.mark_pred_taken[i] &&
          uops_from(SourceLoop, (backend.mark_cycle[i] > 16) ? backend.mark_cycle[i] - 16 : 0,
                    backend.mark_cycle[i] + 1) > 0) begin
        count++;
      end
    end
    return count;
  endfunction

  // Replay ended at predicted exits behind a carried half, a moved sp and
  // a vsetvli in the middle of the body
  task automatic test_lb_exit();
    int unsigned straddle_exits;
    int unsigned vset_exits;
    int unsigned predicted;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b0;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("straddle_exit"));
    backend.mark_pc.push_back(symbols_h.get("vset_exit"));
    start_and_finish();
    straddle_exits = exits_after_replay(symbols_h.get("straddle_exit"));
    vset_exits     = exits_after_replay(symbols_h.get("vset_exit"));
    predicted      = 0;
    foreach (backend.mark_hit_pc[i]) if (backend.mark_pred_taken[i]) predicted++;
    $display("result: %0d replayed uops, %0d predicted exits, after replay: %0d at the straddle, %0d at the vsetvli",
             event_counters.uops_loop, predicted, straddle_exits, vset_exits);
    expect_true(straddle_exits >= 50, "replay ended at the predicted exit behind the carried half");
    expect_true(vset_exits >= 50, "replay ended at the predicted exit between the two vsetvli");
    expect_true(backend.sp_delta_checks > 0, "stack delta of every uop compared with the model");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A loop with a call, left by mispredicts of its closing branch. Returns
  // are counted after the 20th exit, once the predictor is warm.
  task automatic test_lb_call();
    int unsigned     return_mispredicts;
    int unsigned     closing_mispredicts;
    longint unsigned close_pc;
    close_pc = symbols_h.get("call_close");
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b0;
    configure(settings);
    start_and_finish();
    return_mispredicts  = 0;
    closing_mispredicts = 0;
    foreach (backend.resolution_cf[i]) begin
      if (backend.resolution_pc[i] == close_pc) closing_mispredicts++;
      if (closing_mispredicts >= 20 && backend.resolution_cf[i] == CF_RET) return_mispredicts++;
    end
    $display("result: %0d replayed uops, %0d closing-branch mispredicts, %0d return mispredicts after the 20th",
             event_counters.uops_loop, closing_mispredicts, return_mispredicts);
    expect_true(event_counters.uops_loop > 0, "the loop buffer replayed the loop");
    expect_true(closing_mispredicts >= 100, "the loop was left by a mispredict of its closing branch");
    expect_true(return_mispredicts == 0, "returns predicted from the RAS while the loop was replayed");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A replayed loop patched and flushed by fence.i in its own line
  task automatic test_lb_fence_i();
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b0;
    configure(settings);
    start_and_finish();
    $display("result: %0d replayed uops, %0d redirects", event_counters.uops_loop, backend.redirects_sent);
    expect_true(event_counters.uops_loop > 0, "the loop buffer replayed the loop");
    expect_true(backend.redirects_sent >= 30, "fence.i redirects sent");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // The hot loop's line invalidated in cycles of replay
  task automatic test_lb_inval();
    int unsigned     during_replay;
    longint unsigned head;
    head = symbols_h.get("loop_head");
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b0;
    configure(settings);
    backend.enabled = 1;
    during_replay = 0;
    while (backend.instructions < 12000 && !backend.done) @(posedge clk);
    for (int attempt = 0; attempt < 2000 && during_replay < 20 && !backend.done; attempt++) begin
      @(negedge clk);
      if (events.uops_loop != '0) begin
        inval.push(head);
        inval.push(head + 64);
        during_replay++;
        repeat (300) @(posedge clk);
      end
    end
    wait_done();
    $display("result: %0d invalidations sent during replay, %0d replayed uops", during_replay,
             event_counters.uops_loop);
    expect_true(during_replay == 20, "twenty invalidations of the loop's lines during replay");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Loop buffer and uop-cache shares
  // --------------------------------------------------------------------------

  // Rename slots filled per cycle between two deliveries of a marked loop
  // head, and the share of those slots that came from a source
  function automatic void mark_window_fill(longint unsigned pc, int unsigned first_pass, int unsigned final_pass,
                                           int source, output real fill, output real share);
    longint unsigned first_cycle;
    longint unsigned final_cycle;
    longint unsigned first_slots;
    longint unsigned final_slots;
    int unsigned     seen;
    fill        = 0.0;
    share       = 0.0;
    first_cycle = 0;
    final_cycle = 0;
    first_slots = 0;
    final_slots = 0;
    seen        = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] != pc) continue;
      seen++;
      if (seen == first_pass) begin
        first_cycle = backend.mark_cycle[i];
        first_slots = backend.mark_slots[i];
      end
      if (seen == final_pass) begin
        final_cycle = backend.mark_cycle[i];
        final_slots = backend.mark_slots[i];
      end
    end
    if (first_cycle == 0 || final_cycle <= first_cycle) return;
    fill  = real'(final_slots - first_slots) / real'(final_cycle - first_cycle);
    share = real'(uops_from(source, first_cycle + 1, final_cycle)) / real'(final_slots - first_slots);
  endfunction

  // A body of 59 uops in 20 short entries locks and replays
  task automatic test_lb_many_entries();
    real fill;
    real share;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b0;
    configure(settings);
    backend.mark_pc.push_back(symbols_h.get("loop_head"));
    start_and_finish();
    mark_window_fill(symbols_h.get("loop_head"), 200, 1400, SourceLoop, fill, share);
    $display("result: lb_many_entries fills %0.3f of 6 rename slots per cycle over passes 200 to 1400, %0.3f of them replayed, %0d loop-buffer uops in all",
             fill, share, event_counters.uops_loop);
    expect_true(marks_of(symbols_h.get("loop_head")) >= 1400, "1,400 passes delivered");
    expect_true(share >= 0.9, $sformatf("the loop buffer replayed the body of 20 entries (share %0.3f)", share));
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Deliveries of a marked PC from the n-th on, and how many of them came
  // from a source
  function automatic void marks_after(longint unsigned pc, int unsigned first, int source,
                                      output int unsigned total, output int unsigned from_source);
    int unsigned seen;
    seen        = 0;
    total       = 0;
    from_source = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (backend.mark_hit_pc[i] != pc) continue;
      seen++;
      if (seen < first) continue;
      total++;
      if (source_near(source, backend.mark_cycle[i])) from_source++;
    end
  endfunction

  // Strip-mined vector loops whose two windows hit in the uop cache once
  // warm, after 20 of 300 outer passes of sixteen or eight strips: one
  // vtype, then two vtypes per strip (e16 m1, then e32 m2 for a widening)
  task automatic test_uc_vector_loop();
    string       labels [4] = '{"strip_head", "strip_second", "wide_head", "wide_second"};
    int unsigned strips [4] = '{16, 16, 8, 8};
    int unsigned total  [4];
    int unsigned cached [4];
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    foreach (labels[k]) backend.mark_pc.push_back(symbols_h.get(labels[k]));
    start_and_finish();
    foreach (labels[k]) begin
      marks_after(symbols_h.get(labels[k]), 20 * strips[k] + 1, SourceUopCache, total[k], cached[k]);
    end
    $display("result: uc_vector_loop one vtype: warm loop heads from the uop cache %0d of %0d, second windows %0d of %0d",
             cached[0], total[0], cached[1], total[1]);
    $display("result: uc_vector_loop two vtypes: warm loop heads from the uop cache %0d of %0d, second windows %0d of %0d",
             cached[2], total[2], cached[3], total[3]);
    $display("result: uc_vector_loop %0d uops from the uop cache, %0d from the decoders", event_counters.uops_uop_cache,
             event_counters.uops_decoder);
    foreach (labels[k]) begin
      expect_true(total[k] == 280 * strips[k], $sformatf("%0d strips in each of 280 warm passes at %s", strips[k],
                                                         labels[k]));
      expect_true(cached[k] * 100 >= total[k] * 95, $sformatf("95 %% of the warm deliveries of %s from the uop cache",
                                                              labels[k]));
    end
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Cold loop of three windows: passes until the uop cache delivers the
  // loop head, and until it delivers every later head, then the hot-loop
  // figure
  task automatic test_uc_cold_refill();
    int unsigned first_cached;
    int unsigned steady;
    int unsigned seen;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    test_hot_loop_from(SourceUopCache, 1, 0);
    first_cached = 0;
    steady       = 0;
    seen         = 0;
    foreach (backend.mark_hit_pc[i]) begin
      seen++;
      if (source_near(SourceUopCache, backend.mark_cycle[i])) begin
        if (first_cached == 0) first_cached = seen;
      end else begin
        steady = seen + 1;
      end
    end
    $display("result: uc_cold_refill first loop head from the uop cache in pass %0d, every head from pass %0d of %0d",
             first_cached, steady, seen);
    expect_true(first_cached != 0 && first_cached <= 20, "the uop cache delivers the loop head within 20 passes");
    expect_true(steady <= 100, "every loop head from the uop cache from pass 100 on");
  endtask

  // A vsetvl whose return is held 20 to 220 cycles while a cached vector
  // window, a mispredicted branch in it and eight younger vsetvl follow;
  // younger returns pass the held one. Every crack and vtype is checked,
  // and no vsetvl may take a tag that an unretired uop carries unknown.
  task automatic test_uc_vtype_tag_life();
    string           labels [2] = '{"vector_window", "window_vector"};
    int unsigned     windows [2];
    int unsigned     cached [2];
    int unsigned     cached_unknown [2];
    int unsigned     branch_unknown;
    longint unsigned branch_pc;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    branch_pc = symbols_h.get("window_branch");
    foreach (labels[k]) backend.mark_pc.push_back(symbols_h.get(labels[k]));
    backend.returns_any_order = 1;
    backend.check_tag_life    = 1;
    backend.slow_vtype_pc.push_back(symbols_h.get("slow_vsetvl"));
    backend.slow_vtype_base   = 20;
    backend.slow_vtype_span   = 200;
    backend.slow_vtype_step   = 23;
    start_and_finish();

    foreach (labels[k]) begin
      windows[k]        = 0;
      cached[k]         = 0;
      cached_unknown[k] = 0;
    end
    foreach (backend.mark_hit_pc[i]) begin
      int k;
      k = (backend.mark_hit_pc[i] == symbols_h.get(labels[0])) ? 0 : 1;
      windows[k]++;
      if (source_near(SourceUopCache, backend.mark_cycle[i])) begin
        cached[k]++;
        if (backend.mark_unknown[i]) begin
          cached_unknown[k]++;
          if (k == 0) $display("window head from the uop cache with the vtype unknown in cycle %0d", backend.mark_cycle[i]);
        end
      end
    end
    branch_unknown = 0;
    foreach (backend.resolution_pc[i]) begin
      if (backend.resolution_pc[i] == branch_pc && backend.resolution_unknown[i]) branch_unknown++;
    end
    $display("result: uc_vtype_tag_life window head %0d times, %0d from the uop cache, %0d of them with the vtype unknown",
             windows[0], cached[0], cached_unknown[0]);
    $display("result: uc_vtype_tag_life vector instruction of the window %0d times, %0d from the uop cache, %0d of them with the vtype unknown",
             windows[1], cached[1], cached_unknown[1]);
    $display("result: uc_vtype_tag_life %0d mispredicts in the window with the vtype unknown, %0d held returns, %0d vsetvl tags checked",
             branch_unknown, backend.slow_vtype_sent.size(), backend.tag_life_checks);
    expect_true(backend.slow_vtype_count == 96 && backend.slow_vtype_sent.size() == 96, "96 held vtype returns");
    expect_true(cached_unknown[0] >= 10, "the uop cache delivered the vector window before the held return ten times");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // Redirects of the back end to a PC, and how many of them the uop cache
  // served first
  function automatic void redirects_to(longint unsigned pc, output int unsigned total, output int unsigned cached);
    total  = 0;
    cached = 0;
    foreach (backend.latency_target[i]) begin
      if (backend.latency_target[i] != pc) continue;
      total++;
      if (source_near(SourceUopCache, backend.latency_cycle[i])) cached++;
    end
  endfunction

  // fence.i or sfence.vma whose next instruction starts a window that the
  // uop cache holds and whose bytes or mapping changed before it. The old
  // uops must never reach rename, which the trace and the model check.
  // Each pass calls the window a number of times before the flush, and the
  // last of these calls shows whether the window was cached.
  task automatic test_uc_flush_target(string target_name, string kind, int unsigned calls);
    longint unsigned target;
    int unsigned     flushes;
    int unsigned     flush_cached;
    int unsigned     seen;
    int unsigned     last_cached;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    target = symbols_h.get(target_name);
    backend.mark_pc.push_back(target);
    start_and_finish();
    redirects_to(target, flushes, flush_cached);
    seen        = 0;
    last_cached = 0;
    foreach (backend.mark_hit_pc[i]) begin
      if (seen % (calls + 1) == calls - 1 && source_near(SourceUopCache, backend.mark_cycle[i])) last_cached++;
      seen++;
    end
    $display("result: %s %0d %s redirects to the changed window, %0d of them served first by the uop cache; the last call before the flush from the uop cache in %0d passes; %0d of %0d deliveries of the window from the uop cache",
             config_h.test_name, flushes, kind, flush_cached, last_cached, marks_from(SourceUopCache, target),
             marks_of(target));
    expect_true(marks_of(target) == 40 * (calls + 1), $sformatf("40 passes of %0d calls and a flush", calls));
    expect_true(flushes >= 40, $sformatf("40 %s redirects to the changed window", kind));
    expect_true(last_cached >= 20, "the window came from the uop cache just ahead of the flush in 20 passes");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A cached window patched and refetched by a CSR refetch, with the
  // invalidation of its line swept from three cycles before to two cycles
  // after the refetch transfer, that is, up to the cycle ahead of the
  // earliest delivery of the lookup pipeline (cycle 3)
  task automatic test_uc_inval_sweep();
    longint unsigned site;
    int unsigned     handled;
    int unsigned     offsets [int];
    int unsigned     swept;
    site = symbols_h.get("patch_site");
    backend.defer_low  = site;
    backend.defer_high = site + 4;
    backend.hold_kinds[RDR_CSR_REFETCH] = 1;
    backend.refetch_after_pc.push_back(symbols_h.get("probe_site"));
    backend.refetch_after_pc.push_back(symbols_h.get("refetch_site"));
    backend.mark_pc.push_back(site);
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    backend.enabled = 1;
    handled = 0;
    while (!backend.done) begin
      if (backend.redirect_held() && backend.redirect_queue[0].target == symbols_h.get("probe_site") + 4) begin
        int unsigned sent;
        sent = backend.redirects_sent;
        backend.redirect_releases++;
        while (backend.redirects_sent == sent) @(posedge clk);
      end else if (backend.redirect_held() && backend.deferred_taken > handled) begin
        int unsigned sent;
        int unsigned invals;
        int          offset;
        sent   = backend.redirects_sent;
        invals = inval.sent;
        backend.apply_deferred_stores();

        // A redirect released and an invalidation pushed at one falling
        // edge transfer at the same rising edge
        @(negedge clk);
        while (backend.retire_queue.size() > 0 || backend.resolve_queue.size() > 0) @(negedge clk);
        offset = int'(handled % 6) - 3;
        if (offset <= 0) begin
          inval.push(site);
          repeat (-offset) @(negedge clk);
          backend.redirect_releases++;
        end else begin
          backend.redirect_releases++;
          repeat (offset) @(negedge clk);
          inval.push(site);
        end
        while (backend.redirects_sent == sent || inval.sent == invals) @(posedge clk);
        @(posedge clk);
        offsets[int'(inval_accepted[$]) - int'(redirect_accepted[$])]++;
        handled++;
      end
      @(posedge clk);
    end
    swept = 0;
    for (int offset = -3; offset <= 2; offset++) begin
      int unsigned count;
      count = offsets.exists(offset) ? offsets[offset] : 0;
      $display("result: uc_inval_sweep invalidation %0d cycles after the refetch transfer: %0d times", offset, count);
      if (count >= 4) swept++;
    end
    $display("result: uc_inval_sweep %0d patches, %0d of %0d passes over the window from the uop cache", handled,
             marks_from(SourceUopCache, site), marks_of(site));
    expect_true(handled >= 32, $sformatf("%0d patches handled", handled));
    expect_true(swept == 6, "four invalidations at each offset from -3 to 2 cycles");
    expect_true(marks_from(SourceUopCache, site) >= 32,
                "the window came from the uop cache after the refetches that change nothing");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // A loop over a window straddle, then a fetch page fault on a page
  // straddle, sixteen times; the straddling window from the uop cache
  // unless the uop cache is off
  task automatic test_straddle_loop();
    int unsigned     window_straddles;
    int unsigned     page_straddles;
    longint unsigned window;
    settings.uop_cache_off   = 1'b0;
    settings.loop_buffer_off = 1'b1;
    configure(settings);
    window = symbols_h.get("straddle_va");
    backend.mark_pc.push_back(window);
    start_and_finish();
    window_straddles = 0;
    page_straddles   = 0;
    foreach (trace_h.records[i]) begin
      tb_record record;
      record = trace_h.records[i];
      if (!record.trap && record.length() == 4 && record.pc[4:1] == 4'hF && record.pc[11:5] != 7'h7F) begin
        window_straddles++;
      end
      if (record.trap && record.cause == 12 && record.pc[11:0] == 12'hFFE && record.tval == record.pc + 2) begin
        page_straddles++;
      end
    end
    $display("result: %s %0d window straddles, %0d page-straddle faults, %0d of %0d passes over the straddling window from the uop cache",
             config_h.test_name, window_straddles, page_straddles, marks_from(SourceUopCache, window), marks_of(window));
    expect_true(window_straddles == 96, "96 32-bit instructions straddling two windows");
    expect_true(page_straddles == 16, "16 fetch page faults at a page straddle, tval on the second page");
    if (!no_uop_cache_variant) begin
      expect_true(marks_from(SourceUopCache, window) >= 48, "the straddling window came from the uop cache");
    end
    expect_true(backend.instructions == trace_h.records.size(), "every record of the trace delivered");
  endtask

  // --------------------------------------------------------------------------
  // Privilege checks
  // --------------------------------------------------------------------------

  // Privileged instructions and CSR accesses that the static rules forbid
  // reach rename as illegal-instruction fault uops, decided at the privilege
  // of the last trap-and-redirect transfer; the legal forms come from the ROM
  task automatic test_priv_checks();
    int unsigned levels [3] = '{3, 1, 0};
    string       names  [4] = '{"U", "S", "", "M"};
    bit          applies [4][flu_ref_model_pkg::PrivRules];
    int unsigned passes;
    settings.uop_cache_off   = 1'b1;
    settings.loop_buffer_off = 1'b1;
    backend.model.priv_checks_on = 1'b1;
    configure(settings);
    start_and_finish();

    // Rules that the program meets at each privilege
    foreach (applies[i, j]) applies[i][j] = 0;
    applies[3][flu_ref_model_pkg::PrivRuleReadOnly] = 1;
    applies[1][flu_ref_model_pkg::PrivRuleMret]     = 1;
    applies[1][flu_ref_model_pkg::PrivRuleCsrLevel] = 1;
    applies[1][flu_ref_model_pkg::PrivRuleReadOnly] = 1;
    for (int rule = 0; rule < flu_ref_model_pkg::PrivRules; rule++) applies[0][rule] = 1;
    passes = 0;
    foreach (trace_h.records[i]) if (trace_h.records[i].pc == symbols_h.get("pass_end")) passes++;

    foreach (levels[k]) begin
      int unsigned priv;
      priv = levels[k];
      $display("result: %s at %s: privilege faults mret %0d, sret %0d, wfi %0d, sfence.vma %0d, CSR level %0d, read-only write %0d; %0d ROM sequences",
               config_h.test_name, names[priv], backend.priv_faults[priv][flu_ref_model_pkg::PrivRuleMret],
               backend.priv_faults[priv][flu_ref_model_pkg::PrivRuleSret],
               backend.priv_faults[priv][flu_ref_model_pkg::PrivRuleWfi],
               backend.priv_faults[priv][flu_ref_model_pkg::PrivRuleSfence],
               backend.priv_faults[priv][flu_ref_model_pkg::PrivRuleCsrLevel],
               backend.priv_faults[priv][flu_ref_model_pkg::PrivRuleReadOnly], backend.priv_rom[priv]);
      for (int rule = 0; rule < flu_ref_model_pkg::PrivRules; rule++) begin
        if (applies[priv][rule]) begin
          expect_true(backend.priv_faults[priv][rule] >= passes,
                      $sformatf("privilege rule %0d checked in every pass at %s", rule, names[priv]));
        end
      end
      expect_true(backend.priv_rom[priv] >= passes, $sformatf("legal SYSTEM forms from the ROM at %s", names[priv]));
    end
    expect_true(passes == 12, $sformatf("%0d passes over M, S and U", passes));
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // --------------------------------------------------------------------------
  // Cases of the fetch, loop-buffer and delivery repairs
  // --------------------------------------------------------------------------

  `include "top/tb_cases_loop.svh"
  `include "top/tb_cases_delivery.svh"
  `include "top/tb_cases_sync.svh"
  `include "top/tb_cases_restart.svh"
  `include "top/tb_cases_long.svh"
  `include "top/tb_cases_beats.svh"
  `include "top/tb_cases_stack.svh"
  `include "top/tb_cases_step.svh"
  `include "top/tb_cases_context.svh"
  `include "top/tb_cases_stepclear.svh"
  `include "top/tb_cases_evict.svh"
  `include "top/tb_cases_miss.svh"

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  bit    fused_variant;
  bit    uop_cache_variant;
  bit    no_uop_cache_variant;
  string base_name;

  function automatic bit name_ends_with(string name, string suffix);
    if (name.len() < suffix.len()) return 0;
    return name.substr(name.len() - suffix.len(), name.len() - 1) == suffix;
  endfunction

  initial begin : main
    string           name;
    int unsigned     value;
    longint unsigned event_uops;

    config_h       = new();
    memory_h       = new();
    trace_h        = new();
    symbols_h      = new();
    check_failures = 0;
    settings       = '0;
    count_events   = 1'b1;

    // Reset falls after time zero so that an asynchronous reset sees an edge
    // even where the block starts from random two-state values
    rst_n          = 1'b1;
    #1;
    rst_n          = 1'b0;

    if (!$value$plusargs("test=%s", name)) name = "straight_ipc";
    config_h.test_name = name;
    if ($value$plusargs("program=%s", name)) config_h.program_base = name;
    if ($value$plusargs("seed=%d", value)) config_h.seed = value;
    config_h.seed_streams();
    if ($value$plusargs("watchdog=%d", value)) config_h.watchdog_cycles = value;
    if ($value$plusargs("fusion=%d", value)) config_h.fusion_on = value != 0;
    if ($value$plusargs("sp_tracker=%d", value)) config_h.sp_tracker_on = value != 0;
    // A name ending in _fused runs its program with the reset configuration,
    // fusion and the stack tracker on
    fused_variant = name_ends_with(config_h.test_name, "_fused");
    // A name ending in _uc runs its test with the uop cache on and the loop
    // buffer off, and the uop cache must deliver
    uop_cache_variant = name_ends_with(config_h.test_name, "_uc");
    base_name = uop_cache_variant ? config_h.test_name.substr(0, config_h.test_name.len() - 4) : config_h.test_name;
    // A name ending in _no_uc runs its test with the uop cache off
    no_uop_cache_variant = name_ends_with(config_h.test_name, "_no_uc");
    if (no_uop_cache_variant) begin
      uop_cache_variant = 0;
      base_name         = config_h.test_name.substr(0, config_h.test_name.len() - 7);
    end
    if (fused_variant || base_name inside {"fusion_sp", "sp_adjust_trap", "trap_sp_adjust", "hot_fuse_20",
                                           "hot_fuse_24", "hot_fuse_28", "hot_wide_24", "uc_trim_bp2",
                                           "uc_reset_delivery", "lb_exit", "uc_long_end"}) begin
      config_h.fusion_on     = 1;
      config_h.sp_tracker_on = 1;
    end
    $display("test %s, program %s, seed %0d", config_h.test_name, config_h.program_base, config_h.seed);

    load_program();
    model_against_trace();
    model_counts();
    walker_selfcheck();
    if (!$value$plusargs("watchdog=%d", value)) config_h.watchdog_cycles = 20000 + 20 * trace_h.records.size();
    if (base_name == "backpressure") config_h.rename_ready_percent = 40;
    if (base_name == "reset_traffic") config_h.rename_ready_percent = 70;
    settings.fusion_off         = !config_h.fusion_on;
    settings.sp_tracker_off     = !config_h.sp_tracker_on;
    repeat (5) @(posedge clk);
    backend.model.fusion_on     = config_h.fusion_on;
    backend.model.sp_tracker_on = config_h.sp_tracker_on;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (base_name)
      "straight_ipc":       test_straight_ipc();
      "mispredict_latency": test_mispredict_latency();
      "mispredict_latency_uop_cache": test_latency_uop_cache("hit_target");
      "hot_loop":           test_hot_loop_from(SourceUopCache, 1, 0);
      "taken_l0":           test_taken_branch(0);
      "taken_main_btb":     test_taken_branch(1);
      "straddle_fault":     test_straddle_fault();
      "illegal",
      "system_rom",
      "vector_crack",
      "backpressure":       test_program_only();
      "asid_switch":        test_asid_switch();
      "fusion_sp":          test_fusion_sp(0);
      "sp_adjust_trap":     test_fusion_sp(1);
      "inval_fetch":        test_patch(0);
      "inval_fill":         test_patch(1);
      "inval_retry":        test_patch(2);
      "fence_i_line":       test_patch(3);
      "axi_error":          test_axi_error();
      "axi_error_straddle": test_axi_error_straddle();
      "sp_disable":         test_sp_disable();
      "parity":             test_parity();
      "sfence_walk":        test_sfence_walk();
      "fence_i_fill":       test_fence_i();
      "ras_repair":         test_ras_repair();
      "reset_traffic":      test_reset_traffic();
      "reset_walk":         test_reset_walk();
      "trap_sp_adjust":     test_trap_sp_adjust();
      "sfence_remap":       test_sfence_remap();
      "hot_fuse_20",
      "hot_fuse_24",
      "hot_fuse_28",
      "hot_wide_24",
      "uc_two_ways":        test_hot_loop_from(SourceUopCache, 1, 0);
      "hot_loop_lb":        test_hot_loop_from(SourceLoop, 1, 1);
      "hot_loop_lb_legacy": test_hot_loop_from(SourceLoop, 0, 1);
      "latency_uc_straddle": test_latency_uop_cache("straddle_target");
      "uc_long_target":     test_latency_uop_cache("long_target");
      "uc_trim_bp2":        test_uc_trim();
      "uc_stale_hint":      test_uc_stale_hint();
      "uc_vtype_exit":      test_uc_vtype();
      "uc_cold_loop":       test_uc_cold_loop();
      "uc_straddle_switch": test_uc_straddle_switch();
      "uc_overlap_switch":  test_uc_overlap_switch();
      "uc_carried_patch": begin
        uop_cache_variant = 1;
        backend.mark_pc.push_back(symbols_h.get("carry_window"));
        test_patch(0);
        $display("result: carry_window %0d times from the uop cache, %0d in all",
                 marks_from(SourceUopCache, symbols_h.get("carry_window")),
                 marks_of(symbols_h.get("carry_window")));
        expect_true(marks_from(SourceUopCache, symbols_h.get("carry_window")) >= 32,
                    "the window ahead of the patched half came from the uop cache");
      end
      "uc_btb_alias":       test_uc_btb_alias();
      "uc_fence_i_fill":    test_uc_fence_i_fill();
      "uc_inval_race":      test_uc_inval_race();
      "uc_evict":           test_uc_evict();
      "uc_check_inval":     test_uc_check_inval();
      "uc_reset_delivery":  test_uc_reset_delivery();
      "uc_asid_alias":      test_uc_asid_alias();
      "lb_exit":            test_lb_exit();
      "lb_call":            test_lb_call();
      "lb_fence_i":         test_lb_fence_i();
      "lb_inval":           test_lb_inval();
      "vsetvl_tags":        test_vsetvl_tags();
      "masked_fma":         test_masked_fma();
      "hot_loop_0",
      "hot_loop_4",
      "hot_loop_8",
      "hot_loop_12",
      "hot_loop_16":        test_hot_loop_from(SourceUopCache, 1, 0);
      "uc_parity":          test_uc_parity();
      "uc_vtype_return":    test_uc_vtype_return();
      "uc_jump_lost":       test_uc_jump(0);
      "uc_jump_lost_l0_off": test_uc_jump(1);
      "noncanonical_sv48":  test_noncanonical(0);
      "noncanonical_bare":  test_noncanonical(1);
      "vtype_trap_return":  test_vtype_trap();
      "vtype_restore":      test_vtype_restore();
      "walk_faults":        test_walk_faults();
      "inval_last_beat":    test_inval_last_beat();
      "vsetvl_loop",
      "vsetvl_after":       test_vsetvl_loop();
      "priv_checks":        test_priv_checks();
      "lb_many_entries":    test_lb_many_entries();
      "uc_vector_loop":     test_uc_vector_loop();
      "uc_cold_refill":     test_uc_cold_refill();
      "uc_alt_end":         test_hot_loop_from(SourceUopCache, 1, 0);
      "uc_vtype_tag_life":  test_uc_vtype_tag_life();
      "uc_fence_i_target":  test_uc_flush_target("patch_site", "fence.i", 6);
      "uc_sfence_target":   test_uc_flush_target("remap_va", "sfence.vma", 3);
      "uc_inval_sweep":     test_uc_inval_sweep();
      "straddle_loop":      test_straddle_loop();
      "uc_bank_collide":    test_hot_loop_from(SourceUopCache, 1, 0, 0);
      "uc_long_end": begin
        backend.mark_pc.push_back(symbols_h.get("long_rest"));
        test_hot_loop_from(SourceUopCache, 1, 0);
        $display("result: the second window past parcel 7 came %0d times from the uop cache",
                 marks_from(SourceUopCache, symbols_h.get("long_rest")));
        expect_true(marks_from(SourceUopCache, symbols_h.get("long_rest")) > 0,
                    "the second window was cached with its end at parcel 15");
      end
      "uc_flip_target":     test_uc_flip_target();
      default: begin
        bit found;
        run_loop_case(base_name, found);
        if (!found) run_delivery_case(base_name, found);
        if (!found) run_sync_case(base_name, found);
        if (!found) run_restart_case(base_name, found);
        if (!found) run_long_case(base_name, found);
        if (!found) run_beats_case(base_name, found);
        if (!found) run_stack_case(base_name, found);
        if (!found) run_step_case(base_name, found);
        if (!found) run_context_case(base_name, found);
        if (!found) run_stepclear_case(base_name, found);
        if (!found) run_evict_case(base_name, found);
        if (!found) run_miss_case(base_name, found);
        if (!found && (fused_variant || uop_cache_variant)) begin
          test_program_only();
        end else if (!found) begin
          check_failures++;
          $error("unknown test %s", config_h.test_name);
        end
      end
    endcase

    repeat (20) @(posedge clk);
    backend.report();
    event_counters.report();
    // The event lines may lag the port by one cycle. The totals may then
    // differ by one cycle's worth at the end of the run, and a reset clears
    // the counts of the cycle in which it was asserted.
    event_uops = event_counters.uops_uop_cache + event_counters.uops_decoder + event_counters.uops_rom +
                 event_counters.uops_loop;
    $display("uops: events %0d, port %0d, %0d in reset cycles", event_uops, backend.uops_delivered,
             backend.reset_uops);
    expect_true(event_uops <= backend.uops_delivered &&
                event_uops + backend.reset_uops + RenameWidth >= backend.uops_delivered,
                "event uop counts add up to the uops transferred to rename");
    $display("empty slots: events %0d, port %0d, %0d in reset cycles", event_counters.rename_empty_slots,
             backend.empty_slots, backend.reset_empty_slots);
    expect_true((event_counters.rename_empty_slots <= backend.empty_slots + RenameWidth) &&
                (backend.empty_slots <= event_counters.rename_empty_slots + backend.reset_empty_slots +
                                        RenameWidth),
                "event count of empty rename slots matches the port");
    // The fence.i of smcfence clears the uop cache before every pass, and
    // every window of asid holds an ecall, so neither program can hit
    if (uop_cache_variant && !(base_name inside {"fence_i_line", "asid_switch"})) expect_uop_cache_delivered();
    if (no_uop_cache_variant) begin
      expect_true(event_counters.uops_uop_cache == 0, "no uop from the uop cache while it is off");
    end

    // Uop-cache misses against the lookup stretches
    miss_check();
    close_cold_start();
    $display("uop_cache_miss: %0d in %0d cycles with lookups off, %0d of them in %0d cycles of single-step; %0d in %0d cycles with lookups on; %0d in all",
             event_counters.off_uop_cache_miss, event_counters.off_cycles, event_counters.step_uop_cache_miss,
             event_counters.step_cycles, event_counters.on_uop_cache_miss, event_counters.on_cycles,
             event_counters.uop_cache_miss);
    expect_true(event_counters.off_uop_cache_miss == 0, "no uop_cache_miss event while uop-cache lookups are off");
    expect_true(event_counters.off_uops_uop_cache == 0, "no uop from the uop cache while its lookups are off");
    expect_true(event_counters.step_uops_loop == 0, "no uop from the loop buffer while single_step is in force");
    if (no_uop_cache_variant) begin
      expect_true(event_counters.off_cycles > 0, "the run was counted with the uop cache off");
    end
    if (cold_starts > 0) begin
      $display("uop_cache_miss: %0d of %0d starts from reset with lookups on counted a miss", cold_counted,
               cold_starts);
      expect_true(cold_counted == cold_starts, "a start from reset with lookups on counts a uop_cache_miss");
    end
    $display("l2: %0d reads, %0d error beats, at most %0d outstanding; walker: %0d walks",
             l2.requests, l2.error_responses, l2.max_outstanding, walker.walks);
    if (backend.error_count + l2.error_count + walker.error_count + check_failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d back-end errors, %0d L2 errors, %0d walker errors, %0d checks",
           backend.error_count, l2.error_count, walker.error_count, check_failures);
    end
  end

endmodule
