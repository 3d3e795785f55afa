// ============================================================================
// tb_uop_cache.sv
// Uop cache testbench with a window-level model
// ============================================================================

module tb_uop_cache;

  import flu_pkg::*;
  import flu_uop_cache_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int RandomCycles = 30000;
  localparam int Watchdog = 300000;
  localparam int WindowPool = 14;
  localparam int RefPool = 6;
  localparam int DrainLimit = 3000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  cfg_t                                  cfg;
  context_t                              ctx;
  logic            [  UcLookupPorts-1:0] lk_valid;
  uc_lookup_t                            lk            [UcLookupPorts];
  logic            [  UcLookupPorts-1:0] lk_resp_valid;
  uc_lookup_resp_t                       lk_resp       [UcLookupPorts];
  logic            [     UcReqPorts-1:0] req_valid;
  uc_req_t                               req           [   UcReqPorts];
  logic            [UcReqCountWidth-1:0] req_take;
  logic                                  dlv_valid;
  uc_beat_t                              dlv;
  logic                                  dlv_ready;
  logic                                  fill_valid;
  uc_fill_t                              fill;
  logic                                  evict_valid;
  ic_ref_t                               evict;
  logic                                  ic_flush_all;
  logic                                  fence_i;
  logic                                  sfence_valid;
  logic                                  flush_all;
  fetch_flush_t                          fetch_flush;
  logic                                  miss_event;

  flu_uop_cache u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .context_i          (ctx),
      .lookup_valid_i     (lk_valid),
      .lookup_i           (lk),
      .lookup_resp_valid_o(lk_resp_valid),
      .lookup_resp_o      (lk_resp),
      .req_valid_i        (req_valid),
      .req_i              (req),
      .req_take_o         (req_take),
      .dlv_valid_o        (dlv_valid),
      .dlv_o              (dlv),
      .dlv_ready_i        (dlv_ready),
      .fill_valid_i       (fill_valid),
      .fill_i             (fill),
      .ic_evict_valid_i   (evict_valid),
      .ic_evict_i         (evict),
      .ic_flush_all_i     (ic_flush_all),
      .fence_i_i          (fence_i),
      .sfence_valid_i     (sfence_valid),
      .flush_all_i        (flush_all),
      .fetch_flush_i      (fetch_flush),
      .uop_cache_miss_o   (miss_event),
      .record_live_o      ()
  );

  // --------------------------------------------------------------------------
  // Rules written from the datasheet
  // --------------------------------------------------------------------------

  function automatic int inst_last(uop_t u);
    int last;
    if (u.fuse != FUSE_NONE) begin
      last = int'($signed(u.offset2)) + int'(u.len32_2);
    end else begin
      last = int'($signed(u.offset)) + int'(u.len32);
    end
    return (last < 0) ? 0 : last;
  endfunction

  function automatic bit is_vector(uop_t u);
    return u.cls inside {CLS_VSET, CLS_VALU, CLS_VMEM};
  endfunction

  function automatic vtype_t vset_result(uop_t u);
    vtype_t v;
    int     sew;
    int     lmul;
    bit     bad;
    sew  = int'(u.imm[5:3]);
    lmul = int'(u.imm[2:0]);
    bad  = (sew > 3) || (lmul == 4);
    if (u.op == OP_VSETVLI && u.imm[10:8] != 0) bad = 1;
    // fractional LMUL of 1/8, 1/4, 1/2 allows SEW up to 8, 16, 32
    if (lmul == 5 && sew > 0) bad = 1;
    if (lmul == 6 && sew > 1) bad = 1;
    if (lmul == 7 && sew > 2) bad = 1;
    v = '0;
    if (bad) begin
      v.vill = 1;
    end else begin
      v.vma   = u.imm[7];
      v.vta   = u.imm[6];
      v.vsew  = u.imm[5:3];
      v.vlmul = u.imm[2:0];
    end
    return v;
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  typedef struct {
    int           uid;
    bit           certain;
    window_addr_t window;
    int           start;
    uc_ctx_t      c;
    bit           global_page;
    bit           vec;
    vtype_t       entry_vtype;
    vtype_t       exit_vtype;
    int           end_parcel;
    bit           carry_out;
    ic_ref_t      ic;
    bit           carried;
    ic_ref_t      carried_ic;
    int           occupancy;
    int           page;
    uop_t         uops[$];
  } record_t;

  record_t cache              [$];
  int      next_uid = 1;
  int      errors = 0;
  int      checks = 0;
  int      hits_seen = 0;
  int      commits_seen = 0;
  int      beats_seen = 0;
  int      shortened_seen = 0;
  int      uops_seen = 0;

  function automatic record_t empty_record();
    record_t r;
    r.uid = 0;
    r.certain = 0;
    r.window = '0;
    r.start = 0;
    r.c = '0;
    r.global_page = 0;
    r.vec = 0;
    r.entry_vtype = '0;
    r.exit_vtype = '0;
    r.end_parcel = 0;
    r.carry_out = 0;
    r.ic = '0;
    r.carried = 0;
    r.carried_ic = '0;
    r.occupancy = 0;
    r.page = -1;
    r.uops = {};
    return r;
  endfunction

  function automatic int parts_of(record_t r);
    return (r.uops.size() == 0) ? 1 : (r.uops.size() + 7) / 8;
  endfunction

  function automatic int set_of(window_addr_t w);
    return int'(w[UcSetWidth-1:0]);
  endfunction

  function automatic bit same_identity(record_t r, window_addr_t w, int start, uc_ctx_t c,
                                       bit global_page);
    return r.window == w && r.start == start && r.c.priv == c.priv && r.c.mode == c.mode &&
        (r.global_page || global_page || r.c.asid == c.asid);
  endfunction

  function automatic bit refs_match(record_t r, ic_ref_t ref_value);
    return r.ic == ref_value || (r.carried && r.carried_ic == ref_value);
  endfunction

  // End parcel inside the cached range, on an instruction end, every
  // control transfer up to it predicted
  function automatic bit range_ok(record_t r, int end_parcel, bit taken);
    bit on_end = 0;
    bit cf_at_end = 0;
    if (end_parcel > r.end_parcel) return 0;
    foreach (r.uops[i]) begin
      int last = inst_last(r.uops[i]);
      if (last == end_parcel) begin
        on_end = 1;
        if (r.uops[i].cf != CF_NONE) cf_at_end = 1;
      end
      if ((r.uops[i].cf == CF_JUMP || r.uops[i].cf == CF_CALL) && last <= end_parcel &&
          !(taken && last == end_parcel)) begin
        return 0;
      end
    end
    if (end_parcel != r.end_parcel && !on_end) return 0;
    if (taken && !cf_at_end) return 0;
    return 1;
  endfunction

  // An end that is not final is an upper bound, cut to the cached end,
  // and a cut at the cached end counts as taken when a transfer ends there
  function automatic void effective_end(record_t r, uc_req_t q, output int end_parcel,
                                        output bit taken);
    end_parcel = int'(q.end_parcel);
    taken = q.taken;
    if (!q.end_final) begin
      taken = 0;
      if (end_parcel >= r.end_parcel) begin
        end_parcel = r.end_parcel;
        foreach (r.uops[i]) begin
          if (inst_last(r.uops[i]) == end_parcel && r.uops[i].cf != CF_NONE) taken = 1;
        end
      end
    end
  endfunction

  function automatic int find_record(window_addr_t w, int start, uc_ctx_t c, bit global_page);
    foreach (cache[i]) begin
      if (same_identity(cache[i], w, start, c, global_page)) return i;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Expected deliveries
  // --------------------------------------------------------------------------

  // An uncertain window may fail its check instead of delivering
  typedef struct {
    ftq_ptr_t   ftq;
    bit         hit;
    bit         either;
    int         cyc;
    uop_t       uops[$];
    uc_record_t rec;
  } expect_t;

  expect_t expect_q[$];

  // Request cycles in which a check of cycle 2 failed
  bit      failed_cycle[int];

  function automatic expect_t expect_of(record_t r, uc_req_t q);
    expect_t e;
    bit      found = 0;
    vtype_t  v;
    int      end_parcel;
    bit      taken;
    bit      shortened;
    effective_end(r, q, end_parcel, taken);
    e.ftq = q.ftq;
    e.hit = 1;
    e.either = 0;
    e.uops = {};
    e.rec = '0;
    foreach (r.uops[i]) begin
      if (inst_last(r.uops[i]) <= end_parcel) begin
        e.uops.push_back(r.uops[i]);
        if (r.uops[i].cls == CLS_VSET && r.uops[i].op inside {OP_VSETVLI, OP_VSETIVLI}) begin
          found = 1;
          v = vset_result(r.uops[i]);
        end
      end
      e.rec.iend_mask[inst_last(r.uops[i])] = 1;
      if (r.uops[i].cf != CF_NONE) e.rec.cf_mask[inst_last(r.uops[i])] = 1;
      if (r.uops[i].cf inside {CF_JUMP, CF_CALL}) e.rec.jump_mask[inst_last(r.uops[i])] = 1;
    end
    shortened = end_parcel != r.end_parcel;
    e.rec.ftq = q.ftq;
    e.rec.hit = 1;
    e.rec.start = offset_t'(r.start);
    e.rec.vec = r.vec;
    e.rec.entry_vtype = r.entry_vtype;
    e.rec.exit_vtype = !shortened ? r.exit_vtype : (found ? v : r.entry_vtype);
    e.rec.carry_out = r.carry_out && !shortened;
    e.rec.end_parcel = parcel_t'(r.end_parcel);
    return e;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("check failed at %0t: %s", $time, what);
  endtask

  function automatic uc_ctx_t this_ctx();
    return uc_ctx_of(ctx);
  endfunction

  function automatic bit flush_covers(ftq_ptr_t f);
    return flush_all || (fetch_flush.valid && (fetch_flush.all || !ftq_older(f, fetch_flush.from)));
  endfunction

  // --------------------------------------------------------------------------
  // Cycle state of the stimulus
  // --------------------------------------------------------------------------

  typedef struct {
    bit known;
    bit hit;
    bit carried;
    int uid;
    int parts;
  } lk_expect_t;

  lk_expect_t lk_expect            [UcLookupPorts];
  uc_lookup_t lk_saved             [UcLookupPorts];
  uc_lookup_t lk_last              [UcLookupPorts];
  bit         lk_expect_valid      [UcLookupPorts];

  // Stimulus queues filled by the scenarios
  uc_fill_t   fill_q               [            $];
  bit         fill_gap_q           [            $];
  uc_req_t    req_q                [            $];

  // Fill buffer model. A complete entry waits for its compare, and commits
  // in the cycle after the compare reads its tag bank.
  bit         fb_active;
  bit         fb_pending;
  bit         fb_waiting;

  // Tag bank service model: a new look-ahead lookup staged and one held on
  // each port, and the cycles the commit's compare has waited
  bit         held_valid           [UcLookupPorts];
  bit         held_late            [UcLookupPorts];
  uc_lookup_t held                 [UcLookupPorts];
  bit         staged_valid         [UcLookupPorts];
  uc_lookup_t staged               [UcLookupPorts];
  int         compare_wait = 0;
  int         compare_waits_max = 0;
  int         held_reads = 0;
  int         refused_lookups = 0;
  int         fills_dropped = 0;
  int         replaced_lookups = 0;
  record_t    fb;
  ftq_ptr_t   fb_ftq;
  bit         fb_entry_unknown;

  // Delivery stream state
  bit         poisoned = 0;
  ftq_ptr_t   poison_ftq;
  int         flush_delay = -1;
  bit         flush_whole = 0;
  int         delivered_hits = 0;
  int         delivered_misses = 0;
  int         taken_total = 0;
  int         last_take = 0;
  bit         last_failed = 0;
  bit         miss_expected = 0;
  bit         miss_either = 0;
  ftq_ptr_t   miss_either_ftq;
  ftq_ptr_t   flush_from;
  ftq_ptr_t   miss_either_last;
  ftq_ptr_t   poison_last;

  // --------------------------------------------------------------------------
  // Beat check
  // --------------------------------------------------------------------------

  // Beat entry k is expect_q[k]. Uops must follow each entry's own order,
  // entries must end in order, and a record comes exactly with the end.
  task automatic check_beat();
    int used[UcBeatEntries];
    int top_entry = 0;
    int ended = 0;
    beats_seen++;
    checks++;
    foreach (used[k]) used[k] = 0;
    for (int s = 0; s < UcBeatSlots; s++) begin
      int k;
      if (!dlv.valid[s]) continue;
      if (s > 0 && !dlv.valid[s-1]) fail("beat slots not contiguous");
      k = int'(dlv.entry[s]);
      uops_seen++;
      if (k < top_entry) fail("beat entry index falls");
      if (k >= UcBeatEntries || k >= expect_q.size()) begin
        fail($sformatf("beat slot %0d of entry %0d, model holds %0d entries", s, k, expect_q.size()
             ));
        return;
      end
      top_entry = k;
      if (used[k] >= expect_q[k].uops.size()) begin
        fail($sformatf("beat slot %0d: entry %0d has no uop left", s, k));
        return;
      end
      if (dlv.uops[s] != expect_q[k].uops[used[k]]) begin
        fail($sformatf(
             "beat slot %0d: uop %0d of entry ftq %0d differs", s, used[k], expect_q[k].ftq));
      end
      used[k]++;
      if (dlv.entry_end[s] != (used[k] == expect_q[k].uops.size())) begin
        fail($sformatf(
             "beat slot %0d: entry_end %0d, model %0d",
             s,
             dlv.entry_end[s],
             used[k] == expect_q[k].uops.size()
             ));
      end
    end
    // An uncertain entry that failed the check of cycle 2 gives an empty
    // failed record, and the younger entries of its cycle were dropped. One
    // that failed a mask check keeps its uops behind a failed record.
    for (int k = 0; k < UcBeatEntries; k++) begin
      if (dlv.entry_valid[k] && k < expect_q.size() && expect_q[k].either &&
          !dlv.records[k].hit) begin
        int cyc = expect_q[k].cyc;
        expect_q[k].hit = 0;
        expect_q[k].rec = '0;
        expect_q[k].rec.ftq = expect_q[k].ftq;
        if (dlv.record_valid[k] && used[k] == 0 && failed_cycle.exists(cyc)) begin
          expect_q[k].uops = {};
          for (int i = expect_q.size() - 1; i > k; i--) begin
            if (expect_q[i].cyc == cyc) expect_q.delete(i);
          end
        end
      end
    end
    // Every entry with a uop or its end in the beat shows its record
    for (int k = 0; k < UcBeatEntries; k++) begin
      bit in_beat = (used[k] > 0) || dlv.record_valid[k];
      if (dlv.entry_valid[k] != in_beat) begin
        fail($sformatf("beat entry %0d valid %0d, model %0d", k, dlv.entry_valid[k], in_beat));
      end else if (in_beat && k < expect_q.size() && !dlv.record_valid[k] &&
                   dlv.records[k] != expect_q[k].rec) begin
        fail($sformatf("record %0d of ftq %0d differs in the entry's first beat", k, expect_q[k].ftq
             ));
      end
    end
    for (int k = 0; k < UcBeatEntries; k++) begin
      bit done = (k < expect_q.size()) && (used[k] == expect_q[k].uops.size());
      if (k > 0 && used[k] > 0 && !dlv.record_valid[k-1])
        fail("uops of an entry before the older one ended");
      if (dlv.record_valid[k]) begin
        if (k > 0 && !dlv.record_valid[k-1]) fail("records not contiguous");
        if (!done) begin
          fail($sformatf("record %0d before the end of its entry", k));
        end else if (dlv.records[k] != expect_q[k].rec) begin
          fail($sformatf(
               "record %0d of ftq %0d differs: hit %0d/%0d exit %h/%h co %0d/%0d vec %0d/%0d",
               k,
               expect_q[k].ftq,
               dlv.records[k].hit,
               expect_q[k].rec.hit,
               dlv.records[k].exit_vtype,
               expect_q[k].rec.exit_vtype,
               dlv.records[k].carry_out,
               expect_q[k].rec.carry_out,
               dlv.records[k].vec,
               expect_q[k].rec.vec
               ));
        end
        ended++;
      end else if (done && used[k] > 0) begin
        fail($sformatf("entry %0d ended in the beat without its record", k));
      end
    end
    if (dlv.valid == '0 && dlv.record_valid == '0) fail("empty beat");
    for (int k = 0; k < UcBeatEntries; k++) begin
      if (k < expect_q.size()) begin
        repeat (used[k]) void'(expect_q[k].uops.pop_front());
      end
    end
    repeat (ended) begin
      if (expect_q[0].hit) delivered_hits++;
      else delivered_misses++;
      void'(expect_q.pop_front());
    end
  endtask

  // --------------------------------------------------------------------------
  // One cycle of the model, sampled just before the rising edge
  // --------------------------------------------------------------------------

  int cycle = 0;

  // Lookup record of each FTQ slot: the model window it found, whether the
  // outcome was undefined, and the context epoch of the lookup
  int      rec_uid   [FtqDepth];
  bit      rec_either[FtqDepth];
  int      rec_epoch [FtqDepth];
  int      ctx_epoch = 0;
  uc_ctx_t last_ctx = '0;

  // Fusion disable per pair, bit k for fuse_kind_e value k + 1. Turning a
  // pair off clears the cache as fence.i does, and a fill holding a pair
  // whose fusion is off is not cached.
  logic [6:0] last_fuse_off = '0;

  function automatic logic [6:0] fuse_off_of(cfg_t value);
    return value.fuse_pair_off | {7{value.fusion_off}};
  endfunction

  function automatic bit fused_off(uop_t u, cfg_t value);
    logic [6:0] off;
    off = fuse_off_of(value);
    return (u.fuse != FUSE_NONE) && off[int'(u.fuse)-1];
  endfunction

  function automatic int find_uid(int uid);
    foreach (cache[i]) begin
      if (cache[i].uid == uid) return i;
    end
    return -1;
  endfunction

  // A valid copy of the same window, entry parcel, context and entry vtype
  // whose end covers the filled entry
  function automatic int find_cover(record_t f);
    foreach (cache[i]) begin
      if (same_identity(cache[i], f.window, f.start, f.c, f.global_page) && cache[i].vec == f.vec &&
          (!f.vec || cache[i].entry_vtype == f.entry_vtype) &&
          (cache[i].end_parcel > f.end_parcel ||
           (cache[i].end_parcel == f.end_parcel && (cache[i].carry_out || !f.carry_out)))) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Service order of each tag bank: lookups of requests with now, a commit
  // compare that has waited two cycles, held lookups that already lost
  // twice, other held lookups, staged lookups (each in port order), then
  // the commit compare. Lookups of the winner's window and start share its
  // read. A new look-ahead lookup is staged for one cycle before it reads.
  // Only the compare's request comes from the design, because it depends on
  // whether the fill buffer took the last chunk.
  localparam int Reads = 3 * UcLookupPorts + 1;

  bit           now_served  [UcLookupPorts];
  bit           look_served [UcLookupPorts];
  bit           look_valid  [UcLookupPorts];
  uc_lookup_t   look        [UcLookupPorts];
  bit           new_lookup  [UcLookupPorts];
  bit           held_replaced[UcLookupPorts];
  bit           arrive       [UcLookupPorts];
  bit           compare_granted;
  bit           compare_asked;

  function automatic int bank_of(window_addr_t w);
    return (UcTagBanks > 1) ? int'(w[1:0]) : 0;
  endfunction

  task automatic serve_banks(uc_ctx_t c);
    bit           valid  [Reads];
    window_addr_t window [Reads];
    int           start  [Reads];
    int           rank   [Reads];
    bit           served [Reads];
    bit           compare_req;
    // Requests 0 to 2 are the lookups of requests with now, 3 to 5 the held
    // lookups and 6 to 8 the staged lookups of ports that hold none
    for (int p = 0; p < UcLookupPorts; p++) begin
      bit is_now = lk_valid[p] && p < UcReqPorts && req_valid[p] && req[p].now;
      bit repeated = 0;
      for (int q = 0; q < UcLookupPorts; q++) begin
        if (held_valid[q] && held[q] == lk[p]) repeated = 1;
        if (staged_valid[q] && staged[q] == lk[p]) repeated = 1;
      end
      arrive[p] = lk_valid[p] && !is_now && !repeated;
      valid[p] = is_now;
      window[p] = lk[p].window;
      start[p] = int'(lk[p].start);
      rank[p] = 0;
    end
    // A new lookup of the FTQ slot of a staged or held lookup replaces it,
    // and a flush drops the staged lookups it covers
    for (int p = 0; p < UcLookupPorts; p++) begin
      bit replaced = 0;
      for (int q = 0; q < UcLookupPorts; q++) begin
        if (staged_valid[p] && arrive[q] && lk[q].ftq.idx == staged[p].ftq.idx) replaced = 1;
      end
      if (replaced) replaced_lookups++;
      new_lookup[p] = staged_valid[p] && !replaced && !flush_covers(staged[p].ftq);
    end
    for (int p = 0; p < UcLookupPorts; p++) begin
      valid[UcLookupPorts+p] = held_valid[p];
      window[UcLookupPorts+p] = held[p].window;
      start[UcLookupPorts+p] = int'(held[p].start);
      rank[UcLookupPorts+p] = held_late[p] ? 2 : 3;
      valid[2*UcLookupPorts+p] = staged_valid[p] && !held_valid[p];
      window[2*UcLookupPorts+p] = staged[p].window;
      start[2*UcLookupPorts+p] = int'(staged[p].start);
      rank[2*UcLookupPorts+p] = 4;
      look_valid[p] = held_valid[p] || new_lookup[p];
      look[p] = held_valid[p] ? held[p] : staged[p];
    end
    // A held lookup reads as before but gives no response and leaves the
    // hold when it is replaced
    for (int p = 0; p < UcLookupPorts; p++) begin
      held_replaced[p] = 0;
      for (int q = 0; q < UcLookupPorts; q++) begin
        if (held_valid[p] && ((new_lookup[q] && staged[q].ftq.idx == held[p].ftq.idx) ||
                              (arrive[q] && lk[q].ftq.idx == held[p].ftq.idx))) begin
          held_replaced[p] = 1;
        end
      end
      if (held_replaced[p]) replaced_lookups++;
    end
    compare_req = u_dut.u_fill.compare_valid_o;
    compare_asked = compare_req;
    if (fb_waiting && !compare_req) fail("a complete entry does not ask for its compare");
    valid[Reads-1] = compare_req;
    window[Reads-1] = {u_dut.u_fill.window_o.addr, u_dut.u_fill.window_o.set};
    start[Reads-1] = int'(u_dut.u_fill.window_o.start);
    if (fb_waiting && (window[Reads-1] != fb.window || start[Reads-1] != fb.start)) begin
      fail("the compare reads another window than the waiting entry");
    end
    rank[Reads-1] = (compare_wait >= 2) ? 1 : 5;
    for (int r = 0; r < Reads; r++) served[r] = 0;
    for (int b = 0; b < UcTagBanks; b++) begin
      int win = -1;
      for (int k = 0; k <= 5 && win < 0; k++) begin
        for (int r = 0; r < Reads && win < 0; r++) begin
          if (valid[r] && bank_of(window[r]) == b && rank[r] == k) win = r;
        end
      end
      if (win >= 0) begin
        for (int r = 0; r < Reads; r++) begin
          if (valid[r] && (r == win || (r != Reads - 1 && win != Reads - 1 &&
                                        window[r] == window[win] && start[r] == start[win]))) begin
            served[r] = 1;
          end
        end
      end
    end
    for (int p = 0; p < UcLookupPorts; p++) begin
      now_served[p] = served[p];
      look_served[p] = held_valid[p] ? served[UcLookupPorts+p] :
          (new_lookup[p] && served[2*UcLookupPorts+p]);
      if (valid[p] && served[p] != u_dut.u_tags.read_served[p]) begin
        fail($sformatf("now lookup %0d served %0d, model %0d", p, u_dut.u_tags.read_served[p],
                       served[p]));
      end
      if (valid[UcLookupPorts+p] &&
          served[UcLookupPorts+p] != u_dut.u_tags.read_served[UcLookupPorts+p]) begin
        fail($sformatf("lookup %0d served %0d, model %0d", p,
                       u_dut.u_tags.read_served[UcLookupPorts+p], served[UcLookupPorts+p]));
      end
      if (valid[2*UcLookupPorts+p] &&
          served[2*UcLookupPorts+p] != u_dut.u_tags.read_served[2*UcLookupPorts+p]) begin
        fail($sformatf("staged lookup %0d served %0d, model %0d", p,
                       u_dut.u_tags.read_served[2*UcLookupPorts+p], served[2*UcLookupPorts+p]));
      end
    end
    // No compare is granted in a flush cycle, so no commit writes in a
    // restart's cycle 1. A bank the compare wins then reads for none.
    compare_granted = served[Reads-1] && !flush_all && !fetch_flush.valid;
    if (compare_req && compare_granted != u_dut.u_tags.compare_grant_o) begin
      fail($sformatf("compare granted %0d, model %0d", u_dut.u_tags.compare_grant_o,
                     compare_granted));
    end
    if (!compare_req || compare_granted) compare_wait = 0;
    else compare_wait++;
    if (fb_waiting && compare_wait > compare_waits_max) compare_waits_max = compare_wait;
  endtask

  // A held lookup that loses again stays unless a flush covers it, and a
  // staged lookup then answers a miss. A staged lookup that loses, or that
  // meets a held one, takes the hold when it is free. A flush drops the held
  // lookups it covers. The new lookups of the cycle are staged.
  task automatic update_held();
    for (int p = 0; p < UcLookupPorts; p++) begin
      if (held_valid[p] && !look_served[p] && !held_replaced[p] && !flush_covers(held[p].ftq)) begin
        held_late[p] = 1;
      end else if (new_lookup[p] && (held_valid[p] || !look_served[p])) begin
        held_valid[p] = 1;
        held_late[p] = 0;
        held[p] = staged[p];
      end else begin
        held_valid[p] = 0;
      end
      if (held_valid[p] && flush_covers(held[p].ftq)) held_valid[p] = 0;
      staged_valid[p] = arrive[p] && !(flush_all || (fetch_flush.valid && fetch_flush.all));
      staged[p] = lk[p];
    end
  endtask

  // Page table of the tags: the entry of each page number, context and
  // global bit, the entry of the last granted compare and the pointer
  typedef struct {
    bit           valid;
    uc_page_num_t num;
    uc_ctx_t      c;
    bit           global_page;
  } page_entry_t;

  page_entry_t pages         [UcPages];
  int          page_next      = 0;
  int          commit_page    = 0;
  int          pages_replaced = 0;

  function automatic void reset_pages();
    foreach (pages[i]) pages[i].valid = 0;
  endfunction

  // A granted compare takes the entry of its page, else the first free one,
  // else the one at the pointer unless the last granted compare took it.
  // The windows of a replaced entry are no longer found by a lookup, but
  // their records still deliver, so they become uncertain. A clear of the
  // same cycle frees every entry instead.
  task automatic model_page_grant(bit clear);
    int           found = -1;
    int           victim;
    uc_page_num_t num = uc_page_num(fb.window);
    for (int i = 0; i < UcPages; i++) begin
      if (pages[i].valid && pages[i].num == num && pages[i].c.priv == fb.c.priv &&
          pages[i].c.mode == fb.c.mode && pages[i].global_page == fb.global_page &&
          (fb.global_page || pages[i].c.asid == fb.c.asid)) begin
        found = i;
      end
    end
    if (found >= 0) begin
      commit_page = found;
    end else begin
      victim = (page_next == commit_page) ? (page_next + 1) % UcPages : page_next;
      for (int i = UcPages - 1; i >= 0; i--) begin
        if (!pages[i].valid) victim = i;
      end
      if (!clear) begin
        if (pages[victim].valid) begin
          pages_replaced++;
          page_next = (victim + 1) % UcPages;
          foreach (cache[i]) begin
            if (cache[i].page == victim) cache[i].certain = 0;
          end
        end
        pages[victim] = '{valid: 1, num: num, c: fb.c, global_page: fb.global_page};
      end
      commit_page = victim;
    end
    fb.page = commit_page;
  endtask

  task automatic model_cycle();
    bit      clear;
    bit      fill_take;
    bit      fill_dropped;
    bit      commit_now;
    bit      commit_evicts;
    bit      commit_writes;
    bit      commit_unsure;
    int      cover_idx;
    uc_ctx_t c;
    int      valid_count;
    int      occupancy;
    c = this_ctx();
    // A first chunk is not taken while a complete entry waits
    fill_dropped = fb_waiting && fill_valid && fill.first;
    if (fill_dropped) fills_dropped++;
    clear = ic_flush_all || fence_i || sfence_valid || ((fuse_off_of(cfg) & ~last_fuse_off) != '0);
    last_fuse_off = fuse_off_of(cfg);
    if (c != last_ctx) ctx_epoch++;
    last_ctx = c;

    // Ways taken in the set of a first chunk, as the victim choice sees them.
    // Ways left by partly evicted windows and by commits that a copy may
    // have covered are not in the model, so the count also takes the
    // design's valid bits, which only widens the set of uncertain windows.
    occupancy = 0;
    if (fill_valid && fill.first) begin
      int taken_ways;
      foreach (cache[i]) begin
        if (set_of(cache[i].window) == set_of(fill.window)) occupancy += parts_of(cache[i]);
      end
      if (fb_pending && set_of(fb.window) == set_of(fill.window)) occupancy += parts_of(fb);
      taken_ways = $countones(u_dut.u_tags.valid_q[set_of(fill.window)]);
      if (fb_pending && set_of(fb.window) == set_of(fill.window)) taken_ways += parts_of(fb);
      if (taken_ways > occupancy) occupancy = taken_ways;
    end
    commit_now = fb_pending && !clear && !(evict_valid && refs_match(fb, evict));
    cover_idx = commit_now ? find_cover(fb) : -1;
    commit_writes = commit_now && (cover_idx < 0);
    commit_unsure = commit_now && (cover_idx >= 0) && !cache[cover_idx].certain;
    // A covering copy that may have been evicted covers only while it is
    // there, and the victim choice that decides it belongs to the design
    if (commit_unsure && u_dut.commit_write) begin
      commit_writes = 1;
      commit_unsure = 0;
    end
    commit_evicts = (commit_writes || commit_unsure) && (fb.occupancy + parts_of(fb) > UcWays);

    // Lookup responses of the previous cycle
    for (int p = 0; p < UcLookupPorts; p++) begin
      if (lk_expect_valid[p]) begin
        if (!lk_resp_valid[p]) fail($sformatf("lookup port %0d gave no response", p));
        else begin
          checks++;
          if (lk_resp[p].hit) hits_seen++;
          if (lk_expect[p].known && lk_resp[p].hit != lk_expect[p].hit) begin
            fail($sformatf("lookup port %0d hit %0d, model %0d", p, lk_resp[p].hit, lk_expect[p].hit
                 ));
          end
          if (!lk_expect[p].known && lk_resp[p].hit && lk_expect[p].uid == 0) begin
            fail($sformatf("lookup port %0d hit a window the model does not hold", p));
          end
          if (lk_expect[p].known && lk_resp[p].hit && (lk_resp[p].carried != lk_expect[p].carried)) begin
            fail($sformatf("lookup port %0d carried %0d, model %0d", p, lk_resp[p].carried,
                           lk_expect[p].carried));
          end
          if (lk_resp[p].hit && lk_expect[p].known && lk_expect[p].uid != 0 &&
              lk_expect[p].parts != 0 &&
              int'(lk_resp[p].last_part) + 1 != lk_expect[p].parts) begin
            fail($sformatf(
                 "lookup port %0d way count %0d, model %0d",
                 p,
                 lk_resp[p].last_part + 1,
                 lk_expect[p].parts
                 ));
          end
          lk_last[p] = lk_saved[p];
        end
      end else if (lk_resp_valid[p]) begin
        fail($sformatf("lookup port %0d responded without a request", p));
      end
      lk_expect_valid[p] = 0;
    end

    // Delivery beat, then the flushes of this cycle
    if (dlv_valid && dlv_ready) check_beat();
    for (int i = expect_q.size() - 1; i >= 0; i--) begin
      if (flush_covers(expect_q[i].ftq)) expect_q.delete(i);
    end
    // The failed entry lies between poison_ftq and poison_last, so a flush
    // that covers the last candidate may have opened the unit
    if (poisoned && flush_covers(poison_last)) poisoned = 0;

    // Tag bank service of this cycle, then the lookups that read, against
    // the tags of this cycle after its broadcast
    serve_banks(c);
    for (int p = 0; p < UcLookupPorts; p++) begin
      uc_lookup_t lk_p;
      lk_p = look[p];
      if (look_valid[p] && look_served[p] &&
          !(held_valid[p] && (held_replaced[p] || flush_covers(lk_p.ftq)))) begin
        int idx;
        if (held_valid[p]) held_reads++;
        lk_expect_valid[p] = 1;
        lk_saved[p] = lk_p;
        lk_expect[p] = '{known: 1, hit: 0, carried: 0, uid: 0, parts: 0};
        idx = find_record(lk_p.window, int'(lk_p.start), c, 0);

        // A lookup at a window start also finds the carried-in version of
        // the window when no version starts at the window start
        if (lk_p.start == '0) begin
          int carried_idx;
          carried_idx = find_record(lk_p.window, -1, c, 0);
          if (carried_idx >= 0 && idx < 0) begin
            idx = carried_idx;
          end
        end
        if (idx >= 0 && !clear && !(evict_valid && refs_match(cache[idx], evict))) begin
          record_t r = cache[idx];
          bit ok;
          ok = !cfg.uop_cache_off && !ctx.single_step && int'(lk_p.end_parcel) <= r.end_parcel;
          lk_expect[p].uid = r.uid;
          lk_expect[p].parts = parts_of(r);
          lk_expect[p].hit = ok;
          lk_expect[p].carried = (r.start == -1);
          // An uncertain window may have lost ways, and a lookup at its start
          // then finds the carried-in version
          if (!r.certain) begin
            lk_expect[p].known = 0;
            if (lk_p.start == '0 && find_record(lk_p.window, -1, c, 0) >= 0) begin
              lk_expect[p].uid = cache[find_record(lk_p.window, -1, c, 0)].uid;
            end
          end
          // A commit into the set in the lookup cycle may fail the record
          if (fb_pending && set_of(fb.window) == set_of(r.window)) begin
            lk_expect[p].known = 0;
          end
        end
        // The ways of a commit of the cycle are left out, so a lookup at a
        // window start may then find the carried-in version
        if (lk_p.start == '0 && fb_pending && set_of(fb.window) == set_of(lk_p.window)) begin
          lk_expect[p].known = 0;
          if (lk_expect[p].uid == 0) begin
            int carried_idx = find_record(lk_p.window, -1, c, 0);
            if (carried_idx >= 0) lk_expect[p].uid = cache[carried_idx].uid;
          end
        end
        rec_uid[lk_p.ftq.idx] = (lk_expect[p].hit || !lk_expect[p].known) ? lk_expect[p].uid : 0;
        rec_either[lk_p.ftq.idx] = !lk_expect[p].known;
        rec_epoch[lk_p.ftq.idx] = ctx_epoch;
      end else if (new_lookup[p] && held_valid[p] && !look_served[p] && !held_replaced[p] &&
                   !flush_covers(held[p].ftq)) begin
        // A staged lookup that meets its port's held lookup losing again
        // answers a miss
        refused_lookups++;
        lk_expect_valid[p] = 1;
        lk_saved[p] = staged[p];
        lk_expect[p] = '{known: 1, hit: 0, carried: 0, uid: 0, parts: 0};
        rec_uid[staged[p].ftq.idx] = 0;
        rec_either[staged[p].ftq.idx] = 0;
        rec_epoch[staged[p].ftq.idx] = ctx_epoch;
      end
    end
    update_held();

    // Failure of the previous cycle's requests, pulsed one cycle later. The
    // unit stays blocked unless a flush of this cycle covers the failure.
    last_failed = 0;
    if (miss_event != miss_expected && !miss_either) begin
      fail($sformatf("miss event %0d, model %0d", miss_event, miss_expected));
    end
    if (miss_event) begin
      last_failed = 1;
      flush_from  = miss_either_ftq;
      failed_cycle[cycle - 1] = 1;
      if (!miss_expected && miss_either && !flush_all && !fetch_flush.valid) begin
        poisoned = 1;
        poison_ftq = miss_either_ftq;
        poison_last = miss_either_last;
      end
    end
    miss_expected = 0;
    miss_either   = 0;

    // Delivery requests: the take count, then each taken request's check.
    // The first failure drops the younger requests of the cycle.
    valid_count   = 0;
    for (int p = 0; p < UcReqPorts; p++) if (req_valid[p]) valid_count++;
    last_take = int'(req_take);
    if (last_take > valid_count) fail("more requests taken than offered");
    if ((flush_all || fetch_flush.valid || poisoned) && last_take != 0) begin
      fail("request taken during a flush or after a failed check");
    end
    for (int p = 0; p < last_take && p < valid_count && !miss_expected; p++) begin
      int      idx;
      bit      must_fail;
      bit      either;
      int      end_parcel;
      bit      taken;
      bit      mask_fail;
      record_t r;
      checks++;
      taken_total++;
      mask_fail = 0;
      either = 0;
      if (req[p].now) begin
        idx = find_record(req[p].window, int'(req[p].start), c, 0);
        // A request with now whose lookup lost its bank to an older one
        if (!now_served[p]) idx = -1;
      end else begin
        idx = (rec_uid[req[p].ftq.idx] == 0) ? -1 : find_uid(rec_uid[req[p].ftq.idx]);
        if (idx >= 0 && cache[idx].start != int'(req[p].start)) idx = -1;
        if (rec_epoch[req[p].ftq.idx] != ctx_epoch) idx = -1;
        if (rec_either[req[p].ftq.idx]) begin
          either = 1;
          if (idx < 0 && rec_epoch[req[p].ftq.idx] == ctx_epoch) begin
            idx = find_record(req[p].window, int'(req[p].start), c, 0);
          end
        end
      end
      must_fail = cfg.uop_cache_off || ctx.single_step || idx < 0 || clear;
      if (idx >= 0) begin
        r = cache[idx];
        effective_end(r, req[p], end_parcel, taken);
        if (evict_valid && refs_match(r, evict)) must_fail = 1;
        if (end_parcel > r.end_parcel) must_fail = 1;
        else if (!range_ok(r, end_parcel, taken)) mask_fail = 1;
        if (fb_pending && same_identity(r, fb.window, fb.start, fb.c, fb.global_page) &&
            commit_writes) begin
          must_fail = 1;
        end
        if (fb_pending && same_identity(r, fb.window, fb.start, fb.c, fb.global_page) &&
            commit_unsure) begin
          either = 1;
        end
        if (!r.certain) either = 1;
        if (fb_pending && fb.occupancy + parts_of(
                fb
            ) > UcWays && set_of(
                r.window
            ) == set_of(
                fb.window
            )) begin
          either = 1;
        end
      end
      if ((must_fail || either) && !miss_either) begin
        miss_either_ftq = req[p].ftq;
      end
      if (either) miss_either_last = req[p].ftq;
      if (must_fail) begin
        expect_t e;
        e.ftq = req[p].ftq;
        e.hit = 0;
        e.either = 0;
        e.cyc = cycle;
        e.uops = {};
        e.rec = '0;
        e.rec.ftq = req[p].ftq;
        expect_q.push_back(e);
        miss_expected = 1;
        poisoned = 1;
        poison_ftq = miss_either ? miss_either_ftq : req[p].ftq;
        poison_last = req[p].ftq;
        miss_either_ftq = poison_ftq;
      end else begin
        expect_t e = expect_of(r, req[p]);
        e.either = either;
        e.cyc = cycle;
        // A failed mask check keeps the uops behind a failed record
        if (mask_fail) begin
          e.hit = 0;
          e.rec = '0;
          e.rec.ftq = req[p].ftq;
        end
        if (either) miss_either = 1;
        if (int'(req[p].end_parcel) != r.end_parcel) shortened_seen++;
        expect_q.push_back(e);
      end
    end
    if (miss_expected) miss_either = 0;

    // Commit of the entry completed in the previous cycle. A copy that
    // covers the entry is kept, because a window holds the same uops up to
    // the shorter end, and an uncertain one stays uncertain.
    if (fb_pending) begin
      fb_pending = 0;
      if (commit_now && !commit_writes) begin
        commits_seen++;
        if (commit_evicts) begin
          foreach (cache[i]) begin
            if (set_of(cache[i].window) == set_of(fb.window)) cache[i].certain = 0;
          end
        end
      end else if (commit_now) begin
        for (int i = cache.size() - 1; i >= 0; i--) begin
          if (same_identity(cache[i], fb.window, fb.start, fb.c, fb.global_page)) cache.delete(i);
        end
        if (commit_evicts) begin
          foreach (cache[i]) begin
            if (set_of(cache[i].window) == set_of(fb.window)) cache[i].certain = 0;
          end
        end
        fb.uid = next_uid++;
        fb.certain = 1;
        cache.push_back(fb);
        commits_seen++;
      end
    end

    // Broadcast and clears, which also cancel a commit that waits
    if (clear) begin
      cache.delete();
      reset_pages();
      fb_active = 0;
      fb_waiting = 0;
    end else if (evict_valid) begin
      for (int i = cache.size() - 1; i >= 0; i--) begin
        if (refs_match(cache[i], evict)) cache.delete(i);
      end
      if (fb_active && refs_match(fb, evict)) fb_active = 0;
      if (fb_waiting && refs_match(fb, evict)) fb_waiting = 0;
    end
    if (fb_waiting && compare_granted) begin
      fb_waiting = 0;
      fb_pending = 1;
    end

    // Fill chunk. The victims are picked at the first chunk, so the ways
    // free in that cycle decide whether the commit can evict.
    fill_take = 0;
    if (fill_valid && fill_dropped) begin
      fb_active = 0;
    end else if (fill_valid) begin
      if (fill.first) begin
        fb_active = 1;
        fb = empty_record();
        fb.window = fill.window;
        fb.start = int'(fill.start);
        fb.c = fill.ctx;
        fb.global_page = fill.global_page;
        fb.entry_vtype = fill.entry_vstate.vtype;
        fb.ic = fill.ic;
        fb.carried = fill.carried;
        fb.carried_ic = fill.carried_ic;
        fb.uops = {};
        fb.occupancy = occupancy;
        fb_ftq = fill.ftq;
        fb_entry_unknown = fill.entry_vstate.unknown;
        fill_take = 1;
        if (!fill.ic_valid) fb_active = 0;
      end else if (fb_active && fill.ftq == fb_ftq) begin
        fill_take = 1;
      end else begin
        fb_active = 0;
      end
      if (fill_take && fb_active) begin
        if (fill.fault || cfg.uop_cache_off || clear) fb_active = 0;
        if (evict_valid && refs_match(fb, evict)) fb_active = 0;
        for (int s = 0; s < int'(fill.count); s++) begin
          if (fill.rom[s] || fill.vec_returned[s] || fill.uops[s].cls == CLS_FAULT) fb_active = 0;
          if (fused_off(fill.uops[s], cfg)) fb_active = 0;
          if (is_vector(fill.uops[s])) fb.vec = 1;
          fb.uops.push_back(fill.uops[s]);
        end
        if (fb.uops.size() > UcFillUops) fb_active = 0;
        if (fb_active && fill.last) begin
          fb.end_parcel = int'(fill.end_parcel);
          fb.carry_out  = fill.carry_out;
          fb.exit_vtype = fb.vec ? fill.exit_vstate.vtype : fb.entry_vtype;
          if (fb.vec && (fill.exit_vstate.unknown || fb_entry_unknown)) fb_active = 0;
          if (fb_active && compare_granted) fb_pending = 1;
          else if (fb_active) fb_waiting = 1;
          fb_active = 0;
        end
      end
    end

    // Page entry of a granted compare, after the chunk of a one-chunk entry
    if (compare_asked && compare_granted) model_page_grant(clear);
  endtask

  // --------------------------------------------------------------------------
  // Entry generator
  // --------------------------------------------------------------------------

  window_addr_t pool_window     [WindowPool];
  ic_ref_t      pool_ref        [   RefPool];
  int           ftq_counter = 0;

  function automatic uop_t random_uop(int offset, bit len32);
    uop_t u;
    u = '0;
    u.cls = CLS_ALU;
    u.op = OpWidth'($urandom_range(0, 19));
    u.imm = $urandom;
    u.dst = reg_t'($urandom);
    u.src[0] = reg_t'($urandom);
    u.offset = offset_t'(offset);
    u.len32 = len32;
    u.crack_cnt = 1;
    u.last = 1;
    return u;
  endfunction

  // One entry: instructions from start to an end, returned as uops
  typedef struct {
    window_addr_t window;
    int           start;
    int           end_parcel;
    bit           taken;
    bit           carry_out;
    bit           vec;
    vtype_t       entry_vtype;
    vtype_t       exit_vtype;
    uop_t         uops[$];
  } entry_t;

  function automatic entry_t empty_entry();
    entry_t e;
    e.window = '0;
    e.start = 0;
    e.end_parcel = 0;
    e.taken = 0;
    e.carry_out = 0;
    e.vec = 0;
    e.entry_vtype = '0;
    e.exit_vtype = '0;
    e.uops = {};
    return e;
  endfunction

  function automatic entry_t make_entry(window_addr_t w, int start, int max_end, int vec_mode,
                                        int cf_mode);
    entry_t e;
    int     p;
    vtype_t v;
    e.window = w;
    e.start = start;
    e.vec = 0;
    e.carry_out = 0;
    e.taken = 0;
    v = vtype_t'($urandom_range(0, 255)) & 9'h0FF;
    v.vill = 0;
    v.vsew = 3'($urandom_range(0, 3));
    v.vlmul = 3'($urandom_range(0, 3));
    e.entry_vtype = v;
    p = start;
    if (start < 0) begin
      uop_t u = random_uop(-1, 1);
      e.uops.push_back(u);
      p = 1;
    end
    while (p <= max_end) begin
      bit len32 = 1'($urandom_range(0, 1));
      int n = 1;
      int kind = $urandom_range(0, 99);
      if (p == Parcels - 1 && len32) begin
        e.carry_out  = 1;
        e.end_parcel = Parcels - 1;
        break;
      end
      if (p + int'(len32) > max_end) len32 = 0;
      if (vec_mode > 0 && kind < 15) n = $urandom_range(1, 3);
      for (int k = 0; k < n; k++) begin
        uop_t u = random_uop(p, len32);
        if (vec_mode > 0 && kind < 8) begin
          u.cls = CLS_VSET;
          u.op = OP_VSETVLI;
          u.imm = {21'b0, 3'b000, 8'($urandom_range(0, 255))};
          e.vec = 1;
          n = 1;
        end else if (vec_mode > 0 && kind < 15) begin
          u.cls = CLS_VALU;
          u.crack_idx = 5'(k);
          u.crack_cnt = 5'(n);
          u.last = (k == n - 1);
          e.vec = 1;
        end else if (cf_mode > 0 && kind >= 80 && kind < 92) begin
          u.cls = CLS_BRANCH;
          u.cf  = CF_BRANCH;
        end else if (cf_mode > 1 && kind >= 92 && kind < 95) begin
          u.cls = CLS_JUMP;
          u.op  = OP_JAL;
          u.cf  = CF_JUMP;
        end else if (kind >= 95 && kind < 97) begin
          u.fuse = FUSE_LUI_ADDI;
          u.offset2 = offset_t'(p + int'(len32) + 1 <= Parcels - 1 ? p + int'(len32) + 1 : p);
          u.len32_2 = 0;
        end
        e.uops.push_back(u);
        if (e.uops[e.uops.size()-1].cls == CLS_JUMP) break;
      end
      p = inst_last(e.uops[e.uops.size()-1]) + 1;
      if (e.uops[e.uops.size()-1].cf != CF_NONE && $urandom_range(0, 1)) begin
        e.taken = 1;
        break;
      end
      if (e.uops[e.uops.size()-1].cls == CLS_JUMP) begin
        e.taken = 1;
        break;
      end
    end
    if (!e.carry_out) begin
      e.end_parcel = (e.uops.size() == 0) ? max_end : inst_last(e.uops[e.uops.size()-1]);
    end
    e.exit_vtype = e.entry_vtype;
    foreach (e.uops[i]) begin
      if (e.uops[i].cls == CLS_VSET) e.exit_vtype = vset_result(e.uops[i]);
    end
    return e;
  endfunction

  // Reference of a way of the line that holds a window
  function automatic ic_ref_t ref_of(window_addr_t w, ic_ref_t r);
    return '{set: uc_line_set(w), way: r.way};
  endfunction

  // Queue the chunks of one entry for the fill port
  task automatic queue_fill(entry_t e, ic_ref_t own, bit carried, ic_ref_t carried_ref, int flags);
    ftq_ptr_t f = ftq_ptr_t'(ftq_counter++);
    int       i = 0;
    bit       first = 1;
    do begin
      uc_fill_t c = '0;
      int n = $urandom_range(1, 8);
      if (e.uops.size() - i < n) n = e.uops.size() - i;
      c.ftq   = f;
      c.first = first;
      c.count = uc_count_t'(n);
      for (int s = 0; s < n; s++) c.uops[s] = e.uops[i+s];
      i += n;
      c.last = (i >= e.uops.size());
      c.window = e.window;
      c.start = offset_t'(e.start);
      c.ctx = this_ctx();
      c.ic_valid = (flags != 4);
      c.ic = ref_of(e.window, own);
      c.carried = carried;
      c.carried_ic = carried ? '{set: uc_carried_set(e.window), way: carried_ref.way} : '0;
      c.entry_vstate = '{unknown: 0, tag: '0, vtype: e.entry_vtype};
      c.end_parcel = parcel_t'(e.end_parcel);
      c.carry_out = e.carry_out;
      c.exit_vstate = '{unknown: 0, tag: '0, vtype: e.exit_vtype};
      if (flags == 1 && n > 0) c.rom[0] = 1;
      if (flags == 2) c.fault = 1;
      if (flags == 3 && n > 0) c.vec_returned[0] = 1;
      fill_q.push_back(c);
      fill_gap_q.push_back($urandom_range(0, 3) == 0);
      first = 0;
    end while (i < e.uops.size());
  endtask

  function automatic uc_lookup_t lookup_of(entry_t e, ftq_ptr_t f, int end_parcel, bit taken);
    uc_lookup_t l;
    l.ftq = f;
    l.window = e.window;
    l.start = offset_t'(e.start);
    l.end_parcel = parcel_t'(end_parcel);
    l.taken = taken;
    return l;
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------

  // Per-cycle requests set by the scenarios before the falling edge
  bit         want_evict;
  ic_ref_t    want_evict_ref;
  bit         want_fence;
  bit         want_sfence;
  bit         want_flush;
  bit         want_fetch_flush;
  ftq_ptr_t   want_fetch_from;
  uc_lookup_t want_lk             [$];
  ftq_ptr_t   last_req_ftq = '0;
  int         ready_percent = 100;
  bit         auto_flush = 1;

  // Configuration and context change only at the falling edge
  cfg_t       cfg_next;
  context_t   ctx_next;

  function automatic ftq_ptr_t next_ftq();
    return ftq_ptr_t'(ftq_counter++);
  endfunction

  function automatic uc_req_t request_of(entry_t e, int end_parcel, bit taken, bit end_final);
    uc_req_t q;
    q.ftq = next_ftq();
    q.window = e.window;
    q.start = offset_t'(e.start);
    q.end_parcel = parcel_t'(end_parcel);
    q.end_final = end_final;
    q.taken = taken;
    q.now = 1;
    return q;
  endfunction

  task automatic drive_cycle();
    @(negedge clk);
    cfg = cfg_next;
    ctx = ctx_next;
    fill_valid = 0;
    fill = '0;
    if (fill_q.size() > 0) begin
      if (fill_gap_q[0]) fill_gap_q[0] = 0;
      else begin
        fill_valid = 1;
        fill = fill_q.pop_front();
        void'(fill_gap_q.pop_front());
      end
    end
    lk_valid = '0;
    for (int p = 0; p < UcLookupPorts; p++) begin
      lk[p] = '0;
    end

    // A failed check is answered by a flush from the failed entry, as the
    // consumer does when it sends the entry to the legacy path
    if (flush_delay == 0) begin
      if (flush_whole) want_flush = 1;
      else begin
        want_fetch_flush = 1;
        want_fetch_from  = flush_from;
      end
    end
    if (flush_delay >= 0) flush_delay--;

    evict_valid = want_evict;
    evict = want_evict_ref;
    fence_i = want_fence;
    ic_flush_all = want_fence;
    sfence_valid = want_sfence;
    flush_all = want_flush;
    fetch_flush = '0;
    fetch_flush.valid = want_fetch_flush;
    fetch_flush.from = want_fetch_from;
    fetch_flush.all = 0;
    want_evict = 0;
    want_fence = 0;
    want_sfence = 0;
    want_flush = 0;
    want_fetch_flush = 0;

    // The requests covered by a flush go to the legacy path
    for (int i = req_q.size() - 1; i >= 0; i--) begin
      if (flush_covers(req_q[i].ftq)) req_q.delete(i);
    end
    req_valid = '0;
    for (int p = 0; p < UcReqPorts; p++) begin
      req[p] = '0;
      if (p < req_q.size()) begin
        req_valid[p] = 1;
        req[p] = req_q[p];
      end
    end
    // A request without a record is looked up on the port of its index in
    // its own cycle
    for (int p = 0; p < UcLookupPorts; p++) begin
      if (p < UcReqPorts && req_valid[p] && req[p].now) begin
        lk_valid[p] = 1;
        lk[p] = '{
            ftq: req[p].ftq,
            window: req[p].window,
            start: req[p].start,
            end_parcel: req[p].end_parcel,
            taken: 1'b0
        };
      end else if (want_lk.size() > 0) begin
        lk_valid[p] = 1;
        lk[p] = want_lk.pop_front();
      end
    end
    dlv_ready = ($urandom_range(1, 100) <= ready_percent);
    #4;
    if (rst_n) model_cycle();
    repeat (last_take) begin
      last_req_ftq = req_q[0].ftq;
      void'(req_q.pop_front());
    end
    if (last_failed) begin
      req_q.delete();
      if (auto_flush) begin
        flush_delay = $urandom_range(0, 3);
        flush_whole = ($urandom_range(0, 4) == 0);
      end
    end
    cycle++;
  endtask

  task automatic idle(int n);
    repeat (n) drive_cycle();
  endtask

  task automatic drain();
    int guard = 0;
    while ((fill_q.size() > 0 || req_q.size() > 0 || expect_q.size() > 0 || fb_pending ||
            fb_waiting ||
            flush_delay >= 0) && guard < DrainLimit) begin
      drive_cycle();
      guard++;
    end
    if (guard >= DrainLimit) begin
      fail($sformatf(
           "drain stuck: %0d requests, %0d expected entries, poisoned %0d",
           req_q.size(),
           expect_q.size(),
           poisoned
           ));
      req_q.delete();
      expect_q.delete();
    end
    idle(3);
  endtask

  // Present requests in the next cycle only and report what was taken
  // Present requests in the next cycle only and report what was taken, and
  // whether a check failed from the miss pulse one cycle later
  task automatic request_now(uc_req_t qs[$], output int took, output bit failed);
    req_q = qs;
    drive_cycle();
    took = last_take;
    req_q.delete();
    drive_cycle();
    failed = miss_event;
  endtask

  // Look up an entry and request it on a hit
  task automatic lookup_and_deliver(entry_t e, int end_parcel, bit taken, output bit hit);
    ftq_ptr_t f = next_ftq();
    want_lk.push_back(lookup_of(e, f, end_parcel, taken));
    idle(3);
    hit = lk_resp_valid[0] && lk_resp[0].hit;
    if (hit) begin
      uc_req_t q = request_of(e, end_parcel, taken, 1);
      q.ftq = f;
      q.now = 0;
      req_q.push_back(q);
    end
  endtask

  // Request without a lookup, and report the check
  task automatic deliver_now(entry_t e, int end_parcel, bit taken, bit end_final, output bit hit);
    uc_req_t qs     [$];
    int      took;
    bit      failed;
    qs.push_back(request_of(e, end_parcel, taken, end_final));
    request_now(qs, took, failed);
    hit = (took == 1) && !failed;
    if (took != 1) fail("single request not taken");
  endtask

  task automatic reset_dut();
    rst_n = 0;
    lk_valid = '0;
    req_valid = '0;
    fill_valid = 0;
    evict_valid = 0;
    fence_i = 0;
    ic_flush_all = 0;
    sfence_valid = 0;
    flush_all = 0;
    fetch_flush = '0;
    dlv_ready = 1;
    fill_q.delete();
    fill_gap_q.delete();
    req_q.delete();
    want_lk.delete();
    expect_q.delete();
    cache.delete();
    reset_pages();
    page_next = 0;
    commit_page = 0;
    fb_active = 0;
    fb_pending = 0;
    fb_waiting = 0;
    compare_wait = 0;
    for (int p = 0; p < UcLookupPorts; p++) begin
      held_valid[p] = 0;
      held_late[p] = 0;
      staged_valid[p] = 0;
    end
    poisoned = 0;
    miss_expected = 0;
    miss_either = 0;
    flush_delay = -1;
    last_take = 0;
    last_failed = 0;
    for (int p = 0; p < UcLookupPorts; p++) lk_expect_valid[p] = 0;
    last_fuse_off = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  entry_t ent;
  entry_t ent2;
  bit     hit;

  // Entry of n plain uops from parcel start, one 16-bit instruction each,
  // ending with a taken branch when taken is set
  function automatic entry_t plain_entry(window_addr_t w, int start, int n, bit taken);
    entry_t e = empty_entry();
    e.window = w;
    e.start  = start;
    for (int i = 0; i < n; i++) begin
      uop_t u = random_uop(start + i, 0);
      if (taken && i == n - 1) begin
        u.cls = CLS_BRANCH;
        u.cf  = CF_BRANCH;
      end
      e.uops.push_back(u);
    end
    e.end_parcel = start + n - 1;
    e.taken = taken;
    return e;
  endfunction

  // Entry whose uops are fused pairs, so that it holds fewer uops than
  // instructions
  function automatic entry_t fused_entry(window_addr_t w, int start, int pairs, int singles,
                                         bit taken);
    entry_t e = empty_entry();
    int     p = start;
    e.window = w;
    e.start  = start;
    for (int i = 0; i < pairs; i++) begin
      uop_t u = random_uop(p, 0);
      u.fuse = FUSE_LUI_ADDI;
      u.offset2 = offset_t'(p + 1);
      u.len32_2 = 0;
      e.uops.push_back(u);
      p += 2;
    end
    for (int i = 0; i < singles; i++) begin
      uop_t u = random_uop(p, 0);
      if (taken && i == singles - 1) begin
        u.cls = CLS_BRANCH;
        u.cf  = CF_BRANCH;
      end
      e.uops.push_back(u);
      p++;
    end
    e.end_parcel = p - 1;
    e.taken = taken;
    return e;
  endfunction

  task automatic case_cold_loop();
    entry_t a;
    entry_t b;
    int hits_before;
    a = make_entry(pool_window[0], 0, 15, 0, 1);
    b = make_entry(pool_window[1], 0, 15, 0, 1);
    // both entries filled twice before either is looked up again
    queue_fill(a, pool_ref[0], 0, '0, 0);
    queue_fill(b, pool_ref[1], 0, '0, 0);
    queue_fill(a, pool_ref[0], 0, '0, 0);
    queue_fill(b, pool_ref[1], 0, '0, 0);
    drain();
    hits_before = delivered_hits;
    for (int it = 0; it < 3; it++) begin
      lookup_and_deliver(a, a.end_parcel, a.taken, hit);
      if (!hit) fail("cold loop: window a misses after its fills");
      lookup_and_deliver(b, b.end_parcel, b.taken, hit);
      if (!hit) fail("cold loop: window b misses after its fills");
    end
    drain();
    if (delivered_hits - hits_before != 6)
      fail("cold loop: each window not delivered once per pass");
  endtask

  task automatic case_two_ends();
    entry_t shorter;
    ent = make_entry(pool_window[2], 0, 15, 0, 0);
    shorter = ent;
    // the same window cut after its second instruction
    while (shorter.uops.size() > 0 && inst_last(
        shorter.uops[shorter.uops.size()-1]
    ) > inst_last(
        ent.uops[0]
    ) + 2) begin
      void'(shorter.uops.pop_back());
    end
    shorter.end_parcel = inst_last(shorter.uops[shorter.uops.size()-1]);
    shorter.carry_out  = 0;
    queue_fill(shorter, pool_ref[2], 0, '0, 0);
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    drain();
    lookup_and_deliver(ent, ent.end_parcel, 0, hit);
    if (!hit) fail("two ends: full window misses");
    lookup_and_deliver(ent, shorter.end_parcel, 0, hit);
    if (!hit) fail("two ends: shortened window misses");
    drain();
  endtask

  // Broadcasts of other lines from lookup to check leave the hit, and a
  // broadcast of the window's own line in its check cycle fails the check
  task automatic case_broadcast_check_cycle();
    ftq_ptr_t f;
    ent = make_entry(pool_window[3], 0, 15, 0, 0);
    queue_fill(ent, pool_ref[3], 0, '0, 0);
    drain();
    f = next_ftq();
    want_lk.push_back(lookup_of(ent, f, ent.end_parcel, ent.taken));
    want_evict = 1;
    want_evict_ref = pool_ref[4];
    drive_cycle();
    want_evict = 1;
    want_evict_ref = pool_ref[5];
    drive_cycle();
    want_evict = 1;
    want_evict_ref = pool_ref[4];
    drive_cycle();
    if (!(lk_resp_valid[0] && lk_resp[0].hit)) fail("broadcast case: lookup missed");
    want_evict = 1;
    want_evict_ref = pool_ref[0];
    deliver_now(ent, ent.end_parcel, ent.taken, 1, hit);
    if (!hit) fail("broadcast case: a broadcast of another line failed the check");
    drain();
    want_evict = 1;
    want_evict_ref = ref_of(ent.window, pool_ref[3]);
    deliver_now(ent, ent.end_parcel, ent.taken, 1, hit);
    if (hit) fail("broadcast case: a broadcast in the check cycle left the hit");
    drain();
    lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
    if (hit) fail("broadcast case: window hits after its line was broadcast");
    drain();
  endtask

  task automatic case_twelve_uops();
    int hits_before = delivered_hits;
    ent = plain_entry(pool_window[4], 0, 12, 0);
    // four of the uops are cracked from the first instruction
    for (int i = 0; i < 4; i++) ent.uops[i].offset = '0;
    queue_fill(ent, pool_ref[0], 0, '0, 0);
    drain();
    lookup_and_deliver(ent, ent.end_parcel, 0, hit);
    if (!hit) fail("12 uops: window misses");
    else if (lk_resp[0].last_part != 1) fail("12 uops: not two ways");
    else if (lk_resp[0].ways[0] == lk_resp[0].ways[1]) fail("12 uops: ways share a bank");
    drain();
    if (delivered_hits - hits_before != 1) fail("12 uops: not delivered");
  endtask

  task automatic case_shortened_vset();
    // branch, then vsetvli: the cut at the branch keeps the entry vtype
    uop_t u;
    ent = empty_entry();
    ent.window = pool_window[5];
    ent.start = 0;
    ent.entry_vtype = '{vill: 0, vma: 0, vta: 0, vsew: 3'd2, vlmul: 3'd2};
    u = random_uop(0, 1);
    u.cls = CLS_BRANCH;
    u.cf = CF_BRANCH;
    ent.uops.push_back(u);
    u = random_uop(2, 1);
    u.cls = CLS_VSET;
    u.op = OP_VSETVLI;
    u.imm = 32'h0000_0010;
    ent.uops.push_back(u);
    u = random_uop(4, 1);
    u.cls = CLS_VALU;
    ent.uops.push_back(u);
    u = random_uop(6, 0);
    ent.uops.push_back(u);
    u = random_uop(7, 1);
    ent.uops.push_back(u);
    u = random_uop(9, 1);
    ent.uops.push_back(u);
    u = random_uop(11, 1);
    ent.uops.push_back(u);
    u = random_uop(13, 0);
    ent.uops.push_back(u);
    ent.end_parcel = 15;
    ent.carry_out = 1;
    ent.vec = 1;
    ent.exit_vtype = vset_result(ent.uops[1]);
    queue_fill(ent, pool_ref[1], 0, '0, 0);
    drain();
    lookup_and_deliver(ent, 1, 1, hit);
    if (!hit) fail("shortened hit: cut at the branch misses");
    lookup_and_deliver(ent, 3, 0, hit);
    if (!hit) fail("shortened hit: cut after the vsetvli misses");
    lookup_and_deliver(ent, 15, 0, hit);
    if (!hit) fail("shortened hit: full window misses");
    deliver_now(ent, 8, 0, 0, hit);
    if (!hit) fail("shortened hit: an end that is not final misses");
    drain();
  endtask

  // A redirect to the last parcel asks for the window and for the carried-in
  // next window in its first cycle, with no lookup, and both arrive two
  // cycles later in one beat.
  task automatic case_redirect_straddle();
    entry_t  next;
    uc_req_t qs          [$];
    int      took;
    bit      failed;
    int      wait_cycles;
    ent = empty_entry();
    ent.window = pool_window[6];
    ent.start = 15;
    ent.end_parcel = 15;
    ent.carry_out = 1;
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    next = make_entry(pool_window[6] + 1, -1, 15, 0, 0);
    queue_fill(next, pool_ref[3], 1, pool_ref[2], 0);
    drain();
    lookup_and_deliver(ent, 15, 0, hit);
    if (!hit) fail("straddle: zero-uop window misses");
    lookup_and_deliver(next, next.end_parcel, next.taken, hit);
    if (!hit) fail("straddle: carried-in window misses");
    drain();

    qs.push_back(request_of(ent, 15, 0, 1));
    qs.push_back(request_of(next, 15, 0, 0));
    req_q = qs;
    drive_cycle();
    took = last_take;
    req_q.delete();
    if (took != 2) fail($sformatf("straddle: took %0d requests in the redirect cycle", took));
    wait_cycles = 0;
    while (!dlv_valid && wait_cycles < 10) begin
      drive_cycle();
      wait_cycles++;
    end
    if (miss_event) fail("straddle: a check failed");
    // the request cycle is cycle 1, the beat must be valid in cycle 3
    if (wait_cycles != 2)
      fail($sformatf("straddle: first beat %0d cycles after the request cycle", wait_cycles + 1));
    if (!dlv.record_valid[0]) fail("straddle: no record for the zero-uop window in the first beat");
    drain();

    // the carried line's broadcast clears the next window too
    want_evict = 1;
    want_evict_ref = ref_of(ent.window, pool_ref[2]);
    drive_cycle();
    lookup_and_deliver(next, next.end_parcel, next.taken, hit);
    if (hit) fail("straddle: carried-in window survives the broadcast of its carried line");
    drain();
  endtask

  // C3: a refill of the window commits in the cycle in which the window is
  // requested, so the check must miss; the window hits again afterwards
  task automatic case_commit_meets_read();
    entry_t again;
    entry_t shorter;

    // A refill covered by the cached copy writes nothing, so a read in its
    // commit cycle hits (DR-17)
    ent = make_entry(pool_window[7], 0, 15, 0, 0);
    queue_fill(ent, pool_ref[4], 0, '0, 0);
    drain();
    again = ent;
    queue_fill(again, pool_ref[4], 0, '0, 0);
    while (fill_q.size() > 1) drive_cycle();
    while (fill_gap_q[0]) drive_cycle();
    drive_cycle();
    if (!fb_pending) fail("commit case: fill did not complete");
    deliver_now(ent, ent.end_parcel, ent.taken, 1, hit);
    if (!hit) fail("commit case: a covered refill failed the read of its window");
    drain();

    // A longer fill replaces a shorter copy, and a read of the shorter copy
    // in the commit cycle misses (C3, DR-18)
    ent = plain_entry(pool_window[8], 0, 6, 0);
    shorter = ent;
    void'(shorter.uops.pop_back());
    void'(shorter.uops.pop_back());
    shorter.end_parcel = inst_last(shorter.uops[shorter.uops.size()-1]);
    queue_fill(shorter, pool_ref[5], 0, '0, 0);
    drain();
    queue_fill(ent, pool_ref[5], 0, '0, 0);
    while (fill_q.size() > 1) drive_cycle();
    while (fill_gap_q[0]) drive_cycle();
    drive_cycle();
    if (!fb_pending) fail("commit case: longer fill did not complete");
    deliver_now(shorter, shorter.end_parcel, 0, 1, hit);
    if (hit) fail("commit case: read of a way under commit hit");
    drain();
    lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
    if (!hit) fail("commit case: longer window misses after its commit");
    lookup_and_deliver(ent, shorter.end_parcel, 0, hit);
    if (!hit) fail("commit case: shortened hit of the longer copy misses");
    drain();
  endtask

  // Three entries of 3, 8 and 1 uops from a loop head at byte 20, and the
  // same loop with four fused pairs, delivered with requests always offered
  // and the output always ready
  task automatic hot_loop(entry_t body[$], int iterations, string name, int fill_from,
                          output real rate);
    int first_cycle;
    int last_cycle;
    int uops_before;
    int total;
    int taken_before;
    int failed_before;
    foreach (body[i]) if (i >= fill_from) queue_fill(body[i], pool_ref[i], 0, '0, 0);
    foreach (fill_gap_q[i]) fill_gap_q[i] = 0;
    drain();
    total = 0;
    foreach (body[i]) total += body[i].uops.size();
    total *= iterations;
    for (int it = 0; it < iterations; it++) begin
      foreach (body[i]) req_q.push_back(request_of(body[i], body[i].end_parcel, body[i].taken, 1));
    end
    uops_before = uops_seen;
    failed_before = delivered_misses;
    first_cycle = -1;
    last_cycle = 0;
    while ((req_q.size() > 0 || expect_q.size() > 0) && cycle < 1000000) begin
      drive_cycle();
      if (dlv_valid && dlv_ready) begin
        if (first_cycle < 0) first_cycle = cycle;
        last_cycle = cycle;
      end
      if (poisoned) break;
    end
    drain();
    rate = real'(uops_seen - uops_before) / real'(last_cycle - first_cycle + 1);
    $display("hot loop %s: %0d uops in %0d cycles, %0.2f uops per cycle", name,
             uops_seen - uops_before, last_cycle - first_cycle + 1, rate);
    if (uops_seen - uops_before != total) fail($sformatf("hot loop %s: uops lost", name));
    if (delivered_misses != failed_before) fail($sformatf("hot loop %s: checks failed", name));
  endtask

  real loop_rate_plain;
  real loop_rate_fused;
  real loop_rate_apart;

  task automatic case_hot_loop();
    entry_t body[$];
    real    rate;
    // fresh tags, so that the three windows take three different banks
    reset_dut();
    body.push_back(plain_entry(window_addr_t'(2000), 10, 3, 0));
    body.push_back(plain_entry(window_addr_t'(2001), 0, 8, 0));
    body.push_back(plain_entry(window_addr_t'(2002), 0, 1, 1));
    hot_loop(body, 60, "3-8-1", 0, rate);
    loop_rate_plain = rate;
    if (rate < 7.9) fail("hot loop 3-8-1: below 8 uops per cycle");
    body.delete();
    body.push_back(fused_entry(window_addr_t'(2010), 10, 1, 1, 0));
    body.push_back(fused_entry(window_addr_t'(2011), 0, 3, 2, 0));
    body.push_back(plain_entry(window_addr_t'(2012), 0, 1, 1));
    hot_loop(body, 60, "fused 2-5-1", 0, rate);
    loop_rate_fused = rate;
    if (rate < 7.9) fail("hot loop fused: below 8 uops per cycle");

    // The third window is filled after windows of other sets, so only the
    // neighbour rule keeps it out of the first two windows' banks
    body.delete();
    body.push_back(plain_entry(window_addr_t'(2020), 10, 3, 0));
    body.push_back(plain_entry(window_addr_t'(2021), 0, 8, 0));
    queue_fill(body[0], pool_ref[0], 0, '0, 0);
    queue_fill(body[1], pool_ref[1], 0, '0, 0);
    // Six commits between turn the pointer back to the first window's way
    for (int i = 0; i < 6; i++) begin
      queue_fill(plain_entry(window_addr_t'(2044 + 3 * i), 0, 2, 0), pool_ref[3], 0, '0, 0);
    end
    drain();
    body.push_back(plain_entry(window_addr_t'(2022), 0, 1, 1));
    hot_loop(body, 60, "3-8-1 filled apart", 2, rate);
    loop_rate_apart = rate;
    if (rate < 7.9) fail("hot loop filled apart: below 8 uops per cycle");
  endtask

  // A window cached to parcel 15 with 7 uops and requested to parcel 7
  // keeps 3, behind a full way and ahead of a younger entry. The younger
  // entry's uops must follow the 3 kept ones in the same beat.
  task automatic case_shortened_before_younger();
    entry_t   full;
    entry_t   cut;
    entry_t   young;
    uop_t     u;
    uc_req_t  q;
    ftq_ptr_t cut_ftq;
    int       hits_before;
    int       misses_before;
    int       guard;
    bit       together;
    reset_dut();
    full = plain_entry(window_addr_t'(2200), 0, 8, 0);
    cut = empty_entry();
    cut.window = window_addr_t'(2201);
    cut.start = 0;
    u = random_uop(0, 1);
    cut.uops.push_back(u);
    u = random_uop(2, 1);
    cut.uops.push_back(u);
    u = random_uop(4, 1);
    u.fuse = FUSE_LUI_ADDI;
    u.offset2 = offset_t'(6);
    u.len32_2 = 1;
    cut.uops.push_back(u);
    for (int p = 8; p < 16; p += 2) begin
      u = random_uop(p, 1);
      cut.uops.push_back(u);
    end
    cut.end_parcel = 15;
    young = plain_entry(window_addr_t'(2202), 0, 4, 0);
    queue_fill(full, pool_ref[0], 0, '0, 0);
    queue_fill(cut, pool_ref[1], 0, '0, 0);
    queue_fill(young, pool_ref[2], 0, '0, 0);
    drain();
    hits_before = delivered_hits;
    misses_before = delivered_misses;
    req_q.push_back(request_of(full, full.end_parcel, 0, 1));
    q = request_of(cut, 7, 0, 1);
    cut_ftq = q.ftq;
    req_q.push_back(q);
    req_q.push_back(request_of(young, young.end_parcel, 0, 1));
    guard = 0;
    together = 0;
    while ((req_q.size() > 0 || expect_q.size() > 0) && guard < 100) begin
      drive_cycle();
      guard++;
      if (dlv_valid && dlv_ready) begin
        for (int k = 0; k + 1 < UcBeatEntries; k++) begin
          if (dlv.record_valid[k] && dlv.records[k].ftq == cut_ftq && dlv.entry_valid[k+1]) begin
            for (int s = 0; s + 1 < UcBeatSlots; s++) begin
              if (dlv.entry_end[s] && int'(dlv.entry[s]) == k && dlv.valid[s+1] &&
                  int'(dlv.entry[s+1]) == k + 1) begin
                together = 1;
              end
            end
          end
        end
      end
    end
    drain();
    if (delivered_hits - hits_before != 3 || delivered_misses != misses_before) begin
      fail($sformatf("shortened before younger: %0d hits, %0d failed checks",
                     delivered_hits - hits_before, delivered_misses - misses_before));
    end
    if (!together) fail("shortened before younger: younger uops not behind the kept ones in a beat");
  endtask

  // Three requests in one cycle whose middle one is not cached: the first
  // delivers, the second gives a failed record, the third is not taken
  task automatic case_failed_later_entry();
    entry_t  a;
    entry_t  b;
    entry_t  x;
    uc_req_t qs     [$];
    int      took;
    bit      failed;
    a = plain_entry(window_addr_t'(2100), 0, 4, 0);
    b = plain_entry(window_addr_t'(2102), 0, 2, 1);
    x = plain_entry(window_addr_t'(2101), 0, 5, 0);
    queue_fill(a, pool_ref[1], 0, '0, 0);
    queue_fill(b, pool_ref[2], 0, '0, 0);
    drain();
    auto_flush = 0;
    qs.push_back(request_of(a, a.end_parcel, 0, 1));
    qs.push_back(request_of(x, x.end_parcel, 0, 1));
    qs.push_back(request_of(b, b.end_parcel, 1, 1));
    request_now(qs, took, failed);
    if (took != 3 || !failed)
      fail($sformatf("failed later entry: took %0d, failed %0d", took, failed));
    // nothing is taken until the flush
    qs.delete();
    qs.push_back(request_of(b, b.end_parcel, 1, 1));
    request_now(qs, took, failed);
    if (took != 0) fail("failed later entry: request taken before the flush");
    idle(4);
    want_fetch_flush = 1;
    want_fetch_from  = poison_ftq;
    drive_cycle();
    auto_flush = 1;
    if (expect_q.size() != 0) fail("failed later entry: deliveries left after the flush");
    deliver_now(b, b.end_parcel, 1, 1, hit);
    if (!hit) fail("failed later entry: younger entry misses after the flush");
    drain();
  endtask

  // Two windows of different sets whose ways share a bank cannot be read in
  // one cycle
  task automatic case_bank_conflict();
    entry_t  ws     [$];
    int      way_of [$];
    int      first;
    int      second;
    uc_req_t qs     [$];
    int      took;
    bit      failed;
    // The last window skips a set, so that it shares a way with the first
    // one but not its tag bank
    for (int i = 0; i < UcWays + 1; i++) begin
      ws.push_back(plain_entry(window_addr_t'(2200 + i + ((i == UcWays) ? 1 : 0)), 0, 2, 0));
      queue_fill(ws[i], pool_ref[i%RefPool], 0, '0, 0);
    end
    drain();
    for (int i = 0; i < ws.size(); i++) begin
      want_lk.push_back(lookup_of(ws[i], next_ftq(), ws[i].end_parcel, 0));
      idle(3);
      way_of.push_back(lk_resp[0].hit ? int'(lk_resp[0].ways[0]) : -1 - i);
    end
    first  = -1;
    second = -1;
    for (int i = 0; i < ws.size() && second < 0; i++) begin
      for (int j = i + 1; j < ws.size() && second < 0; j++) begin
        // Windows of one tag bank would also meet in the tag read
        if (way_of[i] == way_of[j] && bank_of(ws[i].window) != bank_of(ws[j].window)) begin
          first  = i;
          second = j;
        end
      end
    end
    if (second < 0) begin
      fail("bank conflict: no two windows share a way");
      return;
    end
    qs.push_back(request_of(ws[first], ws[first].end_parcel, 0, 1));
    qs.push_back(request_of(ws[second], ws[second].end_parcel, 0, 1));
    request_now(qs, took, failed);
    if (took != 1) fail($sformatf("bank conflict: took %0d requests of one bank", took));
    qs.delete();
    qs.push_back(request_of(ws[second], ws[second].end_parcel, 0, 1));
    request_now(qs, took, failed);
    if (took != 1 || failed) fail("bank conflict: second request not taken in the next cycle");
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Tag bank cases
  // --------------------------------------------------------------------------

  // Bound from the last chunk's cycle to the commit's tag write while
  // look-ahead lookups keep the commit's bank busy: two lost cycles, the
  // compare in the third, the write in the fourth
  localparam int CommitBound = 3;

  // Queue an entry's chunks back to back
  task automatic queue_fill_now(entry_t e, ic_ref_t own);
    int first_new = fill_q.size();
    queue_fill(e, own, 0, '0, 0);
    for (int i = first_new; i < fill_gap_q.size(); i++) fill_gap_q[i] = 0;
  endtask

  // Look-ahead lookups of windows in tag banks 0, 1 and 2, in other sets
  // than the window under test, so each port wins its bank as a new lookup
  task automatic busy_lookups(window_addr_t avoid);
    for (int p = 0; p < UcLookupPorts; p++) begin
      entry_t e = empty_entry();
      e.window = window_addr_t'(7000 + 8 * p + p);
      if (e.window[UcSetWidth-1:0] == avoid[UcSetWidth-1:0]) e.window = e.window + 4;
      want_lk.push_back(lookup_of(e, next_ftq(), 15, 0));
    end
  endtask

  // Number of valid ways of a window's set holding its entry parcel
  function automatic int copies_of(entry_t e);
    int n = 0;
    int set = set_of(e.window);
    for (int way = 0; way < UcWays; way++) begin
      if (u_dut.u_tags.valid_q[set][way] &&
          u_dut.u_tags.page_q[u_dut.u_tags.tag_q[set][way].page].num == uc_page_num(e.window) &&
          u_dut.u_tags.tag_q[set][way].mid == uc_mid(e.window) &&
          int'($signed(u_dut.u_tags.tag_q[set][way].start)) == e.start) begin
        n++;
      end
    end
    return n;
  endfunction

  // Three lookups of different sets in one tag bank read one a cycle in
  // port order, and three lookups of one window share a read
  task automatic case_one_tag_bank();
    entry_t  ws   [$];
    ftq_ptr_t fs  [$];
    reset_dut();
    for (int i = 0; i < 3; i++) begin
      ws.push_back(plain_entry(window_addr_t'(3000 + 4 * i), 0, 3, 0));
      queue_fill_now(ws[i], pool_ref[i]);
    end
    drain();
    for (int i = 0; i < 3; i++) begin
      fs.push_back(next_ftq());
      want_lk.push_back(lookup_of(ws[i], fs[i], ws[i].end_parcel, 0));
    end
    idle(2);
    for (int i = 0; i < 3; i++) begin
      drive_cycle();
      for (int p = 0; p < UcLookupPorts; p++) begin
        if (lk_resp_valid[p] != (p == i)) begin
          fail($sformatf("one tag bank: port %0d response %0d in cycle %0d", p, lk_resp_valid[p],
                         i + 1));
        end
      end
      if (!(lk_resp_valid[i] && lk_resp[i].hit && lk_resp[i].ftq == fs[i])) begin
        fail($sformatf("one tag bank: lookup %0d did not hit in its turn", i));
      end
    end
    for (int i = 0; i < 3; i++) want_lk.push_back(lookup_of(ws[1], next_ftq(), ws[1].end_parcel, 0));
    idle(3);
    if (lk_resp_valid != '1) fail("one tag bank: lookups of one window did not share the read");
    drain();

    // A new lookup of the FTQ slot of the lookup held on port 2 replaces it
    fs.delete();
    for (int i = 0; i < 3; i++) begin
      fs.push_back(next_ftq());
      want_lk.push_back(lookup_of(ws[i], fs[i], ws[i].end_parcel, 0));
    end
    idle(2);
    ent = plain_entry(window_addr_t'(3001), 0, 3, 0);
    want_lk.push_back(lookup_of(ent, fs[2], ent.end_parcel, 0));
    drive_cycle();
    if (lk_resp_valid != 3'b001 || lk_resp[0].ftq != fs[0]) fail("one tag bank: first lookup");
    drive_cycle();
    if (lk_resp_valid != 3'b010 || lk_resp[1].ftq != fs[1]) begin
      fail("one tag bank: the held lookup of port 1 did not read");
    end
    drive_cycle();
    if (lk_resp_valid != 3'b001 || lk_resp[0].ftq != fs[2]) begin
      fail("one tag bank: the new lookup of a held lookup's slot did not replace it");
    end
    drive_cycle();
    if (lk_resp_valid != '0) fail("one tag bank: a replaced lookup responded");
    drain();

    // A new lookup of the FTQ slot of a staged lookup replaces it. The new
    // lookup's window is not cached, so its response misses where the
    // replaced one would hit.
    fs.delete();
    fs.push_back(next_ftq());
    want_lk.push_back(lookup_of(ws[0], fs[0], ws[0].end_parcel, 0));
    drive_cycle();
    want_lk.push_back(lookup_of(ent, fs[0], ent.end_parcel, 0));
    idle(2);
    if (lk_resp_valid != '0) fail("one tag bank: a replaced staged lookup responded");
    drive_cycle();
    if (lk_resp_valid != 3'b001 || lk_resp[0].ftq != fs[0] || lk_resp[0].hit) begin
      fail("one tag bank: the new lookup of a staged lookup's slot did not replace it");
    end
    drive_cycle();
    if (lk_resp_valid != '0) fail("one tag bank: a replaced staged lookup responded late");
    drain();
  endtask

  // A redirect to the last parcel of the window in set 63 and its carried-in
  // next window in set 0 of the next region read tag banks 3 and 0. The
  // next window was filled eight commits earlier, so only the neighbour
  // rule across the region keeps their ways in different banks.
  task automatic case_redirect_set_wrap();
    entry_t       next;
    uc_req_t      qs          [$];
    int           took;
    int           wait_cycles;
    window_addr_t target = window_addr_t'(64 * 50 + 63);
    reset_dut();
    ent = empty_entry();
    ent.window = target;
    ent.start = 15;
    ent.end_parcel = 15;
    ent.carry_out = 1;
    next = make_entry(target + 1, -1, 15, 0, 0);
    queue_fill(next, pool_ref[3], 1, pool_ref[2], 0);
    for (int i = 0; i < 7; i++) begin
      queue_fill(plain_entry(window_addr_t'(5000 + 9 * i), 0, 2, 0), pool_ref[i%RefPool], 0, '0,
                 0);
    end
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    drain();
    qs.push_back(request_of(ent, 15, 0, 1));
    qs.push_back(request_of(next, 15, 0, 0));
    req_q = qs;
    drive_cycle();
    took = last_take;
    req_q.delete();
    if (took != 2) fail($sformatf("set wrap: took %0d requests in the redirect cycle", took));
    wait_cycles = 0;
    while (!dlv_valid && wait_cycles < 10) begin
      drive_cycle();
      wait_cycles++;
    end
    if (miss_event) fail("set wrap: a check failed");
    if (wait_cycles != 2) begin
      fail($sformatf("set wrap: first beat %0d cycles after the request cycle", wait_cycles + 1));
    end
    drain();
  endtask

  // Fill one entry while lookups keep its tag bank busy, with a fence.i or a
  // broadcast of its line at a given cycle after the last chunk (none when
  // at is negative). Returns the cycles from the last chunk to the write.
  task automatic held_commit(entry_t e, int at, int kind, output int write_after);
    int last_cycle;
    int k;
    // Look-ahead lookups read in the cycle after they arrive, so they start
    // a cycle ahead of the chunks
    busy_lookups(e.window);
    drive_cycle();
    queue_fill_now(e, pool_ref[1]);
    while (fill_q.size() > 1) begin
      busy_lookups(e.window);
      drive_cycle();
    end
    write_after = -1;
    k = 0;
    last_cycle = -1;
    while (k < 8) begin
      busy_lookups(e.window);
      if (last_cycle >= 0 && cycle - last_cycle == at) begin
        if (kind == 0) want_fence = 1;
        else begin
          want_evict = 1;
          want_evict_ref = ref_of(e.window, pool_ref[1]);
        end
      end
      if (fill_q.size() == 1 && last_cycle < 0) begin
        last_cycle = cycle;
        if (at == 0) begin
          if (kind == 0) want_fence = 1;
          else begin
            want_evict = 1;
            want_evict_ref = ref_of(e.window, pool_ref[1]);
          end
        end
      end
      drive_cycle();
      if (u_dut.u_fill.commit_pending_o && write_after < 0 && last_cycle >= 0) begin
        write_after = cycle - 1 - last_cycle;
      end
      if (last_cycle >= 0) k++;
    end
    drain();
  endtask

  // A commit held off its bank writes within the bound, and fence.i or a
  // broadcast of its line in any cycle up to its write cancels it
  task automatic case_held_commit();
    int write_after;
    reset_dut();
    ent = plain_entry(window_addr_t'(64 * 90 + 48), 0, 4, 0);
    held_commit(ent, -1, 0, write_after);
    $display("held commit: tag write %0d cycles after the last chunk", write_after);
    if (write_after < 0 || write_after > CommitBound) begin
      fail($sformatf("held commit: tag write %0d cycles after the last chunk, bound %0d",
                     write_after, CommitBound));
    end
    lookup_and_deliver(ent, ent.end_parcel, 0, hit);
    if (!hit) fail("held commit: window misses after its commit");
    drain();
    for (int kind = 0; kind < 2; kind++) begin
      for (int at = 0; at <= CommitBound; at++) begin
        want_fence = 1;
        drive_cycle();
        drain();
        held_commit(ent, at, kind, write_after);
        lookup_and_deliver(ent, ent.end_parcel, 0, hit);
        if (hit) begin
          fail($sformatf("held commit: %s %0d cycles after the last chunk left the window valid",
                         (kind == 0) ? "fence.i" : "broadcast", at));
        end
        drain();
      end
    end
  endtask

  // A one-window loop fills its window every cycle while its first commit
  // waits for its bank, and the set ends with one copy
  task automatic case_cold_loop_held();
    reset_dut();
    ent = plain_entry(window_addr_t'(64 * 91 + 52), 0, 5, 1);
    busy_lookups(ent.window);
    drive_cycle();
    for (int i = 0; i < 6; i++) queue_fill_now(ent, pool_ref[1]);
    while (fill_q.size() > 0) begin
      busy_lookups(ent.window);
      drive_cycle();
    end
    repeat (6) begin
      busy_lookups(ent.window);
      drive_cycle();
    end
    drain();
    $display("held cold loop: %0d copy of the window, %0d first chunks dropped", copies_of(ent),
             fills_dropped);
    if (copies_of(ent) != 1) begin
      fail($sformatf("held cold loop: %0d copies of the window", copies_of(ent)));
    end
    lookup_and_deliver(ent, ent.end_parcel, 1, hit);
    if (!hit) fail("held cold loop: window misses");
    drain();
  endtask

  // A flush from the second of three buffered entries while the output is
  // held keeps only the first
  task automatic case_partial_flush();
    entry_t  e           [3];
    uc_req_t qs          [$];
    int      took;
    bit      failed;
    int      hits_before;
    for (int i = 0; i < 3; i++) begin
      e[i] = plain_entry(window_addr_t'(2300 + i), 0, 6, 0);
      queue_fill(e[i], pool_ref[i], 0, '0, 0);
    end
    drain();
    ready_percent = 0;
    for (int i = 0; i < 3; i++) qs.push_back(request_of(e[i], e[i].end_parcel, 0, 1));
    request_now(qs, took, failed);
    if (took != 3) fail($sformatf("partial flush: took %0d of three", took));
    idle(3);
    want_fetch_flush = 1;
    want_fetch_from  = qs[1].ftq;
    drive_cycle();
    ready_percent = 100;
    hits_before   = delivered_hits;
    drain();
    if (delivered_hits - hits_before != 1)
      fail("partial flush: not exactly the first entry delivered");
  endtask

  // The disable bit and single-step make requests fail
  // Windows of one page more than the page table holds. The last page
  // replaces the entry of the first, whose window then misses, and the
  // windows of the other pages still hit.
  task automatic case_page_table();
    entry_t es[$];
    int     replaced_before = pages_replaced;
    reset_dut();
    for (int k = 0; k <= UcPages; k++) begin
      entry_t e = plain_entry(window_addr_t'(((k + 40) << UcPageShift) + k + 8), 0, 4, 0);
      es.push_back(e);
      queue_fill(e, pool_ref[k % RefPool], 0, '0, 0);
      drain();
    end
    if (pages_replaced - replaced_before != 1) fail("page table: no entry replaced");
    lookup_and_deliver(es[0], es[0].end_parcel, 0, hit);
    if (hit) fail("page table: window of a replaced page hits");
    for (int k = 1; k <= UcPages; k++) begin
      lookup_and_deliver(es[k], es[k].end_parcel, 0, hit);
      if (!hit) fail($sformatf("page table: window of page %0d misses", k));
    end
    drain();
  endtask

  task automatic case_disable_step();
    ent = plain_entry(window_addr_t'(2400), 0, 5, 0);
    queue_fill(ent, pool_ref[0], 0, '0, 0);
    drain();
    cfg_next.uop_cache_off = 1;
    drive_cycle();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (hit) fail("disable: request hits while disabled");
    drain();
    cfg_next.uop_cache_off = 0;
    ctx_next.single_step   = 1;
    drive_cycle();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (hit) fail("single-step: request hits");
    drain();
    ctx_next.single_step = 0;
    drive_cycle();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (!hit) fail("disable: window lost across the disable");
    drain();
  endtask

  // A window cached with a fused pair, its record and its copy, across
  // fusion turned off for every pair, then for one other pair, then for
  // the window's own pair
  task automatic case_fusion_off();
    bit     lookup_hit;
    entry_t plain;
    ent   = fused_entry(window_addr_t'(2450), 0, 2, 1, 0);
    plain = plain_entry(window_addr_t'(2451), 0, 5, 0);
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    queue_fill(plain, pool_ref[3], 0, '0, 0);
    drain();

    // A record made before the write fails, and the copy is gone
    lookup_and_deliver(ent, ent.end_parcel, 0, lookup_hit);
    if (!lookup_hit) fail("fusion off: fused window not cached");
    cfg_next.fusion_off = 1;
    drain();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (hit) fail("fusion off: fused window hits after the write");
    drain();

    // Fills under fusion off: the fused window is refused, the plain one
    // cached
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    queue_fill(plain, pool_ref[3], 0, '0, 0);
    drain();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (hit) fail("fusion off: fused window filled while its pair is off");
    drain();
    deliver_now(plain, plain.end_parcel, 0, 1, hit);
    if (!hit) fail("fusion off: plain window not filled");
    drain();

    // Fusion on again keeps the cache, and another pair turned off clears it
    cfg_next.fusion_off = 0;
    drain();
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    drain();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (!hit) fail("fusion on: fused window not filled");
    drain();
    cfg_next.fuse_pair_off = 7'b0010000;
    drain();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (hit) fail("pair off: window hits after another pair was turned off");
    drain();
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    drain();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (!hit) fail("pair off: window of a pair still on not filled");
    drain();

    // The window's own pair off, in the cycle of a request of its record
    lookup_and_deliver(ent, ent.end_parcel, 0, lookup_hit);
    if (!lookup_hit) fail("pair off: lookup misses");
    cfg_next.fuse_pair_off = 7'b0010001;
    drain();
    queue_fill(ent, pool_ref[2], 0, '0, 0);
    drain();
    deliver_now(ent, ent.end_parcel, 0, 1, hit);
    if (hit) fail("pair off: window of its own pair off filled or kept");
    drain();
    cfg_next.fuse_pair_off = '0;
    drain();
  endtask

  // Entry of n 32-bit instructions from parcel start, ending with a taken
  // branch when taken is set
  function automatic entry_t wide_entry(window_addr_t w, int start, int n, bit taken);
    entry_t e = empty_entry();
    e.window = w;
    e.start  = start;
    for (int i = 0; i < n; i++) begin
      uop_t u = random_uop(start + 2 * i, 1);
      if (taken && i == n - 1) begin
        u.cls = CLS_BRANCH;
        u.cf  = CF_BRANCH;
      end
      e.uops.push_back(u);
    end
    e.end_parcel = start + 2 * n - 1;
    e.taken = taken;
    return e;
  endfunction

  // The reduced sizes of the proofs: 4-parcel windows in 2 sets of 2 ways.
  // A loop whose head is parcel 2 of its window, each entry filled and then
  // requested, the head also as a restart target, then windows of two
  // ways and of more uops than two ways hold.
  task automatic case_reduced_sizes();
    entry_t       es[$];
    entry_t       big;
    window_addr_t base;
    base = window_addr_t'(64'h8000_0000 >> WindowLsb);
    es.push_back(wide_entry(base, 0, 2, 0));
    es.push_back(wide_entry(base, 2, 1, 0));
    es.push_back(wide_entry(base + 1, 0, 2, 0));
    es.push_back(wide_entry(base + 2, 0, 1, 1));
    es.push_back(wide_entry(base + 2, 0, 2, 0));
    es.push_back(wide_entry(base + 3, 0, 1, 1));
    for (int pass = 0; pass < 4; pass++) begin
      foreach (es[i]) begin
        queue_fill(es[i], pool_ref[i%RefPool], 0, '0, 0);
        drain();
        deliver_now(es[i], es[i].end_parcel, es[i].taken, 1, hit);
        if (!hit) fail($sformatf("reduced sizes: entry %0d misses after its fill", i));
        drain();
        if (i == 1) begin
          deliver_now(es[1], Parcels - 1, 0, 0, hit);
          if (!hit) fail("reduced sizes: restart target at parcel 2 misses");
          drain();
        end
      end
    end

    // Two ways, then more uops than the two ways of a set hold
    big = plain_entry(base + 5, 0, 2, 0);
    while (big.uops.size() < UcFillUops) big.uops.push_back(big.uops[big.uops.size()-1]);
    queue_fill(big, pool_ref[0], 0, '0, 0);
    drain();
    deliver_now(big, big.end_parcel, 0, 1, hit);
    if (!hit) fail("reduced sizes: window of two ways misses");
    drain();
    big = plain_entry(base + 7, 0, 2, 0);
    while (big.uops.size() <= UcFillUops) big.uops.push_back(big.uops[big.uops.size()-1]);
    queue_fill(big, pool_ref[1], 0, '0, 0);
    drain();
    deliver_now(big, big.end_parcel, 0, 1, hit);
    if (hit) fail("reduced sizes: window of more uops than two ways cached");
    drain();
  endtask

  task automatic case_reset_mid_traffic();
    for (int i = 0; i < 3; i++) begin
      ent = make_entry(pool_window[i], 0, 15, 0, 1);
      queue_fill(ent, pool_ref[i], 0, '0, 0);
    end
    idle(3);
    // reset with fills, lookups and deliveries in flight
    lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
    drive_cycle();
    reset_dut();
    // access in the first cycle after reset: a lookup, a request and a fill
    want_lk.push_back(lookup_of(ent, next_ftq(), ent.end_parcel, ent.taken));
    ent2 = make_entry(pool_window[8], 0, 15, 0, 1);
    queue_fill(ent2, pool_ref[1], 0, '0, 0);
    fill_gap_q[0] = 0;
    req_q.push_back(request_of(ent, ent.end_parcel, ent.taken, 1));
    drive_cycle();
    if (last_take != 1) fail("reset: request in the first cycle not taken");
    drive_cycle();
    if (!miss_event) fail("reset: request in the first cycle did not miss");
    if (lk_resp_valid[0] && lk_resp[0].hit) fail("reset: lookup hits after reset");
    drain();
    lookup_and_deliver(ent2, ent2.end_parcel, ent2.taken, hit);
    if (!hit) fail("reset: fill after reset not cached");
    drain();
  endtask

  task automatic case_fill_rules();
    // ROM uop, fault, returned vtype, no I-cache way, more than 24 uops,
    // and a disabled cache: none of these is cached
    for (int flags = 1; flags <= 4; flags++) begin
      ent = make_entry(pool_window[9+(flags%3)], 0, 15, 0, 0);
      queue_fill(ent, pool_ref[flags], 0, '0, flags);
      drain();
      lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
      if (hit) fail($sformatf("fill rules: entry with flag %0d cached", flags));
      drain();
    end
    ent = make_entry(pool_window[12], 0, 15, 0, 0);
    while (ent.uops.size() <= UcWindowUops) ent.uops.push_back(ent.uops[ent.uops.size()-1]);
    queue_fill(ent, pool_ref[0], 0, '0, 0);
    drain();
    lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
    if (hit) fail("fill rules: 25-uop entry cached");
    drain();
    cfg_next.uop_cache_off = 1;
    ent = make_entry(pool_window[13], 0, 15, 0, 0);
    queue_fill(ent, pool_ref[0], 0, '0, 0);
    drain();
    cfg_next.uop_cache_off = 0;
    lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
    if (hit) fail("fill rules: entry filled while disabled was cached");
    drain();
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  entry_t known[$];
  entry_t content[int];

  task automatic random_traffic(int cycles);
    for (int t = 0; t < cycles; t++) begin
      int r = $urandom_range(0, 999);
      if (fill_q.size() == 0 && $urandom_range(0, 3) == 0) begin
        entry_t e;
        int start = $urandom_range(
            0, 5
        ) == 0 ? -1 : ($urandom_range(
            0, 3
        ) == 0 ? $urandom_range(
            1, Parcels - 2
        ) : 0);
        int w = $urandom_range(0, WindowPool - 1);
        int own = $urandom_range(0, RefPool - 1);
        int flags = ($urandom_range(0, 19) == 0) ? $urandom_range(1, 4) : 0;
        // A window and entry parcel always hold the same instructions
        if (content.exists(w * 32 + start + 1)) begin
          e = content[w * 32 + start + 1];
        end else begin
          e = make_entry(
              pool_window[w],
              start,
              $urandom_range(
                  0, 3
              ) == 0 ? $urandom_range(
                  Parcels / 4, Parcels - 1
              ) : Parcels - 1,
              $urandom_range(
                  0, 3
              ) == 0,
              $urandom_range(
                  0, 2)
          );
          if ($urandom_range(0, 7) == 0 && e.uops.size() > 0 && !e.carry_out) begin
            for (int k = 0; k < 10; k++) e.uops.push_back(e.uops[e.uops.size()-1]);
          end
          content[w * 32 + start + 1] = e;
        end
        // The line of a window stays in one I-cache way until it is
        // invalidated, so every fill of a window names the same way
        own = w % RefPool;
        queue_fill(e, pool_ref[own], start < 0, pool_ref[(own+1)%RefPool], flags);
        known.push_back(e);
        if (known.size() > 40) void'(known.pop_front());
      end
      if (known.size() > 0) begin
        for (int p = 0; p < UcLookupPorts; p++) begin
          if ($urandom_range(0, 2) == 0) begin
            entry_t e = known[$urandom_range(0, known.size()-1)];
            int end_parcel = e.end_parcel;
            bit taken = e.taken;
            if ($urandom_range(0, 3) == 0 && e.uops.size() > 0) begin
              uop_t u = e.uops[$urandom_range(0, e.uops.size()-1)];
              end_parcel = inst_last(u);
              taken = (u.cf != CF_NONE) && $urandom_range(0, 1);
            end else if ($urandom_range(0, 9) == 0) begin
              end_parcel = $urandom_range(0, Parcels - 1);
              taken = $urandom_range(0, 1);
            end
            want_lk.push_back(lookup_of(e, next_ftq(), end_parcel, taken));
          end
        end
        // Requests without a lookup, some with an end that is not final
        if (req_q.size() < 6 && $urandom_range(0, 2) == 0) begin
          entry_t e = known[$urandom_range(0, known.size()-1)];
          bit end_final = ($urandom_range(0, 3) != 0);
          int end_parcel = end_final ? e.end_parcel : $urandom_range(e.end_parcel, Parcels - 1);
          if (end_final && $urandom_range(0, 3) == 0 && e.uops.size() > 0) begin
            end_parcel = inst_last(e.uops[$urandom_range(0, e.uops.size()-1)]);
          end
          req_q.push_back(
              request_of(
              e, end_parcel, end_final && e.taken && end_parcel == e.end_parcel, end_final));
        end
      end
      if (r < 25) begin
        want_evict = 1;
        want_evict_ref = ref_of(pool_window[$urandom_range(0, WindowPool - 1)],
                                pool_ref[$urandom_range(0, RefPool-1)]);
      end else if (r < 27) begin
        want_fence = 1;
      end else if (r < 29) begin
        want_sfence = 1;
      end else if (r < 32) begin
        want_flush = 1;
      end else if (r < 36 && expect_q.size() > 0) begin
        want_fetch_flush = 1;
        want_fetch_from  = expect_q[$urandom_range(0, expect_q.size()-1)].ftq;
      end else if (r < 38) begin
        cfg_next.uop_cache_off = !cfg_next.uop_cache_off;
      end else if (r < 41) begin
        ctx_next.satp.asid = asid_t'($urandom_range(1, 2));
      end else if (r < 42) begin
        ctx_next.single_step = !ctx_next.single_step;
      end else if (r < 43) begin
        cfg_next.fusion_off = !cfg_next.fusion_off;
      end else if (r < 44) begin
        cfg_next.fuse_pair_off[$urandom_range(0, 6)] ^= 1'b1;
      end
      drive_cycle();

      // Request each hit seen in this cycle
      for (int p = 0; p < UcLookupPorts; p++) begin
        // Requests stay in FTQ order, so a record younger requests passed
        // is not requested
        if (lk_resp_valid[p] && lk_resp[p].hit && req_q.size() < 6 &&
            !(req_q.size() > 0 && ftq_older(lk_last[p].ftq, req_q[req_q.size()-1].ftq)) &&
            !ftq_older(lk_last[p].ftq, last_req_ftq)) begin
          uc_req_t q;
          q.ftq = lk_last[p].ftq;
          q.now = 0;
          q.window = lk_last[p].window;
          q.start = lk_resp[p].carried ? offset_t'(-1) : lk_last[p].start;
          q.end_parcel = lk_last[p].end_parcel;
          q.end_final = 1;
          q.taken = lk_last[p].taken;
          req_q.push_back(q);
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    cfg = '0;
    ctx = '0;
    ctx.priv = PRIV_S;
    ctx.satp.mode = SATP_SV39;
    ctx.satp.asid = 16'd1;
    cfg_next = cfg;
    ctx_next = ctx;
    want_fetch_flush = 0;
    want_fetch_from = '0;
    for (int i = 0; i < WindowPool; i++) begin
      // three windows share each of a few sets, the rest are spread
      pool_window[i] = window_addr_t'((i < 9) ? ((i % 3) + 64 * (i / 3 + 1)) : (i * 5 + 1000));
    end
    for (int i = 0; i < RefPool; i++) pool_ref[i] = ic_ref_t'(i * 7 + 3);

    reset_dut();
`ifdef FLU_FORMAL
    case_reduced_sizes();
`else
    case_cold_loop();
    case_two_ends();
    case_broadcast_check_cycle();
    case_twelve_uops();
    case_shortened_vset();
    case_redirect_straddle();
    case_commit_meets_read();
    case_failed_later_entry();
    case_bank_conflict();
    case_partial_flush();
    case_disable_step();
    case_fusion_off();
    case_fill_rules();
    case_reset_mid_traffic();
    case_hot_loop();
    case_one_tag_bank();
    case_redirect_set_wrap();
    case_held_commit();
    case_cold_loop_held();
    case_shortened_before_younger();
    case_page_table();
`endif
    $display("directed cases done: %0d checks, %0d errors", checks, errors);
`ifndef FLU_FORMAL
    reset_dut();
    ready_percent = 70;
    random_traffic(RandomCycles);
    ready_percent = 100;
`endif
    cfg_next.uop_cache_off = 0;
    cfg_next.fusion_off = 0;
    cfg_next.fuse_pair_off = '0;
    ctx_next.single_step = 0;
    drain();
    $display(
        "random: %0d checks, %0d lookup hits, %0d commits, %0d beats, %0d uops, %0d hits delivered, %0d failed checks, %0d shortened",
        checks, hits_seen, commits_seen, beats_seen, uops_seen, delivered_hits, delivered_misses,
        shortened_seen);
    $display("hot loop rates: 3-8-1 %0.2f, fused %0.2f, filled apart %0.2f uops per cycle",
             loop_rate_plain, loop_rate_fused, loop_rate_apart);
    $display(
        "tag banks: %0d held lookups read, %0d refused with a miss, %0d replaced, compare waited at most %0d cycles",
        held_reads, refused_lookups, replaced_lookups, compare_waits_max);
    $display("page table: %0d entries replaced", pages_replaced);
    if (expect_q.size() != 0) fail("expected deliveries left over");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
