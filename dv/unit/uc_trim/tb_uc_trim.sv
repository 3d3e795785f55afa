// ============================================================================
// tb_uc_trim.sv
// Trim stage testbench with a restart-target model
// ============================================================================

module tb_uc_trim;

  import flu_pkg::*;
  import flu_uop_cache_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int RandomTargets = 3000;
  localparam int Watchdog = 200;
  localparam int MaxTargetUops = 20;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  logic       [DeliverWidth-1:0] in_valid;
  uq_uop_t                       in_uop       [DeliverWidth];
  logic                          in_ready;
  sp_delta_t                     start_delta;
  vstate_t                       start_vstate;
  logic       [DeliverWidth-1:0] out_valid;
  uq_uop_t                       out_uop      [DeliverWidth];
  logic                          out_ready;
  logic                          flush_all;
  logic                          active;
  logic                          pair_taken;
  ftq_ptr_t                      target_ftq;
  ftq_info_t                     info;
  logic                          record_valid;
  uc_record_t                    record;
  logic                          inval;
  logic                          drop;
  logic                          drop_all;
  logic                          cut;
  logic                          carry_clear;
  sp_delta_t                     cut_delta;
  vstate_t                       cut_vstate;
  logic                          done;
  logic                          pass;
  logic                          split;
  parcel_t                       split_parcel;

  flu_uc_trim u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_all_i   (flush_all),
      .in_valid_i    (in_valid),
      .in_i          (in_uop),
      .in_ready_o    (in_ready),
      .start_delta_i (start_delta),
      .start_vstate_i(start_vstate),
      .out_valid_o   (out_valid),
      .out_o         (out_uop),
      .out_ready_i   (out_ready),
      .active_i      (active),
      .ftq_i         (target_ftq),
      .pair_taken_i  (pair_taken),
      .info_i        (info),
      .record_valid_i(record_valid),
      .record_i      (record),
      .inval_i       (inval),
      .drop_i        (drop),
      .drop_all_i    (drop_all),
      .cut_o         (cut),
      .carry_clear_o (carry_clear),
      .cut_delta_o   (cut_delta),
      .cut_vstate_o  (cut_vstate),
      .done_o        (done),
      .pass_o        (pass),
      .split_o       (split),
      .split_parcel_o(split_parcel)
  );

  int    cycle;
  int    errors;
  string case_name;

  // Cases listed in known_failures still run and report their failures,
  // which do not fail the run. A listed case that passes fails it.
  string known_reason [string];
  int    known_hits   [string];

  task automatic load_known_failures();
    int    file;
    string line;
    file = $fopen("dv/unit/uc_trim/known_failures", "r");
    if (file == 0) return;
    while ($fgets(
        line, file
    ) > 0) begin
      int tab;
      tab = -1;
      for (int index = 0; index < line.len(); index++) begin
        if ((tab < 0) && (line[index] == "\t")) tab = index;
      end
      if ((line.len() > 0) && (line[0] != "#") && (tab > 0)) begin
        known_reason[line.substr(0, tab-1)] = line.substr(tab + 1, line.len() - 2);
        known_hits[line.substr(0, tab-1)]   = 0;
      end
    end
    $fclose(file);
  endtask

  task automatic fail(string what);
    if (known_reason.exists(case_name)) begin
      known_hits[case_name]++;
      $display("KNOWN FAILURE cycle %0d, case %s: %s", cycle, case_name, what);
      return;
    end
    errors++;
    if (errors < 20) $error("cycle %0d, case %s: %s", cycle, case_name, what);
  endtask

  task automatic report_known_failures();
    foreach (known_reason[name]) begin
      if (known_hits[name] == 0) begin
        errors++;
        $error("case %s is listed in known_failures but passed", name);
      end else begin
        $display("KNOWN FAILURE %s: %s", name, known_reason[name]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Handshake assertions
  // --------------------------------------------------------------------------

  OutContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((out_valid + DeliverWidth'(1)) & out_valid) == '0)
  else $error("output slots not contiguous");

  OutWithinIn_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_valid & ~in_valid) == '0)
  else $error("output slot without an input slot");

  // A drop after both paths ended cuts without deciding a target
  CutIsDone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut |-> ((done && active) || drop || drop_all))
  else $error("cut without a decided target or a drop");

  DoneTakesGroup_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> (in_ready && (in_valid != '0)))
  else $error("decision without a group taken");

  ReadyWithRoom_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (in_ready && ((out_valid & in_valid) != '0)) |-> out_ready)
  else $error("group taken while the queue holds it");

  // --------------------------------------------------------------------------
  // Uops
  // --------------------------------------------------------------------------

  // Last parcel of the uop's instruction, or of the second one of a pair
  function automatic int end_of(uop_t u);
    int last;
    if (u.fuse != FUSE_NONE) begin
      last = int'(u.offset2) + int'(u.len32_2);
    end else begin
      last = int'(u.offset) + int'(u.len32);
    end
    return (last < 0) ? 0 : last;
  endfunction

  function automatic uq_uop_t plain_uop(ftq_ptr_t ftq, int offset, logic len32, logic from_cache);
    uq_uop_t u;
    u                = '0;
    u.uop.cls        = CLS_ALU;
    u.uop.op         = OP_ADD;
    u.uop.offset     = offset_t'(offset);
    u.uop.len32      = len32;
    u.uop.crack_cnt  = 1;
    u.uop.last       = 1'b1;
    u.uop.imm        = $urandom;
    u.ftq            = ftq;
    u.from_uop_cache = from_cache;
    return u;
  endfunction

  // --------------------------------------------------------------------------
  // Target window
  // --------------------------------------------------------------------------

  // Uops of one cached window, as the tracker passes them: every uop carries
  // the delta and vtype state after it
  uq_uop_t               window_uops  [$];
  logic    [Parcels-1:0] window_iends;
  logic    [Parcels-1:0] window_cf;
  logic    [Parcels-1:0] window_jump;
  int                    window_end;
  logic                  window_carry;

  function automatic vstate_t random_vstate();
    vstate_t state;
    state = '0;
    state.vtype.vsew = 3'($urandom_range(0, 3));
    state.vtype.vlmul = 3'($urandom_range(0, 3));
    return state;
  endfunction

  // Instructions of 2 or 4 bytes from parcel 0, some fused, cracked or with a
  // sync ahead, up to the given count of uops
  task automatic build_window(ftq_ptr_t ftq, int uops, int sync_percent);
    int        parcel;
    sp_delta_t delta;
    vstate_t   state;
    window_uops.delete();
    window_iends = '0;
    window_cf    = '0;
    window_jump  = '0;
    window_carry = 1'b0;
    parcel       = 0;
    delta        = start_delta;
    state        = start_vstate;
    while (window_uops.size() < uops && parcel < Parcels) begin
      logic    len32;
      int      cracks;
      uq_uop_t u;
      len32  = (parcel < Parcels - 1) && ($urandom_range(0, 1) == 1);
      cracks = ($urandom_range(0, 5) == 0) ? $urandom_range(2, 3) : 1;
      if (($urandom_range(0, 99) < sync_percent) && (window_uops.size() + cracks < uops)) begin
        uq_uop_t sync;
        sync          = plain_uop(ftq, parcel, len32, 1'b1);
        sync.uop.op   = OP_SP_SYNC;
        sync.sp_delta = '0;
        sync.vstate   = state;
        delta         = '0;
        window_uops.push_back(sync);
      end
      for (int part = 0; part < cracks; part++) begin
        u               = plain_uop(ftq, parcel, len32, 1'b1);
        u.uop.crack_idx = CrackWidth'(part);
        u.uop.crack_cnt = CrackWidth'(cracks);
        u.uop.last      = (part == cracks - 1);
        if ((cracks == 1) && ($urandom_range(0, 5) == 0)) begin
          u.uop.cls = CLS_VSET;
          u.uop.op  = OP_VSETVLI;
          state     = random_vstate();
        end
        if ((cracks == 1) && ($urandom_range(0, 3) == 0)) begin
          u.uop.op = OP_SP_ADJUST;
          delta    = delta + sp_delta_t'($urandom_range(0, 15) * 16);
        end
        u.sp_delta = delta;
        u.vstate   = state;
        window_uops.push_back(u);
      end
      window_iends[parcel+int'(len32)] = 1'b1;
      if ($urandom_range(0, 5) == 0) begin
        window_cf[parcel+int'(len32)] = 1'b1;
        if ($urandom_range(0, 2) == 0) begin
          window_jump[parcel+int'(len32)] = 1'b1;
        end
      end
      window_end = parcel + int'(len32);
      parcel     = parcel + 1 + int'(len32);
    end
  endtask

  function automatic uc_record_t window_record(ftq_ptr_t ftq);
    uc_record_t r;
    r            = '0;
    r.ftq        = ftq;
    r.hit        = 1'b1;
    r.end_parcel = parcel_t'(window_end);
    r.carry_out  = window_carry;
    r.cf_mask    = window_cf;
    r.jump_mask  = window_jump;
    r.iend_mask  = window_iends;
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Reference rules
  // --------------------------------------------------------------------------

  // The final end must lie on an instruction end at or below the cached end,
  // a taken end needs a control transfer there, and no direct jump may end
  // before it (doc/uop_cache.rst, section 3). The open first half at the
  // cached end of a carry-out counts as an instruction end.
  function automatic logic end_passes(uc_record_t r, logic r_valid, ftq_info_t i);
    int final_end;
    final_end = int'(i.end_parcel);
    if (!r_valid || !r.hit) return 1'b0;
    if (final_end > int'(r.end_parcel)) return 1'b0;
    if (!r.iend_mask[final_end] && !(r.carry_out && (final_end == int'(r.end_parcel)))) return 1'b0;
    if (i.taken && !r.cf_mask[final_end]) return 1'b0;
    for (int parcel = 0; parcel <= final_end; parcel++) begin
      if (r.jump_mask[parcel] && !(i.taken && (parcel == final_end))) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Last instruction end before the first direct jump that the final end
  // passes, or -1 when no jump is passed or no instruction precedes it
  function automatic int jump_cut_of(uc_record_t r, ftq_info_t i);
    int final_end;
    int cut;
    final_end = int'(i.end_parcel);
    cut = -1;
    for (int parcel = 0; parcel <= final_end && parcel < Parcels; parcel++) begin
      if (r.jump_mask[parcel] && !(i.taken && (parcel == final_end))) return cut;
      if (r.iend_mask[parcel]) cut = parcel;
    end
    return -1;
  endfunction

  function automatic logic jump_passed(uc_record_t r, ftq_info_t i);
    for (int parcel = 0; parcel <= int'(i.end_parcel) && parcel < Parcels; parcel++) begin
      if (r.jump_mask[parcel] && !(i.taken && (parcel == int'(i.end_parcel)))) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A passed direct jump splits the target before the jump when an
  // instruction precedes it, and a final end past the cached end of a passed
  // record splits the target when the cached entry holds no direct jump and
  // no carry-out. The cached uops are kept and the legacy path fetches the
  // rest (section 9).
  function automatic logic end_splits(uc_record_t r, logic r_valid, ftq_info_t i);
    if (!r_valid || !r.hit) return 1'b0;
    if (jump_passed(r, i)) return jump_cut_of(r, i) >= 0;
    if (r.carry_out) return 1'b0;
    if (int'(i.end_parcel) <= int'(r.end_parcel)) return 1'b0;
    for (int parcel = 0; parcel <= int'(r.end_parcel); parcel++) begin
      if (r.jump_mask[parcel]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The target is checked in cycle 4, when its first uops leave. An
  // invalidation after that cycle no longer concerns it.
  logic stale;
  logic decided_early;
  logic early_ok;

  typedef struct {
    logic [DeliverWidth-1:0] out_valid;
    logic                    wait_final;
    logic                    decided;
    logic                    dropped;
    logic                    gone;
    logic                    passes;
    logic                    splits;
    sp_delta_t               delta;
    vstate_t                 vstate;
  } expect_t;

  function automatic expect_t reference();
    expect_t e;
    logic    target_ok;
    logic    kept_any;
    int      kept_end;
    e         = '{default: '0};
    target_ok = !stale && !inval && !pair_taken &&
        (end_passes(record, record_valid, info) || end_splits(record, record_valid, info));
    if (decided_early) target_ok = early_ok;
    e.passes = target_ok;
    e.splits = target_ok && end_splits(record, record_valid, info);
    kept_end = int'(info.end_parcel);
    if (e.splits && jump_passed(record, info)) kept_end = jump_cut_of(record, info);
    e.delta  = start_delta;
    e.vstate = start_vstate;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      logic mine;
      logic gone;
      mine = active && in_valid[slot] && in_uop[slot].from_uop_cache &&
          (in_uop[slot].ftq == target_ftq);
      gone = in_valid[slot] && in_uop[slot].from_uop_cache &&
          (drop_all || (drop && (in_uop[slot].ftq == target_ftq)));
      if (gone) e.gone = 1'b1;
      if (mine && !info.final_end) e.wait_final = 1'b1;
      if (in_valid[slot] && !gone && !(mine && (!target_ok || end_of(
              in_uop[slot].uop
          ) > kept_end))) begin
        e.out_valid[slot] = 1'b1;
        e.delta           = in_uop[slot].sp_delta;
        e.vstate          = in_uop[slot].vstate;
      end else if (mine) begin
        e.dropped = 1'b1;
      end
      if (mine && in_uop[slot].uop.last && ((end_of(
              in_uop[slot].uop
          ) == int'(record.end_parcel)) || (record.carry_out && (end_of(
              in_uop[slot].uop
          ) == int'(record.end_parcel) - 1)))) begin
        e.decided = 1'b1;
      end
    end
    if (e.dropped) e.decided = 1'b1;
    if (e.wait_final) e.out_valid = '0;
    return e;
  endfunction

  function automatic logic target_uops_in();
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (active && in_valid[slot] && in_uop[slot].from_uop_cache &&
          (in_uop[slot].ftq == target_ftq)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Output scoreboard
  // --------------------------------------------------------------------------

  uq_uop_t   expected_out    [$];
  uq_uop_t   queue_seen      [$];
  int        decisions;
  int        passes_seen;
  int        cuts_seen;
  int        carry_clears_seen;
  int        last_progress;
  logic      want_done;
  logic      want_pass;
  logic      want_cut;
  logic      want_carry_clear;
  logic      carry_clear_due;
  logic      target_closed;
  logic      model_pass;
  logic      model_split_jump = 1'b0;
  int        model_kept_end = 0;
  logic      target_cut;
  logic      output_held;
  vstate_t   cut_vstate_seen;
  sp_delta_t cut_delta_seen;

  // Compare the combinational outputs with the model before the edge
  task automatic check_cycle();
    expect_t e;
    logic    fire;
    e    = reference();
    fire = (in_valid != '0) && in_ready && !flush_all;
    if ($test$plusargs("trace")) begin
      $display(
          "cycle %0d: in %b ready %b/%b out %b final %0d/%0d inval %0d done %0d pass %0d cut %0d",
          cycle, in_valid, in_ready, out_ready, out_valid, info.end_parcel, info.final_end, inval,
          done, pass, cut);
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (in_valid[slot]) begin
          $display("  slot %0d op %0d end %0d last %0d", slot, in_uop[slot].uop.op, end_of(
                   in_uop[slot].uop), in_uop[slot].uop.last);
        end
      end
    end
    if (in_valid != '0 && !e.wait_final && out_ready && !in_ready) begin
      fail("group held with the queue ready and the end final");
    end
    if (e.wait_final && in_ready) fail("target uops taken before the end is final");
    if (out_valid != e.out_valid) begin
      fail($sformatf("out_valid %b, expected %b", out_valid, e.out_valid));
    end
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (out_valid[slot] && e.out_valid[slot] && (out_uop[slot] != in_uop[slot])) begin
        fail($sformatf("slot %0d changed on its way", slot));
      end
    end
    want_done = fire && e.decided && !target_closed;
    want_cut  = fire && ((e.dropped && !target_closed) || e.gone);
    want_pass = e.passes;
    if (done != want_done) fail($sformatf("done %0d, expected %0d", done, want_done));
    if (want_done) begin
      model_pass       = want_pass;
      model_split_jump = e.splits && jump_passed(record, info);
      model_kept_end   = model_split_jump ? jump_cut_of(record, info) : int'(info.end_parcel);
    end
    output_held = (out_valid != '0) && !out_ready && !flush_all;
    if (fire && target_uops_in() && !decided_early) begin
      decided_early = 1'b1;
      early_ok      = e.passes;
    end
    if (done && want_done && (pass != want_pass)) begin
      fail($sformatf("pass %0d, expected %0d", pass, want_pass));
    end
    if (done && want_done && (split != e.splits)) begin
      fail($sformatf("split %0d, expected %0d", split, e.splits));
    end
    if (done && split && jump_passed(record, info) &&
        (int'(split_parcel) != jump_cut_of(record, info) + 1)) begin
      fail($sformatf("split parcel %0d before the jump, expected %0d", split_parcel,
                     jump_cut_of(record, info) + 1));
    end
    if (done && split && !jump_passed(record, info) &&
        (int'(split_parcel) != int'(record.end_parcel) + 1)) begin
      fail($sformatf("split parcel %0d after cached end %0d", split_parcel, record.end_parcel));
    end
    if (cut != want_cut) fail($sformatf("cut %0d, expected %0d", cut, want_cut));

    // A decided target whose final end is not the open first half of its
    // cached carry-out leaves no carry-out, reported in the next cycle
    if (carry_clear != carry_clear_due) begin
      fail($sformatf("carry clear %0d, expected %0d", carry_clear, carry_clear_due));
    end
    if (carry_clear) carry_clears_seen++;
    want_carry_clear = want_done && record.carry_out &&
        (int'(info.end_parcel) != int'(record.end_parcel));
    carry_clear_due = want_carry_clear;
    if (cut && want_cut && ((cut_delta != e.delta) || (cut_vstate != e.vstate))) begin
      fail($sformatf(
           "cut delta %0d vstate %h, expected %0d %h", cut_delta, cut_vstate, e.delta, e.vstate));
    end
    if (fire) begin
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (e.out_valid[slot]) queue_seen.push_back(in_uop[slot]);
      end
      last_progress = cycle;
    end
    if (done) begin
      decisions++;
      if (pass) passes_seen++;
    end
    if (cut) begin
      target_cut = 1'b1;
      cuts_seen++;
      cut_vstate_seen = cut_vstate;
      cut_delta_seen  = cut_delta;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  int   ready_percent = 100;
  int   hold_cycles = 0;
  logic late_inval = 1'b0;

  // An invalidation in the cycle after the queue held a target group is sent
  // only in its own case
  logic held_inval = 1'b0;
  int   group_max = DeliverWidth;

  task automatic idle_inputs();
    in_valid  = '0;
    in_uop    = '{default: '0};
    flush_all = 1'b0;
    inval     = 1'b0;
    drop      = 1'b0;
    drop_all  = 1'b0;
    out_ready = 1'b1;
  endtask

  // One cycle: inputs are set at the falling edge by the caller, checked
  // before the rising edge, and the model state follows the edge
  task automatic step();
    out_ready = ($urandom_range(0, 99) < ready_percent);
    #1;
    check_cycle();
    @(posedge clk_i);
    stale = active && (stale || inval);
    if (done) target_closed = 1'b1;
    cycle++;
    if (cycle - last_progress > Watchdog) begin
      $fatal(1, "watchdog: no group taken for %0d cycles in case %s", Watchdog, case_name);
    end
    @(negedge clk_i);
    flush_all = 1'b0;
    inval     = 1'b0;
    drop      = 1'b0;
    drop_all  = 1'b0;
  endtask

  // Send the groups of one target, with the final end arriving after
  // final_delay cycles and an invalidation at inval_at (-1 for none). Each
  // group stays until it is taken, and a cut or failure drops the rest,
  // as the tracker does.
  task automatic run_target(ftq_ptr_t ftq, int final_end, logic taken, int final_delay,
                            int inval_at, logic with_record, logic hit);
    int        next;
    int        age;
    ftq_info_t target_info;
    target_info            = '0;
    target_info.end_parcel = parcel_t'(final_end);
    target_info.taken      = taken;
    active                 = 1'b1;
    target_ftq             = ftq;
    info                   = target_info;
    record_valid           = with_record;
    record                 = window_record(ftq);
    record.hit             = hit;
    target_closed          = 1'b0;
    stale                  = 1'b0;
    decided_early          = 1'b0;
    next                   = 0;
    age                    = 0;
    target_cut             = 1'b0;
    while (!target_cut && (next < window_uops.size())) begin
      int count;
      if (target_closed) active = 1'b0;
      info.final_end = (age >= final_delay);
      out_ready = (age >= hold_cycles) && ($urandom_range(0, 99) < ready_percent);
      inval = (age == inval_at) && (late_inval || !decided_early) && (held_inval || !output_held);
      count = group_size(next);
      in_valid = '0;
      for (int slot = 0; slot < count; slot++) begin
        in_valid[slot] = 1'b1;
        in_uop[slot]   = window_uops[next+slot];
      end
      step_keep(count, next);
      age++;
    end
    if (!target_closed) fail("target left undecided after its last uop");
    active        = 1'b0;
    record_valid  = 1'b0;
    in_valid      = '0;

    // The path choice leaves the target for at least a cycle
    last_progress = cycle;
    step();
  endtask

  // The tracker never parts a sync uop from the uop it precedes
  function automatic int group_size(int next);
    int count;
    count = window_uops.size() - next;
    if (count > group_max) count = group_max;
    if ((next + count < window_uops.size()) &&
        (window_uops[next+count-1].uop.op == OP_SP_SYNC)) begin
      count = (count > 1) ? count - 1 : 2;
    end
    return count;
  endfunction

  // Advance the send pointer when the group was taken
  task automatic step_keep(int count, ref int next);
    logic taken_group;
    #1;
    taken_group = in_ready && !flush_all;
    check_cycle();
    @(posedge clk_i);
    stale = active && (stale || inval);
    if (done) target_closed = 1'b1;
    cycle++;
    if (cycle - last_progress > Watchdog) begin
      $fatal(1, "watchdog: no group taken for %0d cycles in case %s", Watchdog, case_name);
    end
    @(negedge clk_i);
    if (taken_group) next += count;
    inval = 1'b0;
  endtask

  // Expected uops of a target: those up to the final end on a pass, none on
  // a failure
  task automatic expect_target(logic passes, int final_end);
    int kept_end;
    kept_end = model_split_jump ? model_kept_end : final_end;
    foreach (window_uops[index]) begin
      if (passes && (end_of(window_uops[index].uop) <= kept_end)) begin
        expected_out.push_back(window_uops[index]);
      end
    end
  endtask

  task automatic compare_queue();
    if (queue_seen.size() != expected_out.size()) begin
      fail($sformatf(
           "%0d uops reached the queue, expected %0d", queue_seen.size(), expected_out.size()));
    end else begin
      foreach (expected_out[index]) begin
        if (queue_seen[index] != expected_out[index]) begin
          fail($sformatf("queue uop %0d differs", index));
          break;
        end
      end
    end
    queue_seen.delete();
    expected_out.delete();
  endtask

  // A directed target and its outcome
  task automatic directed(string name, int uops, int final_end, logic taken, int final_delay,
                          int inval_at, logic with_record, logic hit, logic expect_pass);
    ftq_ptr_t ftq;
    int       decisions_before;
    case_name        = name;
    ftq              = window_uops[0].ftq;
    decisions_before = decisions;
    run_target(ftq, final_end, taken, final_delay, inval_at, with_record, hit);
    if (decisions != decisions_before + 1)
      fail($sformatf("%0d decisions", decisions - decisions_before));
    if (model_pass != expect_pass) fail("outcome differs from the rule of the case");
    expect_target(expect_pass, final_end);
    compare_queue();
  endtask

  // Window of fixed parcels for the directed cases: 32-bit instructions
  // ending at 1, 3, 5 and so on, with a vsetvli at the third
  task automatic fixed_window(ftq_ptr_t ftq);
    sp_delta_t delta;
    vstate_t   state;
    window_uops.delete();
    window_iends = '0;
    window_cf    = '0;
    window_jump  = '0;
    window_carry = 1'b0;
    delta        = start_delta;
    state        = start_vstate;
    for (int inst = 0; inst < 8; inst++) begin
      uq_uop_t u;
      u = plain_uop(ftq, 2 * inst, 1'b1, 1'b1);
      if (inst == 2) begin
        u.uop.cls = CLS_VSET;
        u.uop.op = OP_VSETVLI;
        state = '{
            unknown: 1'b0,
            tag: '0,
            vtype: '{vill: 1'b0, vma: 1'b1, vta: 1'b0, vsew: 3'd2, vlmul: 3'd1}
        };
      end
      if (inst == 4) begin
        u.uop.op = OP_SP_ADJUST;
        delta    = delta - 12'sd32;
      end
      u.sp_delta = delta;
      u.vstate   = state;
      window_uops.push_back(u);
      window_iends[2*inst+1] = 1'b1;
    end
    window_cf[7]   = 1'b1;
    window_jump[9] = 1'b1;
    window_end     = 15;
  endtask

  // Window of a loop head at parcel 1: seven 32-bit instructions from
  // parcel 1 to a branch ending at parcel 14, and the open first half of a
  // straddling instruction at parcel 15, cached with its carry-out
  task automatic carry_window(ftq_ptr_t ftq);
    window_uops.delete();
    window_iends = '0;
    window_cf    = '0;
    window_jump  = '0;
    for (int inst = 0; inst < 7; inst++) begin
      uq_uop_t u;
      u          = plain_uop(ftq, 1 + 2 * inst, 1'b1, 1'b1);
      u.sp_delta = start_delta;
      u.vstate   = start_vstate;
      window_uops.push_back(u);
      window_iends[2+2*inst] = 1'b1;
    end
    window_cf[14] = 1'b1;
    window_end    = 15;
    window_carry  = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  task automatic directed_cases();
    ftq_ptr_t ftq;
    ftq = '0;

    // Full hit at the cached end
    start_delta = 12'sd16;
    start_vstate = '0;
    fixed_window(ftq);
    window_jump = '0;
    directed("full end", 8, 15, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);

    // Cut after the vsetvli: the vtype of the setter goes to the tracker
    fixed_window(ftq);
    window_jump = '0;
    directed("cut after setter", 8, 5, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
    if (cuts_seen == 0) fail("no cut");
    if (cut_vstate_seen.vtype.vsew != 3'd2) fail("cut vtype is not the setter's");

    // Cut before the vsetvli: the vtype before it
    fixed_window(ftq);
    window_jump = '0;
    directed("cut before setter", 8, 3, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
    if (cut_vstate_seen != start_vstate) fail("cut vtype is not the entry vtype");

    // Cut after the adjustment: its delta goes to the tracker
    fixed_window(ftq);
    window_jump = '0;
    directed("cut after adjust", 8, 9, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
    if (cut_delta_seen != 12'sd16 - 12'sd32) fail("cut delta is not the one after the adjust");

    // Final end arriving late holds the group
    fixed_window(ftq);
    window_jump = '0;
    directed("late final end", 8, 11, 1'b0, 4, -1, 1'b1, 1'b1, 1'b1);

    // Taken end on a control transfer passes, elsewhere fails
    fixed_window(ftq);
    window_jump = '0;
    directed("taken on transfer", 8, 7, 1'b1, 0, -1, 1'b1, 1'b1, 1'b1);
    fixed_window(ftq);
    window_jump = '0;
    directed("taken off transfer", 8, 9, 1'b1, 0, -1, 1'b1, 1'b1, 1'b0);

    // A direct jump before the end fails, a taken one at the end passes
    fixed_window(ftq);
    window_cf[9] = 1'b1;
    directed("jump before end", 8, 11, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
    fixed_window(ftq);
    window_cf[9] = 1'b1;
    directed("taken jump at end", 8, 9, 1'b1, 0, -1, 1'b1, 1'b1, 1'b1);

    // End inside an instruction, or past the cached end, which splits the
    // target unless a direct jump ends in the cached entry
    fixed_window(ftq);
    window_jump = '0;
    directed("end inside", 8, 4, 1'b0, 0, -1, 1'b1, 1'b1, 1'b0);
    fixed_window(ftq);
    window_jump = '0;
    window_end = 13;
    window_iends[15] = 1'b0;
    void'(window_uops.pop_back());
    directed("end past cached", 8, 15, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
    fixed_window(ftq);
    window_end = 13;
    window_iends[15] = 1'b0;
    void'(window_uops.pop_back());
    directed("end past cached after jump", 8, 15, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);

    // Failed record, missing record and invalidations
    fixed_window(ftq);
    window_jump = '0;
    directed("record miss", 8, 15, 1'b0, 0, -1, 1'b1, 1'b0, 1'b0);
    fixed_window(ftq);
    window_jump = '0;
    directed("no record", 8, 15, 1'b0, 0, -1, 1'b0, 1'b1, 1'b0);
    fixed_window(ftq);
    window_jump = '0;
    directed("invalidation before", 8, 15, 1'b0, 3, 1, 1'b1, 1'b1, 1'b0);
    fixed_window(ftq);
    window_jump = '0;
    directed("invalidation at decision", 8, 15, 1'b0, 0, 0, 1'b1, 1'b1, 1'b0);

    // Invalidation after the first group of a two-group target has left
    late_inval = 1'b1;
    fixed_window(ftq);
    window_jump = '0;
    group_max   = 4;
    directed("invalidation after first group", 8, 15, 1'b0, 0, 1, 1'b1, 1'b1, 1'b1);
    group_max  = DeliverWidth;
    late_inval = 1'b0;

    // Invalidation while the queue holds the first group
    held_inval  = 1'b1;
    hold_cycles = 2;
    fixed_window(ftq);
    window_jump = '0;
    directed("invalidation while held", 8, 15, 1'b0, 0, 1, 1'b1, 1'b1, 1'b0);
    hold_cycles = 0;
    held_inval  = 1'b0;

    // Uops of other entries pass unchanged while the target waits
    other_entries_case();

    // Two groups, cut in the second
    two_group_case();

    // A cached carry-out whose final end is the branch before it, the open
    // first half itself, or an earlier instruction
    carry_window(ftq);
    directed("carry-out, end at branch", 7, 14, 1'b1, 2, -1, 1'b1, 1'b1, 1'b1);
    if (carry_clears_seen != 1) fail("carry-out kept after an end at the branch");
    carry_window(ftq);
    directed("carry-out, open end", 7, 15, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
    if (carry_clears_seen != 1) fail("carry-out cleared at the open end");
    carry_window(ftq);
    directed("carry-out, cut", 7, 8, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
    if (carry_clears_seen != 2) fail("carry-out kept after a cut");

    // The entry after a target in the last parcel that ends taken fails
    // against a record that would pass it, and none of its uops leave
    fixed_window(ftq);
    window_jump = '0;
    pair_taken  = 1'b1;
    directed("entry after a taken pair target", 8, 15, 1'b0, 0, -1, 1'b1, 1'b1, 1'b0);
    pair_taken  = 1'b0;
    fixed_window(ftq);
    window_jump = '0;
    directed("entry after an untaken pair target", 8, 15, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
  endtask

  task automatic other_entries_case();
    ftq_ptr_t other;
    int       sent;
    case_name     = "other entries";
    other         = '{wrap: 1'b0, idx: FtqIdxWidth'(5)};
    active        = 1'b1;
    target_ftq    = '{wrap: 1'b0, idx: FtqIdxWidth'(6)};
    info          = '0;
    record_valid  = 1'b0;
    stale         = 1'b0;
    target_closed = 1'b0;
    sent          = 0;
    while (sent < 3) begin
      logic taken_group;
      in_valid = '0;
      for (int slot = 0; slot < 4; slot++) begin
        in_valid[slot] = 1'b1;
        in_uop[slot]   = plain_uop(other, 2 * slot, 1'b1, slot[0]);
        expected_out.push_back(in_uop[slot]);
      end
      out_ready = ($urandom_range(0, 1) == 1);
      #1;
      taken_group = in_ready && !flush_all;
      check_cycle();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
      if (taken_group) begin
        sent++;
      end else begin
        repeat (4) void'(expected_out.pop_back());
      end
    end
    active   = 1'b0;
    in_valid = '0;
    compare_queue();
  endtask

  task automatic two_group_case();
    ftq_ptr_t ftq;
    ftq          = '{wrap: 1'b1, idx: FtqIdxWidth'(9)};
    start_delta  = '0;
    start_vstate = '0;
    build_window(ftq, 14, 0);
    directed_at_uop(ftq, (window_uops.size() > 10) ? 10 : window_uops.size() - 1);
  endtask

  // Cut just after the instruction of the given uop
  task automatic directed_at_uop(ftq_ptr_t ftq, int index);
    int final_end;
    final_end   = end_of(window_uops[index].uop);
    window_jump = '0;
    case_name   = "two groups";
    run_target(ftq, final_end, 1'b0, 0, -1, 1'b1, 1'b1);
    expect_target(1'b1, final_end);
    compare_queue();
  endtask

  // --------------------------------------------------------------------------
  // Random targets
  // --------------------------------------------------------------------------

  task automatic random_targets();
    int shortened;
    int failed;
    case_name = "random";
    shortened = 0;
    failed    = 0;
    for (int target = 0; target < RandomTargets; target++) begin
      ftq_ptr_t ftq;
      int       final_end;
      logic     taken;
      int       choice;
      int       decisions_before;
      ready_percent = 70;
      ftq           = ftq_ptr_t'($urandom);
      start_delta   = sp_delta_t'($urandom_range(0, 63) * 16);
      start_vstate  = random_vstate();
      build_window(ftq, $urandom_range(1, MaxTargetUops), 20);
      choice = $urandom_range(0, 9);
      if (choice < 4) begin
        final_end = window_end;
      end else if (choice < 8) begin
        final_end = $urandom_range(0, window_end);
      end else begin
        final_end = $urandom_range(0, Parcels - 1);
      end
      taken = ($urandom_range(0, 3) == 0);
      if ($urandom_range(0, 1) == 1) window_jump = '0;
      decisions_before = decisions;
      group_max        = $urandom_range(1, DeliverWidth);
      run_target(ftq, final_end, taken, $urandom_range(0, 3), ($urandom_range(0, 9
                 ) == 0) ? $urandom_range(0, 3) : -1, ($urandom_range(0, 19) != 0), ($urandom_range(
                 0, 19) != 0));
      if (decisions != decisions_before + 1) fail("target not decided exactly once");
      expect_target(model_pass, final_end);
      if (!model_pass) failed++;
      else if (final_end < window_end) shortened++;
      compare_queue();

      // Idle cycles and an occasional flush between targets
      repeat ($urandom_range(
          0, 2
      )) begin
        in_valid = '0;
        flush_all = ($urandom_range(0, 7) == 0);
        last_progress = cycle;
        step();
      end
    end
    $display("random targets %0d: shortened passes %0d, failures %0d", RandomTargets, shortened,
             failed);
    if (shortened < RandomTargets / 10 || failed < RandomTargets / 10) begin
      fail("too few shortened or failed targets");
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic
  // --------------------------------------------------------------------------

  // A stale invalidation is forgotten across a reset, so the same target
  // passes after it
  task automatic reset_case();
    ftq_ptr_t ftq;
    case_name = "reset";
    ftq       = '{wrap: 1'b0, idx: FtqIdxWidth'(3)};
    fixed_window(ftq);
    window_jump = '0;
    active      = 1'b1;
    target_ftq  = ftq;
    inval       = 1'b1;
    in_valid    = '1;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      in_uop[slot] = window_uops[slot];
    end
    @(posedge clk_i);
    #1;
    rst_ni = 1'b0;
    @(negedge clk_i);
    in_valid        = '0;
    inval           = 1'b0;
    carry_clear_due = 1'b0;
    @(negedge clk_i);
    rst_ni = 1'b1;
    cycle += 2;
    last_progress = cycle;
    directed("after reset", 8, 15, 1'b0, 0, -1, 1'b1, 1'b1, 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Drops after both paths ended
  // --------------------------------------------------------------------------

  // A group that reaches the stage after both paths ended without an outcome
  // loses its uop-cache uops with a cut and decides nothing. With drop_i
  // only the uops of the trim entry go, and the target's uops ahead of them
  // stay.
  task automatic drop_case(string name, logic all);
    ftq_ptr_t target;
    ftq_ptr_t window;
    int       cuts_before;
    int       decisions_before;
    case_name        = name;
    target           = '{wrap: 1'b0, idx: FtqIdxWidth'(5)};
    window           = '{wrap: 1'b0, idx: FtqIdxWidth'(6)};
    cuts_before      = cuts_seen;
    decisions_before = decisions;
    start_delta      = 12'sd16;
    start_vstate     = '0;
    fixed_window(window);
    window_uops[0].ftq = target;
    window_uops[1].ftq = target;
    active        = 1'b0;
    target_ftq    = window;
    record_valid  = 1'b0;
    info          = '0;
    target_closed = 1'b1;
    ready_percent = 100;
    in_valid      = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      in_valid[slot] = 1'b1;
      in_uop[slot]   = window_uops[slot];
    end
    drop     = !all;
    drop_all = all;
    if (!all) begin
      expected_out.push_back(window_uops[0]);
      expected_out.push_back(window_uops[1]);
    end
    last_progress = cycle;
    step();
    in_valid = '0;
    step();
    if (cuts_seen != cuts_before + 1) fail("no cut for the dropped uops");
    if (!all && (cut_delta_seen != window_uops[1].sp_delta)) begin
      fail("cut delta is not the one after the kept uops");
    end
    if (decisions != decisions_before) fail("a drop decided a target");
    compare_queue();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_inputs();
    active          = 1'b0;
    pair_taken      = 1'b0;
    target_ftq      = '0;
    info            = '0;
    record_valid    = 1'b0;
    record          = '0;
    start_delta     = '0;
    start_vstate    = '0;
    stale           = 1'b0;
    target_closed   = 1'b1;
    last_progress   = 0;
    carry_clear_due = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    load_known_failures();
    directed_cases();
    reset_case();
    drop_case("drop all", 1'b1);
    drop_case("drop trim entry", 1'b0);
    random_targets();
    report_known_failures();

    $display("decisions %0d, passes %0d, cuts %0d, carry clears %0d", decisions, passes_seen,
             cuts_seen, carry_clears_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
