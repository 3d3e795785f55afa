// ============================================================================
// tb_cases_evict.svh
// Top-level cases of straddling restarts beside full sets
// ============================================================================

  // --------------------------------------------------------------------------
  // Port monitor
  // --------------------------------------------------------------------------

  // Bursts by line with the first cycle of their read address, its
  // transfer and their last beat, 0 until it comes, in back-end cycles
  longint unsigned evict_burst_line[$];
  longint unsigned evict_burst_valid[$];
  longint unsigned evict_burst_sent[$];
  longint unsigned evict_burst_end[$];
  int unsigned     evict_burst_of_id [MissBuffers];
  // Cycles with the read address valid, and its line
  longint unsigned evict_ar_cycle[$];
  longint unsigned evict_ar_line[$];
  bit              evict_ar_waiting;
  longint unsigned evict_ar_from;
  // Back-end redirects that transferred, and the fence.i among them
  longint unsigned evict_redirect_cycle[$];
  redirect_kind_e  evict_redirect_kind[$];
  longint unsigned evict_fence_cycle[$];

  initial evict_ar_waiting = 0;

  always @(negedge clk) begin
    longint unsigned at;
    at = backend.cycle + 1;
    if (rst_n && axi_ar_valid) begin
      evict_ar_cycle.push_back(at);
      evict_ar_line.push_back(64'(axi_ar_addr) >> LineLsb);
      if (!evict_ar_waiting) evict_ar_from = at;
      evict_ar_waiting = 1;
    end
    if (rst_n && axi_ar_valid && axi_ar_ready) begin
      evict_burst_of_id[axi_ar_id] = evict_burst_line.size();
      evict_burst_line.push_back(64'(axi_ar_addr) >> LineLsb);
      evict_burst_valid.push_back(evict_ar_from);
      evict_burst_sent.push_back(at);
      evict_burst_end.push_back(0);
      evict_ar_waiting = 0;
    end
    if (rst_n && axi_r_valid && axi_r_ready && axi_r_last) evict_burst_end[evict_burst_of_id[axi_r_id]] = at;
    if (rst_n && redirect_valid && redirect_ready) begin
      evict_redirect_cycle.push_back(at);
      evict_redirect_kind.push_back(redirect.kind);
      if (redirect.kind == RDR_FENCE_I) evict_fence_cycle.push_back(at);
    end
  end

  // --------------------------------------------------------------------------
  // Line model
  // --------------------------------------------------------------------------

  typedef enum int unsigned {
    LinePresent,
    LineMissing,
    LineUnsure
  } evict_line_e;

  // A fence.i kills a burst whose read address transferred before it and
  // whose last beat had not come, and a killed burst installs nothing
  function automatic bit evict_killed(int b);
    if (evict_burst_end[b] == 0) return 1;
    foreach (evict_fence_cycle[f]) begin
      if (evict_burst_sent[b] < evict_fence_cycle[f] && evict_fence_cycle[f] <= evict_burst_end[b]) return 1;
    end
    return 0;
  endfunction

  // Last fence.i that transferred in or before a cycle, 0 for none
  function automatic longint unsigned evict_fence_before(longint unsigned at);
    longint unsigned last;
    last = 0;
    foreach (evict_fence_cycle[f]) if (evict_fence_cycle[f] <= at) last = evict_fence_cycle[f];
    return last;
  endfunction

  // Lines of a set whose victim could have been chosen since the fence.i
  // and before cycle 0. The victim is chosen the cycle before the read
  // address is valid, and a fill whose read address is first valid in
  // cycle 1 or later never takes a line of the target.
  function automatic int unsigned evict_set_lines(longint unsigned set, longint unsigned fence, longint unsigned at);
    bit counted [longint unsigned];
    foreach (evict_burst_line[b]) begin
      if ((evict_burst_line[b] & (IcSets - 1)) == set && evict_burst_sent[b] >= fence &&
          evict_burst_valid[b] <= at) begin
        counted[evict_burst_line[b]] = 1;
      end
    end
    return counted.num();
  endfunction

  // A line is present at a restart when a burst installed it after the last
  // fence.i, before cycle 0, while at most eight lines of its set had their
  // victims chosen, so that a free way took each. It is unsure when more
  // did, and missing when no burst installed it.
  function automatic evict_line_e evict_line_state(longint unsigned line, longint unsigned at);
    longint unsigned fence;
    bit              installed;
    fence     = evict_fence_before(at);
    installed = 0;
    foreach (evict_burst_line[b]) begin
      if (evict_burst_line[b] == line && !evict_killed(b) && evict_burst_end[b] > fence &&
          evict_burst_end[b] < at) begin
        installed = 1;
      end
    end
    if (!installed) return LineMissing;
    if (evict_set_lines(line & (IcSets - 1), fence, at) > IcWays) return LineUnsure;
    return LinePresent;
  endfunction

  // First burst that installs the line in or after cycle 0, or -1
  function automatic int evict_installing(longint unsigned line, longint unsigned at);
    foreach (evict_burst_line[b]) begin
      if (evict_burst_line[b] == line && !evict_killed(b) && evict_burst_end[b] >= at) return b;
    end
    return -1;
  endfunction

  // Cycles from 1 up to a read address in which it was valid for a line
  // other than the target's two
  function automatic int unsigned evict_other_ar(longint unsigned at, longint unsigned read_cycle,
                                                 longint unsigned line, longint unsigned second);
    int unsigned count;
    count = 0;
    foreach (evict_ar_cycle[c]) begin
      if (evict_ar_cycle[c] > at && evict_ar_cycle[c] < read_cycle && evict_ar_line[c] != line &&
          evict_ar_line[c] != second) begin
        count++;
      end
    end
    return count;
  endfunction

  // Read addresses of a line transferred from cycle 1 to the first uop
  function automatic int unsigned evict_reads(longint unsigned line, longint unsigned at, longint unsigned final_cycle);
    int unsigned count;
    count = 0;
    foreach (evict_burst_line[b]) begin
      if (evict_burst_line[b] == line && evict_burst_sent[b] > at && evict_burst_sent[b] <= final_cycle) count++;
    end
    return count;
  endfunction

  function automatic string evict_kind(longint unsigned at);
    foreach (evict_redirect_cycle[r]) begin
      if (evict_redirect_cycle[r] == at) begin
        case (evict_redirect_kind[r])
          RDR_TRAP:    return "trap";
          RDR_FENCE_I: return "fence.i";
          default:     return "redirect";
        endcase
      end
    end
    return "mispredict";
  endfunction

  // --------------------------------------------------------------------------
  // Restart bounds
  // --------------------------------------------------------------------------

  // Figures by class of restart: to present lines, with a missing line, with
  // a line that may have been evicted, from the uop cache
  typedef enum int unsigned {
    EvictPresent,
    EvictMissing,
    EvictUnsure,
    EvictCached
  } evict_class_e;

  int unsigned evict_count [4][2];
  int unsigned evict_worst [4][2];
  int unsigned evict_over  [4][2];
  int unsigned evict_reread;
  int unsigned evict_rereads;
  int unsigned evict_fence_reads [4];
  int unsigned evict_kind_count [string];

  // Every restart after reset is held to the bounds of the interface's
  // latency section. A target whose lines are present takes at most 9
  // cycles and no read of them, one whose first group comes from the uop
  // cache at most 5. A missing line adds L + 5 for its installing burst,
  // and cycles with the read address valid for another line before its
  // own are added as well. A line that may have been evicted is held to
  // the larger of the two bounds. Figures are kept apart for the
  // straddling target (index 1) and the others.
  function automatic void evict_check(longint unsigned straddle, bit uop_cache_on);
    int unsigned shown;
    string       classes [4] = '{"present", "missing", "unsure", "uop cache"};
    foreach (evict_count[c, s]) begin
      evict_count[c][s] = 0;
      evict_worst[c][s] = 0;
      evict_over[c][s]  = 0;
    end
    foreach (evict_fence_reads[k]) evict_fence_reads[k] = 0;
    evict_reread  = 0;
    evict_rereads = 0;
    shown         = 0;

    foreach (backend.latency[i]) begin
      longint unsigned at;
      longint unsigned final_cycle;
      longint unsigned target;
      longint unsigned line;
      longint unsigned second;
      evict_line_e     state [2];
      evict_class_e    class_of;
      int unsigned     value;
      int unsigned     limit;
      int unsigned     terms;
      int unsigned     reads;
      int unsigned     straddling;
      string           kind;
      string           detail;
      bit              unbounded;
      value       = backend.latency[i];
      final_cycle = backend.latency_cycle[i];
      at          = final_cycle - value;
      target      = backend.latency_target[i];
      line        = target >> LineLsb;
      second      = line;
      if ((target & (LineBytes - 2)) == LineBytes - 2 && backend.parcel(target)[1:0] == 2'b11) second = line + 1;
      if (at < backend.reset_release_cycle) continue;
      straddling = (target == straddle) ? 1 : 0;
      kind = evict_kind(at);
      if (evict_kind_count.exists(kind)) evict_kind_count[kind]++;
      else evict_kind_count[kind] = 1;
      state[0] = evict_line_state(line, at);
      state[1] = evict_line_state(second, at);

      // Bound of the class
      terms     = 12;
      unbounded = 0;
      detail    = "";
      for (int k = 0; k < 2; k++) begin
        longint unsigned this_line;
        int              b;
        this_line = k ? second : line;
        if (k && second == line) break;
        if (state[k] == LinePresent) continue;
        b = evict_installing(this_line, at);
        if (b < 0) begin
          if (state[k] == LineMissing) unbounded = 1;
          continue;
        end
        terms  += int'(evict_burst_end[b] - evict_burst_valid[b]) + 5 +
                  evict_other_ar(at, evict_burst_valid[b], line, second);
        detail  = {detail, $sformatf(", line %h read in cycles %0d to %0d", this_line << LineLsb,
                                     longint'(evict_burst_valid[b]) - longint'(at), evict_burst_end[b] - at)};
      end
      if (uop_cache_on && first_group_cached(final_cycle)) begin
        class_of = EvictCached;
        limit    = 5;
      end else if (state[0] == LinePresent && state[1] == LinePresent) begin
        class_of = EvictPresent;
        limit    = 9;
      end else if (state[0] == LineMissing || state[1] == LineMissing) begin
        class_of = EvictMissing;
        limit    = terms;
      end else begin
        class_of = EvictUnsure;
        limit    = (terms > 9) ? terms : 9;
      end
      reads = evict_reads(second, at, final_cycle);
      if (second != line) reads += evict_reads(line, at, final_cycle);

      evict_count[class_of][straddling]++;
      if (value > evict_worst[class_of][straddling]) evict_worst[class_of][straddling] = value;
      if (value > limit || (class_of == EvictMissing && unbounded)) evict_over[class_of][straddling]++;
      if (class_of == EvictPresent && reads > 0) begin
        evict_reread++;
        evict_rereads += reads;
      end
      if (straddling && kind == "fence.i") begin
        int unsigned second_reads;
        second_reads = evict_reads(second, at, final_cycle);
        evict_fence_reads[(second_reads < 3) ? second_reads : 3]++;
      end
      if ((value > limit || (class_of == EvictMissing && unbounded) || (class_of == EvictPresent && reads > 0)) &&
          ++shown <= 40) begin
        $display("result: %s in cycle %0d to %h, %s: first uop in cycle %0d, %0d cycles (limit %0d%s), %0d reads of the target's lines%s",
                 kind, at, target, classes[class_of], final_cycle, value, limit,
                 unbounded ? ", no burst installed a missing line" : "", reads, detail);
      end
    end

    // Figures
    foreach (evict_kind_count[kind]) $display("result: %0d restarts of kind %s", evict_kind_count[kind], kind);
    for (int c = 0; c < 4; c++) begin
      for (int s = 1; s >= 0; s--) begin
        $display("result: restarts %s %h, %s: %0d, worst %0d cycles, %0d over the bound", s ? "to" : "other than",
                 straddle, classes[c], evict_count[c][s], evict_worst[c][s], evict_over[c][s]);
      end
    end
    $display("result: %0d restarts to present lines read them, %0d reads in all", evict_reread, evict_rereads);
    $display("result: fence.i restarts to %h reading its second line 0, 1, 2, 3 or more times: %0d %0d %0d %0d",
             straddle, evict_fence_reads[0], evict_fence_reads[1], evict_fence_reads[2], evict_fence_reads[3]);

    expect_true(evict_over[EvictPresent][1] == 0 && evict_over[EvictPresent][0] == 0,
                "every restart to present lines reaches rename within 9 cycles");
    expect_true(evict_reread == 0, "no restart to present lines reads them from the L2");
    expect_true(evict_over[EvictMissing][1] == 0 && evict_over[EvictMissing][0] == 0,
                "every restart to a missing line reaches rename within its miss terms");
    expect_true(evict_over[EvictUnsure][1] == 0 && evict_over[EvictUnsure][0] == 0,
                "every restart to a line that may have been evicted reaches rename within the larger bound");
    if (uop_cache_on) begin
      expect_true(evict_over[EvictCached][1] == 0 && evict_over[EvictCached][0] == 0,
                  "every restart that the uop cache serves reaches rename within 5 cycles");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  task automatic evict_configure(bit uop_cache_on);
    config_h.fusion_on          = 1;
    config_h.sp_tracker_on      = 1;
    backend.model.fusion_on     = 1;
    backend.model.sp_tracker_on = 1;
    config_h.resolve_delay_min  = 1;
    config_h.resolve_delay_max  = 2;
    config_h.retire_delay_min   = 1;
    config_h.retire_delay_max   = 2;
    settings                    = '0;
    settings.uop_cache_off      = !uop_cache_on;
    settings.loop_buffer_off    = !uop_cache_on;
    configure(settings);
  endtask

  // An ecall returns to a jal that straddles from line 0x80001fc0 into line
  // 0x80002000 of set 0, whose seven other ways hold the lines of the pass.
  // The wrong path behind the ecall runs into a ninth line of set 0.
  // Every other pass takes a fence.i instead, which empties the cache.
  task automatic test_restart_straddle_evict();
    longint unsigned straddle;
    straddle = symbols_h.get("straddle_target");
    evict_configure(0);
    backend.trap_return_pc.push_back(symbols_h.get("trap_site"));
    start_and_finish();
    evict_check(straddle, 0);
    $display("result: %0d ecalls returned to %h", backend.traps_returned, straddle);
    expect_true(backend.traps_returned >= 50, "at least 50 ecalls returned to the straddling jal");
    expect_true(evict_count[EvictPresent][1] >= 20, "at least 20 restarts to the straddling jal with both lines present");
    expect_true(evict_count[EvictMissing][1] >= 20, "at least 20 restarts to the straddling jal after a fence.i");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  // The same passes with the ecall replaced by a branch to the jal taken at
  // random, so that mispredicts restart there, and the uop cache and the
  // loop buffer on
  task automatic test_restart_straddle_fence();
    longint unsigned straddle;
    straddle = symbols_h.get("straddle_target");
    // Widely spread L2 latencies let prefetches of the pass fill set 0
    // while a fence.i restart still waits for its first line
    config_h.l2_latency_min = 4;
    config_h.l2_latency_max = 80;
    evict_configure(1);
    start_and_finish();
    evict_check(straddle, 1);
    expect_true(evict_count[EvictMissing][1] >= 20, "at least 20 restarts to the straddling jal after a fence.i");
    expect_true(backend.resolutions_sent >= 20, "at least 20 mispredicts");
    expect_true(backend.instructions == trace_h.records.size(), "every record delivered");
  endtask

  task automatic run_evict_case(string name, output bit found);
    found = 1'b1;
    case (name)
      "restart_straddle_evict": test_restart_straddle_evict();
      "restart_straddle_fence": test_restart_straddle_fence();
      default: found = 1'b0;
    endcase
  endtask
