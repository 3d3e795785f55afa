// ============================================================================
// tb_ftq_path.sv
// Delivery path choice unit testbench
// ============================================================================

module tb_ftq_path;

  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int Cycles   = 48000;
  localparam int Watchdog = 400;
  localparam int OffBound = 20;

  // Cycles from a restart to parcel 15 to the first legacy report when the
  // target holds only an open first half and the window after it misses. A
  // legacy fetch takes PairLatency cycles to its report, and the uop cache
  // shows the miss three cycles after the restart.
  localparam int PairLatency = 4;
  localparam int PairBound   = 8;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  cfg_t                       cfg;
  ftq_mask_t                  record_live;
  context_t                   context_now;
  ftq_ptr_t                   head;
  ftq_ptr_t                   tail;
  logic [PredWindows-1:0]     alloc_valid;
  bp_window_t                 alloc [PredWindows];
  logic                       restart;
  ftq_ptr_t                   restart_tail;
  vaddr_t                     restart_pc;
  logic                       restart_back;
  logic                       restart_suppress;
  logic                       restart_decode;
  logic                       restart_step;
  logic                       fetch_sent;
  logic                       fetch_sent_redirect;
  logic                       fetch_sent_carried;
  logic                       uop_cache_miss;
  logic                       pair_taken;
  logic                       cut;
  ftq_ptr_t                   cut_tail;
  ftq_ptr_t                   info_ptr [PathInfoPorts];
  ftq_info_t                  info [PathInfoPorts];
  ftq_ptr_t                   fetch_ptr;
  ftq_info_t                  fetch_info;
  logic                       fetch_allow;
  logic                       resume_valid;
  ftq_ptr_t                   resume_ptr;
  logic [UcLookupPorts-1:0]   lookup_valid;
  uc_lookup_t                 lookup [UcLookupPorts];
  logic [UcLookupPorts-1:0]   resp_valid;
  uc_lookup_resp_t            resp [UcLookupPorts];
  logic [UcReqPorts-1:0]      req_valid;
  uc_req_t                    req [UcReqPorts];
  logic [UcReqCountWidth-1:0] req_take;
  logic                       uc_flush_valid;
  ftq_ptr_t                   uc_flush_from;
  logic                       pass_valid;
  ftq_ptr_t                   pass_next;
  logic                       fail_valid;
  ftq_ptr_t                   fail_ftq;
  logic                       fail_carried;
  logic                       trim_done;
  logic                       trim_pass;
  logic                       trim_split;
  parcel_t                    trim_parcel;
  logic                       merge_carry;
  logic                       resume_carried;
  logic                       carry_in;
  logic                       resume_split;
  parcel_t                    resume_parcel;
  logic                       last_valid;
  ftq_ptr_t                   last_ftq;
  parcel_t                    last_end;
  logic                       carry_valid;
  ftq_ptr_t                   carry_ftq;
  path_mode_e                 mode;
  ftq_ptr_t                   uc_next;
  logic                       legacy_flush;
  logic                       legacy_restore;
  vstate_t                    legacy_vstate;
  logic                       lb_exit;
  ftq_ptr_t                   lb_exit_ftq;
  vstate_t                    lb_exit_vstate;
  logic                       path_switch;

  flu_ftq_path u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .cfg_i                 (cfg),
    .context_i             (context_now),
    .head_i                (head),
    .tail_i                (tail),
    .alloc_valid_i         (alloc_valid),
    .alloc_i               (alloc),
    .restart_i             (restart),
    .restart_tail_i        (restart_tail),
    .restart_pc_i          (restart_pc),
    .restart_suppress_i    (restart_suppress),
    .restart_back_i        (restart_back),
    .restart_decode_i      (restart_decode),
    .restart_step_i        (restart_step),
    .cut_i                 (cut),
    .cut_tail_i            (cut_tail),
    .info_ptr_o            (info_ptr),
    .info_i                (info),
    .fetch_ptr_i           (fetch_ptr),
    .fetch_info_i          (fetch_info),
    .fetch_allow_o         (fetch_allow),
    .fetch_withdraw_o      (),
    .resume_valid_o        (resume_valid),
    .resume_ptr_o          (resume_ptr),
    .resume_carried_o      (resume_carried),
    .resume_split_o        (resume_split),
    .resume_parcel_o       (resume_parcel),
    .fetch_sent_i          (fetch_sent),
    .fetch_sent_redirect_i (fetch_sent_redirect),
    .fetch_sent_carried_i  (fetch_sent_carried),
    .lookup_valid_o        (lookup_valid),
    .lookup_o              (lookup),
    .lookup_resp_valid_i   (resp_valid),
    .lookup_resp_i         (resp),
    .record_live_i         (record_live),
    .req_valid_o           (req_valid),
    .req_o                 (req),
    .req_take_i            (req_take),
    .uc_flush_valid_o      (uc_flush_valid),
    .uc_flush_from_o       (uc_flush_from),
    .merge_vstate_i        ('0),
    .merge_carry_i         (merge_carry),
    .uc_pass_valid_i       (pass_valid),
    .uc_pass_next_i        (pass_next),
    .uc_fail_valid_i       (fail_valid),
    .uc_fail_ftq_i         (fail_ftq),
    .uc_fail_carried_i     (fail_carried),
    .trim_done_i           (trim_done),
    .trim_pass_i           (trim_pass),
    .trim_split_i          (trim_split),
    .trim_split_parcel_i   (trim_parcel),
    .legacy_last_valid_i   (last_valid),
    .legacy_last_ftq_i     (last_ftq),
    .legacy_last_end_i     (last_end),
    .carry_out_valid_i     (carry_valid),
    .carry_out_ftq_i       (carry_ftq),
    .lb_hold_i             (1'b0),
    .lb_lock_i             (1'b0),
    .lb_lock_ftq_i         ('0),
    .lb_exit_i             (lb_exit),
    .lb_exit_ftq_i         (lb_exit_ftq),
    .lb_exit_vstate_i      (lb_exit_vstate),
    .mode_o                (mode),
    .uc_next_o             (uc_next),
    .uc_base_o             (),
    .legacy_base_o         (),
    .trim_active_o         (),
    .carry_in_o            (carry_in),
    .trim_ftq_o            (),
    .pair_taken_o          (pair_taken),
    .hint_hit_o            (),
    .suppress_valid_o      (),
    .suppress_ftq_o        (),
    .legacy_flush_o        (legacy_flush),
    .legacy_restore_o      (legacy_restore),
    .legacy_vstate_o       (legacy_vstate),
    .uc_drop_o             (),
    .uc_drop_all_o         (),
    .path_switch_o         (path_switch),
    .uop_cache_miss_o      (uop_cache_miss)
  );

  int cycle;
  int errors;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // The pair flag follows the end of the restart target in the last parcel
  // from the cycle after the target's allocation until the next restart
  logic expect_pair_taken;
  logic pair_flag_known;
  int   pair_flags_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_pair_taken <= 1'b0;
      pair_flag_known   <= 1'b0;
    end else if (restart) begin
      expect_pair_taken <= 1'b0;
      pair_flag_known   <= 1'b0;
    end else if (alloc_valid[0] && (tail == restart_tail) && !pair_flag_known) begin
      expect_pair_taken <= (restart_pc[WindowLsb-1:1] == '1) && alloc[0].taken;
      pair_flag_known   <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && pair_flag_known) begin
      if (pair_taken != expect_pair_taken) begin
        fail($sformatf("pair taken flag %0d, expected %0d", pair_taken, expect_pair_taken));
      end
      if (pair_taken && expect_pair_taken) pair_flags_taken++;
    end
  end

  // --------------------------------------------------------------------------
  // Queue model
  // --------------------------------------------------------------------------

  // Entries are final two cycles after allocation. Each window either hits
  // or misses in the modelled cache, fixed per entry. Half of the entries
  // that end in the last parcel end with an open first half, and the entry
  // after such an entry is cached with a carried-in start. A quarter of
  // those entries are cached with start 0 instead, as code that is also
  // entered at its first parcel leaves them.
  parcel_t   end_parcel [FtqDepth];
  logic      hit_entry  [FtqDepth];
  logic      carried    [FtqDepth];
  logic      carry_out  [FtqDepth];
  parcel_t   start_of   [FtqDepth];
  int        final_at   [FtqDepth];

  function automatic logic live(ftq_ptr_t ptr);
    return ftq_in_range(ptr, head, tail);
  endfunction

  function automatic ftq_info_t info_of(ftq_ptr_t ptr);
    ftq_info_t result;
    result            = '0;
    result.window     = window_addr_t'(ptr.idx);
    result.start      = offset_t'({1'b0, start_of[ptr.idx]});
    result.end_parcel = end_parcel[ptr.idx];
    result.final_end  = live(ptr) && (cycle >= final_at[ptr.idx]);
    return result;
  endfunction

  always_comb begin
    for (int port = 0; port < PathInfoPorts; port++) begin
      info[port] = info_of(info_ptr[port]);
    end
    fetch_info = info_of(fetch_ptr);
  end

  // --------------------------------------------------------------------------
  // Delivery record
  // --------------------------------------------------------------------------

  // Every entry from a restart on must be delivered exactly once, in order,
  // by one path. A failed uop-cache entry is delivered again by the legacy
  // path, and a cut moves the expected entry back to the new tail.
  ftq_ptr_t expect_next;
  int       delivered_legacy;
  int       delivered_uc;
  int       switches;
  int       fails;
  int       trims;
  int       pairs;
  int       splits;
  int       carried_requests;
  int       last_delivery;

  // Directed split at the last parcel, and the entry whose legacy part then
  // holds only an open first half, so that the legacy path reports neither
  // its last uop nor, before the next window is fetched, its carry-out
  logic     directed_split;
  logic     force_restart;
  ftq_ptr_t directed_target;
  logic     directed_resumed;
  logic     directed_next_done;
  logic     silent_valid;
  ftq_ptr_t silent_ftq;

  // Directed restart to parcel 15 of a target cached with an open first half
  // alone, ahead of a window that misses, and the legacy fetch of that
  // window while both paths run
  logic     directed_pair;
  int       pair_restart_cycle;
  int       pair_report_cycle;
  logic     pair_sent;
  int       pair_sent_cycle;

  task automatic deliver(ftq_ptr_t ptr, string path);
    if ($test$plusargs("trace")) $display("cycle %0d: %s delivers %0d", cycle, path, ptr.idx);
    if (ptr != expect_next) begin
      fail($sformatf("%s delivered entry %0d, expected %0d", path, ptr.idx, expect_next.idx));
    end
    expect_next   = ftq_inc(ptr, 1);
    last_delivery = cycle;
    if (directed_split && (ptr == ftq_inc(directed_target, 1))) directed_next_done = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  typedef struct {
    ftq_ptr_t ftq;
    int       due;
  } pending_t;

  // Outputs of the cycle, taken before the rising edge
  logic [UcLookupPorts-1:0] s_lookup_valid;
  uc_lookup_t               s_lookup [UcLookupPorts];
  uc_req_t                  s_req [UcReqPorts];
  logic [UcReqPorts-1:0]    s_req_valid;
  logic                     s_fetch_allow;
  logic                     s_resume_valid;
  ftq_ptr_t                 s_resume_ptr;
  path_mode_e               s_mode;
  ftq_ptr_t                 s_uc_next;
  logic                     s_legacy_flush;
  logic                     s_path_switch;
  logic                     s_resume_carried;
  logic                     s_resume_split;
  parcel_t                  s_resume_parcel;

  // Requests taken, from the requests of this cycle's inputs
  task automatic take();
    int count;
    count = 0;
    for (int k = 0; k < UcReqPorts; k++) begin
      if (req_valid[k] && (count == k) && (directed_pair || $urandom_range(0, 3) != 0)) count++;
    end
    req_take = UcReqCountWidth'(count);
  endtask

  logic     s_refuse;
  ftq_ptr_t s_refuse_prev;
  logic     s_carry_in;
  ftq_ptr_t s_switch_prev;
  int       carried_switches;
  int       overlap_refusals;
  int       carried_holds;
  logic     s_switch_start;
  ftq_ptr_t s_fetch_ptr;
  logic     s_prev_marked;
  ftq_ptr_t carry_entry [FtqDepth];
  logic     carry_known [FtqDepth];

  logic     s_switch_in;
  logic     s_switch_in_next;
  logic     s_switch_done;
  logic     switch_flush_due;
  ftq_ptr_t s_switch_ptr;
  int       cuts;
  int       cuts_beside_switch;

  task automatic sample();
    s_switch_in      = u_dut.switch_in_q;
    s_switch_in_next = u_dut.switch_in_d;
    s_switch_done    = u_dut.switch_in_done;
    s_switch_start   = u_dut.start_switch_in;
    s_fetch_ptr      = u_dut.fetch_ptr_i;
    s_prev_marked    = u_dut.hint_valid_q[ftq_inc(u_dut.fetch_ptr_i, '1).idx];
    s_switch_ptr     = u_dut.switch_ptr_q;
    s_refuse      = u_dut.switch_in_abort;
    s_refuse_prev = u_dut.switch_prev;
    s_carry_in    = carry_in;
    s_switch_prev = u_dut.switch_prev;
    s_lookup_valid = lookup_valid;
    s_lookup       = lookup;
    s_req          = req;
    s_req_valid    = req_valid;
    s_fetch_allow  = fetch_allow;
    s_resume_valid = resume_valid;
    s_resume_ptr   = resume_ptr;
    s_mode         = mode;
    s_uc_next      = uc_next;
    s_legacy_flush = legacy_flush;
    s_path_switch  = path_switch;
    s_resume_carried = resume_carried;
    s_resume_split   = resume_split;
    s_resume_parcel  = resume_parcel;
  endtask

  // Steady traffic for the directed case: no restarts, overrides, failures
  // or carry-outs, and every window cached
  logic steady;
  logic alloc_held;

  pending_t uc_pending[$];
  pending_t legacy_pending[$];
  ftq_ptr_t head_target;
  int       trim_due;
  logic     trim_wait;
  logic     head_taken;
  logic     head_pair;
  logic     split_wait;
  ftq_ptr_t split_target;
  parcel_t  split_parcel;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg          = '0;
    record_live  = '1;
    steady       = 1'b0;
    alloc_held   = 1'b0;
    context_now  = '0;
    restart_suppress    = 1'b0;
    restart_decode      = 1'b0;
    restart_step        = 1'b0;
    fetch_sent          = 1'b0;
    fetch_sent_redirect = 1'b0;
    fetch_sent_carried  = 1'b0;
    head         = '0;
    tail         = '0;
    alloc_valid  = '0;
    alloc        = '{default: '0};
    restart      = 1'b0;
    restart_tail = '0;
    restart_pc   = '0;
    restart_back = 1'b0;
    cut          = 1'b0;
    cut_tail     = '0;
    fetch_ptr    = '0;
    resp_valid   = '0;
    resp         = '{default: '0};
    req_take     = '0;
    pass_valid   = 1'b0;
    pass_next    = '0;
    fail_valid   = 1'b0;
    fail_ftq     = '0;
    trim_done    = 1'b0;
    trim_pass    = 1'b0;
    trim_split   = 1'b0;
    trim_parcel  = '0;
    merge_carry  = 1'b0;
    head_pair    = 1'b0;
    split_wait   = 1'b0;
    last_valid   = 1'b0;
    last_ftq     = '0;
    last_end     = '0;
    carry_valid  = 1'b0;
    carry_ftq    = '0;
    expect_next  = '0;
    carry_known  = '{default: 1'b0};
    start_of     = '{default: '0};
    carried      = '{default: 1'b0};
    carry_out    = '{default: 1'b0};
    lb_exit      = 1'b0;
    lb_exit_ftq  = '0;
    lb_exit_vstate = '0;
    carried_switches = 0;
    switch_flush_due = 1'b0;
    directed_split   = 1'b0;
    force_restart    = 1'b0;
    directed_target  = '0;
    directed_resumed = 1'b0;
    directed_next_done = 1'b0;
    silent_valid     = 1'b0;
    silent_ftq       = '0;
    directed_pair    = 1'b0;
    pair_restart_cycle = 0;
    pair_report_cycle  = -1;
    pair_sent        = 1'b0;
    pair_sent_cycle  = 0;
    fail_carried     = 1'b0;
    overlap_refusals = 0;
    carried_holds    = 0;
    cuts             = 0;
    cuts_beside_switch = 0;
    trim_wait    = 1'b0;
    head_taken   = 1'b0;
    last_delivery = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      drive();
      #1;
      take();
      #1;
      sample();
      @(posedge clk);
      #1;
      observe();
    end

    // A restart whose target ends with an open first half in parcel 15, is
    // cached up to parcel 14 and splits at parcel 15, ahead of an entry
    // cached with a carried-in start. The entry after the target must be
    // delivered.
    directed_split = 1'b1;
    force_restart  = 1'b1;
    for (int k = 0; k < 300; k++) begin
      @(negedge clk);
      drive();
      #1;
      take();
      #1;
      sample();
      @(posedge clk);
      #1;
      observe();
      cycle++;
    end
    req_take = '0;
    if (!directed_resumed) begin
      fail("directed split: no split resume at parcel 15");
    end else if (!directed_next_done) begin
      fail($sformatf("directed split: entry %0d after the split target %0d not delivered",
                     ftq_inc(directed_target, 1).idx, directed_target.idx));
    end
    $display("directed split: target %0d resumed at parcel 15, next entry delivered %0d", directed_target.idx,
             directed_next_done);
    directed_split = 1'b0;

    // A restart to parcel 15 of a target whose cached entry holds only an
    // open first half, ahead of a window that misses in the uop cache. The
    // legacy path must report the instruction within PairBound cycles.
    directed_pair = 1'b1;
    force_restart = 1'b1;
    for (int k = 0; k < 60; k++) begin
      step(-1);
    end
    req_take = '0;
    if (pair_report_cycle < 0) begin
      fail("directed pair: no legacy report after the restart");
    end else if (pair_report_cycle - pair_restart_cycle > PairBound) begin
      fail($sformatf("directed pair: first legacy report %0d cycles after the restart, bound %0d",
                     pair_report_cycle - pair_restart_cycle, PairBound));
    end
    $display("directed pair: first legacy report %0d cycles after the restart to parcel 15",
             pair_report_cycle - pair_restart_cycle);
    directed_pair = 1'b0;

    // A loop-buffer exit restores the legacy path at its entry with the
    // vtype of the replayed loop, shown to the sequencer in the next cycle
    @(negedge clk);
    lb_exit        = 1'b1;
    lb_exit_ftq    = expect_next;
    lb_exit_vstate = '{unknown: 1'b0, tag: vset_tag_t'($urandom), vtype: vtype_t'($urandom)};
    @(posedge clk);
    #1;
    lb_exit = 1'b0;
    if (!legacy_restore || (legacy_vstate != lb_exit_vstate)) begin
      fail("loop-buffer exit without its vtype restored to the legacy path");
    end

    $display("legacy %0d, uop cache %0d, switches %0d, failed entries %0d, trims %0d, pairs %0d, splits %0d, carried requests %0d, carried switches %0d, start-0 refusals %0d, cuts %0d, cuts beside a pending switch %0d, cycles at a carried entry after a missed entry %0d",
             delivered_legacy, delivered_uc, switches, fails, trims, pairs, splits, carried_requests,
             carried_switches, overlap_refusals, cuts, cuts_beside_switch, carried_holds);
    if (delivered_uc < 1000 || switches < 50 || fails < 10 || trims < 10 || pairs < 5 || splits < 3 ||
        carried_requests < 50 || carried_switches < 5 || overlap_refusals < 5 || cuts_beside_switch < 5 ||
        carried_holds < 5) begin
      fail("too little traffic on one of the paths");
    end
    $display("cycles with the pair taken flag set %0d", pair_flags_taken);
    if (pair_flags_taken == 0) fail("no restart pair with its target ended taken");

    off_case();
    step_case();
    miss_cases();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // One cycle of the queue model. A count of 0 or more replaces the random
  // take, and the requests it takes must be offered.
  task automatic step(int count);
    @(negedge clk);
    drive();
    #1;
    take();
    if (count >= 0) begin
      if (count > 0 && !req_valid[count-1]) begin
        fail($sformatf("take of %0d requests with %b offered", count, req_valid));
      end
      req_take = UcReqCountWidth'(count);
    end
    #1;
    sample();
    @(posedge clk);
    #1;
    observe();
    cycle++;
  endtask

  // --------------------------------------------------------------------------
  // Uop cache turned off at an unmarked entry
  // --------------------------------------------------------------------------

  // The path choice makes no relookup while the uop cache is disabled. The
  // path is put on the uop cache, the record of the entry after the
  // next one is failed so that its mark drops, the next entry is taken alone
  // and the uop cache is turned off as the unmarked entry becomes next. The
  // path must resume the legacy path at that entry within OffBound cycles,
  // and every entry must then be delivered in order.
  task automatic off_case();
    ftq_ptr_t unmarked;
    int       waited;
    int       switch_cycles;

    // Reset of the path choice and the queue model
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    head        = '0;
    tail        = '0;
    fetch_ptr   = '0;
    expect_next = '0;
    uc_pending.delete();
    legacy_pending.delete();
    carry_known = '{default: 1'b0};
    carry_out   = '{default: 1'b0};
    carried     = '{default: 1'b0};
    start_of    = '{default: '0};
    resp_valid  = '0;
    last_valid  = 1'b0;
    trim_wait   = 1'b0;
    head_taken  = 1'b0;
    head_pair   = 1'b0;
    split_wait  = 1'b0;
    steady      = 1'b1;
    last_delivery = cycle;
    rst_n = 1'b1;

    // Uop-cache path with two final entries ahead
    waited = 0;
    while (!((mode == PATH_UC) && req_valid[0] && live(ftq_inc(uc_next, 1)) &&
             info_of(ftq_inc(uc_next, 1)).final_end)) begin
      step((mode == PATH_UC) ? 0 : -1);
      waited++;
      if (waited > 1000) begin
        $fatal(1, "off case: path never reached the uop cache with two entries ahead");
      end
    end

    // Failed record of the entry after the next one
    unmarked                  = ftq_inc(uc_next, 1);
    record_live[unmarked.idx] = 1'b0;
    step(0);
    record_live = '1;
    if (u_dut.hint_valid_q[unmarked.idx]) begin
      fail($sformatf("off case: mark of entry %0d kept after its record failed", unmarked.idx));
    end

    // Next entry taken alone, then the uop cache off
    step(1);
    if (uc_next != unmarked) begin
      fail($sformatf("off case: next entry %0d after the take, expected %0d", uc_next.idx, unmarked.idx));
    end
    cfg.uop_cache_off = 1'b1;
    alloc_held        = 1'b1;

    // Legacy path resumed at the unmarked entry
    waited = 0;
    while (mode != PATH_LEGACY) begin
      step(-1);
      waited++;
      if (waited > OffBound) begin
        $fatal(1, "off case: path still on the uop cache %0d cycles after it was turned off, next entry %0d",
               OffBound, uc_next.idx);
      end
    end
    if (!resume_valid || (resume_ptr != unmarked)) begin
      fail($sformatf("off case: legacy path resumed at %0d (valid %0d), expected %0d", resume_ptr.idx,
                     resume_valid, unmarked.idx));
    end
    switch_cycles = waited;

    // Every entry delivered
    waited = 0;
    while (live(expect_next)) begin
      step(-1);
      waited++;
      if (waited > Watchdog) begin
        $fatal(1, "off case: entry %0d not delivered", expect_next.idx);
      end
    end
    $display("off case: legacy path resumed at entry %0d after %0d cycles, every entry delivered",
             unmarked.idx, switch_cycles);
  endtask

  // --------------------------------------------------------------------------
  // Directed restarts: path choice under single-step and the miss event
  // --------------------------------------------------------------------------

  // Each case starts from reset and drives the queue, legacy fetch and the
  // uop cache by hand. Legacy fetch sends the restart request in the cycle
  // after the restart and then one request a cycle while the path choice
  // allows it, and a carried resume first reads the entry before the resume
  // again. The context takes the single-step of a restart at its end, as
  // the queue's context register does. The miss event is counted over the
  // case and compared with one count for each entry that the legacy path
  // delivers (doc/interface.rst, section 3.6).
  int       d_events;
  logic     d_redirect_due;
  logic     d_carried_due;
  logic     d_take;
  ftq_ptr_t d_taken [$];

  task automatic d_clear();
    restart          = 1'b0;
    restart_back     = 1'b0;
    restart_suppress = 1'b0;
    restart_decode   = 1'b0;
    restart_step     = 1'b0;
    cut              = 1'b0;
    alloc_valid      = '0;
    fail_valid       = 1'b0;
    fail_carried     = 1'b0;
    pass_valid       = 1'b0;
    trim_done        = 1'b0;
    trim_pass        = 1'b0;
    trim_split       = 1'b0;
    carry_valid      = 1'b0;
    last_valid       = 1'b0;
  endtask

  task automatic d_reset();
    @(negedge clk);
    rst_n = 1'b0;
    d_clear();
    repeat (3) @(negedge clk);
    cfg            = '0;
    record_live    = '1;
    context_now    = '0;
    head           = '0;
    tail           = '0;
    fetch_ptr      = '0;
    resp_valid     = '0;
    merge_carry    = 1'b0;
    req_take       = '0;
    fetch_sent     = 1'b0;
    d_events       = 0;
    d_redirect_due = 1'b0;
    d_carried_due  = 1'b0;
    d_take         = 1'b1;
    d_taken.delete();
    hit_entry      = '{default: 1'b0};
    carried        = '{default: 1'b0};
    carry_out      = '{default: 1'b0};
    start_of       = '{default: '0};
    rst_n = 1'b1;
  endtask

  // Window at allocation slot k with its cache outcome
  task automatic d_alloc(int k, parcel_t start, parcel_t end_at, logic hit);
    ftq_ptr_t slot;
    slot                 = ftq_inc(tail, (FtqIdxWidth + 1)'(k));
    alloc_valid[k]       = 1'b1;
    alloc[k]             = '0;
    alloc[k].pc          = {window_addr_t'(slot.idx), start, 1'b0};
    alloc[k].end_parcel  = end_at;
    end_parcel[slot.idx] = end_at;
    start_of[slot.idx]   = start;
    hit_entry[slot.idx]  = hit;
    final_at[slot.idx]   = cycle + 2;
  endtask

  task automatic d_restart(ftq_ptr_t target, parcel_t start, logic back, logic step);
    restart      = 1'b1;
    restart_back = back;
    restart_tail = target;
    restart_pc   = {window_addr_t'(target.idx), start, 1'b0};
    restart_step = step;
  endtask

  // One cycle with the inputs set by the case
  task automatic d_step();
    logic       sent;
    logic       s_restart;
    ftq_ptr_t   s_restart_tail;
    logic       s_step;
    logic       s_cut;
    ftq_ptr_t   s_cut_tail;
    int         allocated;
    int         count;

    #1;
    sent                = 1'b0;
    fetch_sent          = 1'b0;
    fetch_sent_redirect = 1'b0;
    fetch_sent_carried  = 1'b0;
    if (d_redirect_due) begin
      fetch_sent          = 1'b1;
      fetch_sent_redirect = 1'b1;
    end else if (fetch_allow && live(fetch_ptr) && !resume_valid && (mode != PATH_UC)) begin
      fetch_sent         = 1'b1;
      fetch_sent_carried = d_carried_due;
      sent               = 1'b1;
    end
    count = 0;
    for (int k = 0; k < UcReqPorts; k++) begin
      if (d_take && req_valid[k] && (count == k)) count++;
    end
    req_take = UcReqCountWidth'(count);
    for (int k = 0; k < count; k++) d_taken.push_back(req[k].ftq);
    #1;
    sample();
    s_restart      = restart;
    s_restart_tail = restart_tail;
    s_step         = restart_step;
    s_cut          = cut;
    s_cut_tail     = cut_tail;
    allocated      = $countones(alloc_valid);
    @(posedge clk);
    #1;
    if (uop_cache_miss === 1'b1) d_events++;
    if (uop_cache_miss === 1'bx) fail("directed: unknown miss event");

    resp_valid = '0;
    for (int port = 0; port < UcLookupPorts; port++) begin
      if (s_lookup_valid[port]) begin
        resp_valid[port]   = 1'b1;
        resp[port]         = '0;
        resp[port].ftq     = s_lookup[port].ftq;
        resp[port].hit     = hit_entry[s_lookup[port].ftq.idx];
        resp[port].carried = resp[port].hit && carried[s_lookup[port].ftq.idx];
      end
    end

    d_redirect_due = 1'b0;
    if (s_restart) begin
      resp_valid                   = '0;
      tail                         = s_restart_tail;
      fetch_ptr                    = ftq_inc(s_restart_tail, 1);
      context_now.single_step      = s_step;
      d_redirect_due               = 1'b1;
      d_carried_due                = 1'b0;
    end else begin
      if (s_cut) begin
        tail = s_cut_tail;
        if (ftq_before(s_cut_tail, fetch_ptr, head)) fetch_ptr = s_cut_tail;
      end
      tail = ftq_inc(tail, (FtqIdxWidth + 1)'(allocated));
      if (s_resume_valid) begin
        fetch_ptr     = s_resume_carried ? ftq_inc(s_resume_ptr, '1) : s_resume_ptr;
        d_carried_due = s_resume_carried;
      end else if (s_mode == PATH_UC) begin
        fetch_ptr = s_uc_next;
      end else if (sent) begin
        fetch_ptr     = ftq_inc(fetch_ptr, 1);
        d_carried_due = 1'b0;
      end
    end
    cycle++;
    @(negedge clk);
    d_clear();
  endtask

  // Quiet cycles, then the event count against the entries the legacy path
  // delivered
  task automatic d_expect(string name, int entries);
    repeat (8) d_step();
    if (d_events != entries) begin
      fail($sformatf("%s: %0d uop-cache miss events, expected %0d", name, d_events, entries));
    end
    $display("%s: %0d uop-cache miss events for %0d entries from the legacy path", name, d_events, entries);
  endtask

  // A trap-and-redirect that sets single-step after one that cleared it, and
  // the reverse. The path choice must follow the single-step of the restart
  // itself: with it set the legacy path runs alone and no uop-cache request
  // is made, and with it clear both paths run and the target is requested in
  // the cycle after the restart.
  task automatic step_case();
    ftq_ptr_t target;
    logic     steps [4];
    int       earlier;

    steps   = '{1'b1, 1'b0, 1'b1, 1'b0};
    earlier = errors;
    d_reset();
    foreach (steps[k]) begin
      target = tail;
      d_restart(target, '0, 1'b1, steps[k]);
      d_step();
      if (steps[k]) begin
        if (mode != PATH_LEGACY) begin
          fail($sformatf("step case: restart %0d with single-step runs path mode %0d", k, mode));
        end
      end else begin
        if ((mode != PATH_BOTH) || !req_valid[0] || !req[0].now || (req[0].ftq != target)) begin
          fail($sformatf("step case: restart %0d without single-step gives mode %0d and head request %b",
                         k, mode, req_valid));
        end
      end
      d_alloc(0, '0, parcel_t'(Parcels - 1), 1'b1);
      d_alloc(1, '0, parcel_t'(Parcels - 1), 1'b1);
      for (int wait_cycles = 0; wait_cycles < 6; wait_cycles++) begin
        if (steps[k] && (req_valid != '0)) begin
          fail($sformatf("step case: uop-cache request after restart %0d with single-step", k));
        end
        d_step();
      end
    end
    if (errors == earlier) $display("step case: the path choice followed the single-step of four restarts");
  endtask

  // A restart to parcel 15 with both paths running. The restart request and
  // the carried-in window's request are sent, and the outcome of the uop
  // cache comes 4 cycles after the restart.
  task automatic pair_start(output ftq_ptr_t target);
    d_reset();
    target = tail;
    d_restart(target, parcel_t'(Parcels - 1), 1'b1, 1'b0);
    d_step();
    d_alloc(0, parcel_t'(Parcels - 1), parcel_t'(Parcels - 1), 1'b1);
    d_alloc(1, '0, parcel_t'(Parcels - 1), 1'b1);
    d_step();
    d_step();
    if (mode != PATH_BOTH) fail("pair start: both paths do not run");
  endtask

  task automatic miss_cases();
    ftq_ptr_t target;

    // The target passes and the carried-in window fails its check. The
    // legacy path is flushed and resumes at the window, its one entry.
    pair_start(target);
    fail_valid = 1'b1;
    fail_ftq   = ftq_inc(target, 1);
    d_step();
    d_expect("window failed", 1);

    // The target fails with its carried-in window, and the legacy path goes
    // on with both
    pair_start(target);
    trim_done = 1'b1;
    trim_pass = 1'b0;
    d_step();
    d_expect("target failed", 2);

    // A predictor cut of the carried-in window ends both paths, and the
    // legacy path goes on with the target and fetches the new window after it
    pair_start(target);
    cut      = 1'b1;
    cut_tail = ftq_inc(target, 1);
    d_step();
    d_alloc(0, '0, parcel_t'(Parcels - 1), 1'b0);
    d_step();
    d_expect("pair cut", 2);

    // A decode redirect in the carried-in window ends both paths, and the
    // legacy path goes on with the target and the window. The redirect's own
    // request follows at once, so two of the three counts fall due together.
    pair_start(target);
    restart        = 1'b1;
    restart_decode = 1'b1;
    restart_tail   = ftq_inc(target, 2);
    restart_pc     = {window_addr_t'(restart_tail.idx), parcel_t'(3), 1'b0};
    d_step();
    d_alloc(0, parcel_t'(3), parcel_t'(Parcels - 1), 1'b0);
    d_step();
    d_expect("decode redirect in the window", 3);

    // A fusion-suppress refetch and a decode redirect run the legacy path
    // alone, and their own requests count
    d_reset();
    target = tail;
    d_restart(target, '0, 1'b1, 1'b0);
    restart_suppress = 1'b1;
    d_step();
    if (mode != PATH_LEGACY) fail("suppress: both paths run");
    d_alloc(0, '0, parcel_t'(Parcels - 1), 1'b1);
    d_alloc(1, '0, parcel_t'(Parcels - 1), 1'b0);
    d_alloc(2, '0, parcel_t'(Parcels - 1), 1'b0);
    d_step();
    d_expect("fusion-suppress refetch", 3);

    d_reset();
    target = tail;
    d_restart(target, '0, 1'b0, 1'b0);
    restart_decode = 1'b1;
    d_step();
    d_alloc(0, '0, parcel_t'(Parcels - 1), 1'b1);
    d_alloc(1, '0, parcel_t'(Parcels - 1), 1'b0);
    d_alloc(2, '0, parcel_t'(Parcels - 1), 1'b0);
    d_step();
    d_expect("decode redirect", 3);

    // The uop cache delivers the target and the entry after it, which ends
    // with an open first half, and the next entry misses. The legacy path
    // resumes there and first reads the last parcel of the delivered entry
    // again, which is no entry of its own.
    d_reset();
    target = tail;
    d_restart(target, '0, 1'b1, 1'b0);
    d_step();
    d_alloc(0, '0, parcel_t'(Parcels - 1), 1'b1);
    d_alloc(1, '0, parcel_t'(Parcels - 1), 1'b1);
    d_alloc(2, '0, parcel_t'(Parcels - 1), 1'b0);
    carry_out[ftq_inc(target, 1).idx] = 1'b1;
    d_step();
    d_step();
    trim_done = 1'b1;
    trim_pass = 1'b1;
    d_step();
    for (int wait_cycles = 0; (wait_cycles < 20) && !resume_valid; wait_cycles++) begin
      // Passes two cycles after each take, and the merge's carry state
      // from the open first half
      if (d_taken.size() > 1) begin
        pass_valid = 1'b1;
        pass_next  = ftq_inc(d_taken[1], 1);
        d_taken.delete(1);
      end
      merge_carry = 1'b1;
      d_step();
    end
    if (!resume_valid || !resume_carried) fail("carried resume: no carried resume after the uop-cache entries");
    d_expect("carried resume", 1);
    merge_carry = 1'b0;
  endtask

  // Inputs of one cycle, set at the falling edge
  task automatic drive();
    ftq_count_t used;
    int         room;
    int         count;
    ftq_ptr_t   limit;

    restart      = 1'b0;
    restart_back = 1'b0;
    cut          = 1'b0;
    alloc_valid  = '0;
    fail_valid   = 1'b0;
    pass_valid   = 1'b0;
    trim_done    = 1'b0;
    trim_split   = 1'b0;
    carry_valid  = 1'b0;
    merge_carry  = ($urandom_range(0, 3) == 0);

    // Retire entries whose uops have left both paths
    limit = expect_next;
    if (legacy_pending.size() > 0) limit = legacy_pending[0].ftq;
    if (uc_pending.size() > 0 && ftq_before(uc_pending[0].ftq, limit, head)) limit = uc_pending[0].ftq;
    if (trim_wait && ftq_before(head_target, limit, head)) limit = head_target;
    while (head != tail && ftq_before(head, limit, head) && $urandom_range(0, 1)) begin
      head = ftq_inc(head, 1);
    end

    // Back-end restart now and then
    if (!steady && (force_restart || (!directed_split && !directed_pair &&
                                      ($urandom_range(0, 399) == 0)))) begin
      restart      = 1'b1;
      restart_back = 1'b1;
      restart_tail = ftq_inc(expect_next, 0);
      restart_pc   = {window_addr_t'(restart_tail.idx), parcel_t'(0), 1'b0};
      if (directed_pair || (!force_restart && ($urandom_range(0, 1) == 0))) begin
        restart_pc[WindowLsb-1:1] = '1;
      end
      if (directed_pair) pair_restart_cycle = cycle;
      if (force_restart) directed_target = restart_tail;
      force_restart = 1'b0;
      start_of[restart_tail.idx] = restart_pc[WindowLsb-1:1];
      last_valid   = 1'b0;
      return;
    end

    // Predictor override now and then. It rewrites the oldest entry that is
    // not final and cuts the entries after it, and nothing is allocated in
    // its cycle.
    if (!steady && !directed_split && !directed_pair && !trim_wait && !split_wait &&
        $urandom_range(0, 19) == 0) begin
      for (ftq_ptr_t ptr = head; ptr != tail; ptr = ftq_inc(ptr, 1)) begin
        if (cycle < final_at[ptr.idx]) begin
          cut      = 1'b1;
          cut_tail = ftq_inc(ptr, 1);
          break;
        end
      end
    end

    // Allocation of up to three windows, half of them cached
    used = ftq_distance(head, tail);
    room = FtqDepth - 3 - int'(used);
    count = (room > 0 && !cut && !alloc_held) ? $urandom_range(0, 3) : 0;
    if (directed_pair && (room >= 3) && !cut) count = 3;
    for (int k = 0; k < count; k++) begin
      ftq_ptr_t slot;
      slot                       = ftq_inc(tail, (FtqIdxWidth + 1)'(k));
      alloc_valid[k]             = 1'b1;
      alloc[k]                   = '0;
      alloc[k].pc                = {window_addr_t'(slot.idx), parcel_t'(0), 1'b0};
      alloc[k].end_parcel        = parcel_t'($urandom_range(0, Parcels - 1));
      end_parcel[slot.idx]       = alloc[k].end_parcel;
      hit_entry[slot.idx]        = steady || ($urandom_range(0, 9) < 8);
      carry_out[slot.idx]        = !steady && (alloc[k].end_parcel == parcel_t'(Parcels - 1)) &&
                                   ($urandom_range(0, 1) == 0);
      carried[slot.idx]          = carry_out[ftq_inc(slot, '1).idx] && ($urandom_range(0, 3) != 0);
      start_of[slot.idx]         = '0;

      // The restart target is allocated with the restart PC
      if (slot == restart_tail) begin
        alloc[k].pc        = restart_pc;
        alloc[k].taken     = !directed_pair && ($urandom_range(0, 3) == 0);
        start_of[slot.idx] = restart_pc[WindowLsb-1:1];
      end
      if (directed_split && (slot == directed_target)) begin
        alloc[k].end_parcel  = parcel_t'(Parcels - 1);
        end_parcel[slot.idx] = parcel_t'(Parcels - 1);
        hit_entry[slot.idx]  = 1'b1;
        carry_out[slot.idx]  = 1'b1;
      end else if (directed_split && (slot == ftq_inc(directed_target, 1))) begin
        hit_entry[slot.idx] = 1'b1;
        carried[slot.idx]   = 1'b1;
      end
      if (directed_pair && (slot == restart_tail)) begin
        alloc[k].end_parcel  = parcel_t'(Parcels - 1);
        end_parcel[slot.idx] = parcel_t'(Parcels - 1);
        hit_entry[slot.idx]  = 1'b1;
        carry_out[slot.idx]  = 1'b1;
      end else if (directed_pair && (slot == ftq_inc(restart_tail, 1))) begin
        hit_entry[slot.idx] = 1'b0;
        carried[slot.idx]   = 1'b0;
      end
      final_at[slot.idx]         = cycle + 2;
    end

    // Uop-cache passes in order and an occasional failure
    if (uc_pending.size() > 0 && uc_pending[0].due <= cycle) begin
      if (!steady && !directed_split && !directed_pair && !trim_wait &&
          $urandom_range(0, 24) == 0) begin
        fail_valid = 1'b1;
        fail_ftq   = uc_pending[0].ftq;
      end else begin
        pass_valid = 1'b1;
        pass_next  = ftq_inc(uc_pending[0].ftq, 1);
      end
    end

    // Trim of a restart target, three cycles after its take. The carried-in
    // window of a pair may instead fail its check, and a pass may split.
    if (trim_wait && head_taken && (cycle >= trim_due)) begin
      if (head_pair && (directed_pair || $urandom_range(0, 7) == 0)) begin
        fail_valid = 1'b1;
        fail_ftq   = head_target;
      end else begin
        trim_done   = 1'b1;
        trim_pass   = ($urandom_range(0, 3) != 0);
        trim_split  = trim_pass && ($urandom_range(0, 3) == 0);
        trim_parcel = parcel_t'($urandom_range(1, Parcels - 1));
        if (directed_split) begin
          trim_pass   = 1'b1;
          trim_split  = 1'b1;
          trim_parcel = parcel_t'(Parcels - 1);
        end
      end
    end

    // The merge reports whether the entry before a failed one ends with an
    // open first half
    fail_carried = fail_valid && carry_out[ftq_inc(fail_ftq, '1).idx];

    // Legacy path: last uop of each fetched entry some cycles later, and a
    // carry-out now and then instead. The merge keeps the newest legacy uop
    // until the legacy path is flushed.
    if (legacy_pending.size() > 0 && legacy_pending[0].due <= cycle &&
        !(silent_valid && (legacy_pending[0].ftq == silent_ftq))) begin
      if (!steady && !directed_pair && $urandom_range(0, 19) == 0) begin
        carry_valid = 1'b1;
        carry_ftq   = legacy_pending[0].ftq;
      end else begin
        last_valid = 1'b1;
        last_ftq   = legacy_pending[0].ftq;
        last_end   = end_parcel[legacy_pending[0].ftq.idx] -
                     parcel_t'(carry_out[legacy_pending[0].ftq.idx]);
      end
      if (directed_pair && (pair_report_cycle < 0)) pair_report_cycle = cycle;
    end
  endtask

  // Outputs of the cycle, seen after the rising edge
  task automatic observe();
    pending_t item;
    logic     pair_open;
    logic     pair_to_legacy;

    pair_open      = trim_wait && head_pair;
    pair_to_legacy = 1'b0;

    // Lookup responses for the next cycle
    resp_valid = '0;
    for (int port = 0; port < UcLookupPorts; port++) begin
      if (s_lookup_valid[port]) begin
        resp_valid[port]  = 1'b1;
        resp[port]        = '0;
        resp[port].ftq    = s_lookup[port].ftq;
        resp[port].hit    = hit_entry[s_lookup[port].ftq.idx];
        resp[port].carried = resp[port].hit && carried[s_lookup[port].ftq.idx];
      end
    end
    if (restart) begin
      resp_valid = '0;
    end

    // A completed switch into the uop cache flushes the legacy path in the
    // next cycle, because the aligner may still hold the open first half of
    // the entry before the switch
    if (switch_flush_due && !s_legacy_flush) begin
      fail("switch into the uop cache without a legacy flush");
    end
    switch_flush_due = s_switch_done && !s_refuse && !restart;

    if (restart) begin
      // The restart target goes to the legacy fetch at once
      uc_pending.delete();
      legacy_pending.delete();
      carry_known = '{default: 1'b0};
      silent_valid = 1'b0;
      pair_sent    = 1'b0;
      expect_next = restart_tail;
      trim_wait   = 1'b1;
      head_taken  = 1'b0;
      head_pair   = (restart_pc[WindowLsb-1:1] == '1);
      head_target = head_pair ? ftq_inc(restart_tail, 1) : restart_tail;
      split_wait  = 1'b0;
      fetch_ptr   = ftq_inc(restart_tail, 1);
      tail        = ftq_inc(restart_tail, 0);
      return;
    end

    // A cut drops the legacy fetches past its new tail, which are all of
    // entries that are not final, and moves delivery back to that tail
    if (cut) begin
      pending_t kept[$];
      cuts++;
      foreach (legacy_pending[k]) begin
        if (ftq_before(legacy_pending[k].ftq, cut_tail, head)) kept.push_back(legacy_pending[k]);
      end
      legacy_pending = kept;
      if (ftq_distance(head, expect_next) > ftq_distance(head, cut_tail)) expect_next = cut_tail;
      if (ftq_distance(head, fetch_ptr) > ftq_distance(head, cut_tail)) fetch_ptr = cut_tail;
      tail = cut_tail;
    end

    // A pending switch into the uop cache ends only by its completion, a
    // refusal, a restart or a cut of its entry
    if (s_switch_in && !s_switch_in_next && !s_switch_done && !s_refuse && !restart &&
        !(cut && !ftq_before(s_switch_ptr, cut_tail, head))) begin
      fail($sformatf("pending switch at entry %0d dropped", s_switch_ptr.idx));
    end
    if (s_switch_in && cut && ftq_before(s_switch_ptr, cut_tail, head)) begin
      cuts_beside_switch++;
    end

    if (alloc_valid != '0) begin
      tail = ftq_inc(tail, (FtqIdxWidth + 1)'($countones(alloc_valid)));
    end

    // Uop-cache deliveries
    for (int k = 0; k < int'(req_take); k++) begin
      if (trim_wait && head_pair && (s_req[k].ftq == head_target) &&
          ((s_req[k].start != UcCarriedStart) || (s_req[k].window != window_addr_t'(restart_tail.idx) + 1'b1))) begin
        fail($sformatf("carried-in window %0d of a restart pair requested with start %0d", head_target.idx,
                       s_req[k].start));
      end
      if (!trim_wait && (s_req[k].start != ((carried[s_req[k].ftq.idx] && (start_of[s_req[k].ftq.idx] == '0)) ?
                                            UcCarriedStart : offset_t'({1'b0, start_of[s_req[k].ftq.idx]})))) begin
        fail($sformatf("entry %0d requested with start %0d", s_req[k].ftq.idx, s_req[k].start));
      end
      if (!trim_wait && (s_req[k].start == UcCarriedStart)) begin
        carried_requests++;
      end
      if (trim_wait && (s_req[k].ftq == head_target)) begin
        if (head_taken) begin
          fail($sformatf("restart target %0d requested again", head_target.idx));
        end
        head_taken = 1'b1;
        trim_due   = directed_pair ? cycle + 2 : cycle + 3;
        if (head_pair) pairs++;
      end else begin
        deliver(s_req[k].ftq, "uop cache");
        delivered_uc++;
        item.ftq = s_req[k].ftq;
        item.due = cycle + $urandom_range(2, 4);

        // The record of the target of a pair reaches the merge before the
        // carried-in window reaches the trim stage
        if (trim_wait) item.due = cycle + 2;
        uc_pending.push_back(item);
      end
    end
    if (pass_valid) begin
      void'(uc_pending.pop_front());
    end
    if (fail_valid) begin
      uc_pending.delete();
      expect_next = fail_ftq;

      // After a target that holds only an open first half, the legacy fetch
      // of the failed window made while both paths ran delivers it
      pair_to_legacy = trim_wait && head_pair && (fail_ftq == head_target) && fail_carried;
      if (pair_to_legacy && pair_sent) begin
        deliver(head_target, "legacy path");
        delivered_legacy++;
        item.ftq = head_target;
        item.due = directed_pair ? ((pair_sent_cycle + PairLatency > cycle) ?
                                    pair_sent_cycle + PairLatency : cycle + 1) :
                                   cycle + $urandom_range(1, 4);
        legacy_pending.push_back(item);
      end
      trim_wait   = 1'b0;
      fails++;
    end
    if (trim_done) begin
      trims++;
      trim_wait = 1'b0;
      if (trim_pass && trim_split) begin
        // The legacy path delivers the rest of the target from the parcel
        // after its cached end
        splits++;
        split_wait   = 1'b1;
        split_target = head_target;
        split_parcel = trim_parcel;
      end else if (trim_pass) begin
        deliver(head_target, "uop cache");
        delivered_uc++;
      end else if (head_pair) begin
        pair_to_legacy = 1'b1;
        if (pair_sent) begin
          deliver(head_target, "legacy path");
          delivered_legacy++;
          item.ftq = head_target;
          item.due = cycle + 1;
          legacy_pending.push_back(item);
        end
      end else begin
        deliver(head_target, "legacy path");
        delivered_legacy++;
        item.ftq = head_target;
        item.due = cycle + 1;
        legacy_pending.push_back(item);
      end
    end
    if (legacy_pending.size() > 0 && legacy_pending[0].due <= cycle) begin
      if ($test$plusargs("trace")) $display("cycle %0d: legacy event %0d last %0d carry %0d", cycle, legacy_pending[0].ftq.idx, last_valid, carry_valid);
      void'(legacy_pending.pop_front());
    end
    if (carry_valid) begin
      carry_entry[carry_ftq.idx] = carry_ftq;
      carry_known[carry_ftq.idx] = 1'b1;
    end
    if (s_legacy_flush) begin
      last_valid  = 1'b0;
      carry_known = '{default: 1'b0};
      pair_sent   = 1'b0;
    end

    // A switch into the uop cache is refused only after a carry-out of the
    // entry before it in the current legacy period, or at an entry cached
    // with start 0 after an entry that ends with an open first half
    if (s_refuse && !(carry_known[s_refuse_prev.idx] && (carry_entry[s_refuse_prev.idx] == s_refuse_prev))) begin
      if (carry_out[s_refuse_prev.idx] && !carried[ftq_inc(s_refuse_prev, 1).idx]) begin
        overlap_refusals++;
      end else begin
        fail($sformatf("switch refused at entry %0d without a carry-out of the entry before it",
                       ftq_inc(s_refuse_prev, 1).idx));
      end
    end
    if (s_path_switch) begin
      switches++;
    end

    // No switch starts at a carried entry after an entry whose lookup
    // missed, because the fill of that entry needs the carried entry's window
    if (s_mode == PATH_LEGACY && s_prev_marked && carried[s_fetch_ptr.idx] &&
        !hit_entry[ftq_inc(s_fetch_ptr, '1).idx]) begin
      if (s_switch_start) begin
        fail($sformatf("switch started at carried entry %0d after a missed entry", s_fetch_ptr.idx));
      end else if (hit_entry[s_fetch_ptr.idx] && carry_out[ftq_inc(s_fetch_ptr, '1).idx]) begin
        carried_holds++;
      end
    end

    // A switch hands a carry to the merge only after an entry that ends
    // with an open first half
    if (s_carry_in) begin
      carried_switches++;
      if (!carry_out[s_switch_prev.idx]) begin
        fail($sformatf("carry handed over after entry %0d, which has no carry-out",
                       s_switch_prev.idx));
      end
    end

    // Resumes after the uop cache: a split resumes at its target, and only a
    // resume after a uop-cache delivery may read the entry before it again
    if (s_resume_carried && !s_resume_valid) begin
      fail("carried resume without a resume");
    end
    if (s_resume_split != (s_resume_valid && split_wait)) begin
      fail($sformatf("split resume %0d, expected %0d", s_resume_split, s_resume_valid && split_wait));
    end
    if (s_resume_split && ((s_resume_ptr != split_target) || (s_resume_parcel != split_parcel))) begin
      fail($sformatf("split resume at %0d parcel %0d, expected %0d parcel %0d", s_resume_ptr.idx,
                     s_resume_parcel, split_target.idx, split_parcel));
    end
    if (s_resume_split && s_resume_carried) begin
      fail("split resume also carried");
    end
    if (s_resume_split && (s_resume_parcel == parcel_t'(Parcels - 1)) && carry_out[s_resume_ptr.idx]) begin
      silent_valid = 1'b1;
      silent_ftq   = s_resume_ptr;
      if (directed_split && (s_resume_ptr == directed_target)) directed_resumed = 1'b1;
    end
    if (s_resume_valid) begin
      split_wait = 1'b0;
    end

    // Legacy fetch pointer of the fetch registers
    if (s_resume_valid) begin
      fetch_ptr = s_resume_ptr;
    end else if (s_mode == PATH_UC) begin
      fetch_ptr = s_uc_next;
    end else if (s_fetch_allow && (s_mode == PATH_BOTH) && !(pair_to_legacy && !pair_sent)) begin
      // Only the carried-in window of a restart pair is fetched while both
      // paths run, and it is delivered only when the uop cache fails it. A
      // fetch in the cycle of such a failure is the delivery.
      if (!(pair_open && (fetch_ptr == head_target))) begin
        fail($sformatf("legacy fetch of entry %0d while both paths run", fetch_ptr.idx));
      end
      if (live(fetch_ptr)) begin
        pair_sent       = 1'b1;
        pair_sent_cycle = cycle;
        fetch_ptr       = ftq_inc(fetch_ptr, 1);
      end
    end else if (s_fetch_allow && live(fetch_ptr)) begin
      deliver(fetch_ptr, "legacy path");
      delivered_legacy++;
      item.ftq = fetch_ptr;
      item.due = directed_pair ? cycle + PairLatency : cycle + $urandom_range(3, 8);
      legacy_pending.push_back(item);
      fetch_ptr = ftq_inc(fetch_ptr, 1);
    end

    if (ftq_distance(head, tail) > ftq_count_t'(FtqDepth) && errors < 3) begin
      fail($sformatf("model head %0d past tail %0d, next %0d restart %0d fail %0d", head.idx, tail.idx, expect_next.idx, restart, fail_valid));
    end

    // Legacy fetch and uop-cache requests never both deliver
    if (s_fetch_allow && (s_req_valid != '0) && (s_mode != PATH_BOTH)) begin
      fail("legacy fetch and uop-cache requests in one cycle");
    end
    if (s_legacy_flush && (legacy_pending.size() != 0)) begin
      fail("legacy flush with legacy entries in flight");
    end

    // Progress while work is waiting
    if (!live(expect_next) || restart) begin
      last_delivery = cycle;
    end else if (cycle - last_delivery > Watchdog) begin
      $fatal(1, "no delivery for %0d cycles at entry %0d, mode %0d", Watchdog, expect_next.idx, mode);
    end
  endtask

endmodule
