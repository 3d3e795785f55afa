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
  localparam int Watchdog = 200000;
  localparam int WindowPool = 14;
  localparam int RefPool = 6;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  cfg_t                                cfg;
  context_t                            ctx;
  logic            [UcLookupPorts-1:0] lk_valid;
  uc_lookup_t                          lk            [UcLookupPorts];
  logic            [UcLookupPorts-1:0] lk_resp_valid;
  uc_lookup_resp_t                     lk_resp       [UcLookupPorts];
  logic                                req_valid;
  uc_dlv_req_t                         req;
  logic                                req_ready;
  logic                                dlv_valid;
  uc_dlv_t                             dlv;
  logic                                dlv_ready;
  logic                                fill_valid;
  uc_fill_t                            fill;
  logic                                evict_valid;
  ic_ref_t                             evict;
  logic                                ic_flush_all;
  logic                                fence_i;
  logic                                sfence_valid;
  logic                                flush_all;
  fetch_flush_t                        fetch_flush;
  logic                                miss_event;

  flu_uop_cache u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .context_i          (ctx),
      .lookup_valid_i     (lk_valid),
      .lookup_i           (lk),
      .lookup_resp_valid_o(lk_resp_valid),
      .lookup_resp_o      (lk_resp),
      .dlv_req_valid_i    (req_valid),
      .dlv_req_i          (req),
      .dlv_req_ready_o    (req_ready),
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
      .uop_cache_miss_o   (miss_event)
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
    r.uops = {};
    return r;
  endfunction

  function automatic int parts_of(record_t r);
    return (r.uops.size() == 0) ? 1 : (r.uops.size() + 7) / 8;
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

  function automatic int find_record(window_addr_t w, int start, uc_ctx_t c, bit global_page);
    foreach (cache[i]) begin
      if (same_identity(cache[i], w, start, c, global_page)) return i;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle inputs and expectations
  // --------------------------------------------------------------------------

  typedef struct {
    bit known;
    bit hit;
    int uid;
    int parts;
  } lk_expect_t;

  typedef struct {
    ftq_ptr_t ftq;
    bit       hit;
    int       beat;
    uc_dlv_t  expect_beat;
    bit       either;
  } beat_expect_t;

  lk_expect_t   lk_expect            [UcLookupPorts];
  uc_lookup_t   lk_saved             [UcLookupPorts];
  uc_lookup_t   lk_last              [UcLookupPorts];
  bit           req_ready_seen = 0;
  bit           lk_expect_valid      [UcLookupPorts];
  beat_expect_t beat_q               [            $];

  // Stimulus queues filled by the scenarios
  uc_fill_t     fill_q               [            $];
  bit           fill_gap_q           [            $];
  uc_dlv_req_t  req_q                [            $];

  // Fill buffer model
  bit           fb_active;
  bit           fb_pending;
  record_t      fb;
  ftq_ptr_t     fb_ftq;
  bit           fb_entry_unknown;

  int           delivered_hits = 0;
  int           delivered_misses = 0;

  task automatic fail(string what);
    errors++;
    $error("check failed at %0t: %s", $time, what);
  endtask

  function automatic uc_ctx_t this_ctx();
    return uc_ctx_of(ctx);
  endfunction

  // Expected beats of a delivery that passes its check
  task automatic expect_beats(record_t r, uc_dlv_req_t rq, bit either);
    uop_t   kept      [$];
    bit     found = 0;
    vtype_t v;
    int     beats;
    bit     shortened;
    foreach (r.uops[i]) begin
      if (inst_last(r.uops[i]) <= int'(rq.end_parcel)) begin
        kept.push_back(r.uops[i]);
        if (r.uops[i].cls == CLS_VSET && r.uops[i].op inside {OP_VSETVLI, OP_VSETIVLI}) begin
          found = 1;
          v = vset_result(r.uops[i]);
        end
      end
    end
    shortened = int'(rq.end_parcel) != r.end_parcel;
    if (shortened) shortened_seen++;
    beats = (kept.size() == 0) ? 1 : (kept.size() + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      beat_expect_t e;
      e.ftq = rq.ftq;
      e.hit = 1;
      e.beat = b;
      e.either = either;
      e.expect_beat = '0;
      e.expect_beat.ftq = rq.ftq;
      e.expect_beat.hit = 1;
      e.expect_beat.first = (b == 0);
      e.expect_beat.last = (b == beats - 1);
      for (int s = 0; s < 8; s++) begin
        if (b * 8 + s < kept.size()) begin
          e.expect_beat.valid[s] = 1;
          e.expect_beat.uops[s]  = kept[b*8+s];
          if (b * 8 + s == kept.size() - 1) e.expect_beat.entry_end[s] = 1;
        end
      end
      if (b == beats - 1) begin
        e.expect_beat.start = offset_t'(r.start);
        e.expect_beat.vec = r.vec;
        e.expect_beat.entry_vtype = r.entry_vtype;
        e.expect_beat.carry_out = r.carry_out && !shortened;
        e.expect_beat.exit_vtype = !shortened ? r.exit_vtype : (found ? v : r.entry_vtype);
      end
      beat_q.push_back(e);
    end
  endtask

  task automatic expect_fail(uc_dlv_req_t rq, bit either);
    beat_expect_t e;
    e.ftq = rq.ftq;
    e.hit = 0;
    e.beat = 0;
    e.either = either;
    e.expect_beat = '0;
    beat_q.push_back(e);
  endtask

  // --------------------------------------------------------------------------
  // One cycle of the model, sampled just hits_before the rising edge
  // --------------------------------------------------------------------------

  int lk_uid_of_ftq         [int];
  int cycle = 0;
  int pend_part2_cycles = 0;

  task automatic model_cycle();
    bit      clear;
    bit      fill_take;
    uc_ctx_t c;
    int      avoid;
    c = this_ctx();
    clear = ic_flush_all || fence_i || sfence_valid;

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
          if (lk_resp[p].hit && lk_expect[p].uid != 0 &&
              int'(lk_resp[p].last_part) + 1 != lk_expect[p].parts) begin
            fail($sformatf(
                 "lookup port %0d way count %0d, model %0d",
                 p,
                 lk_resp[p].last_part + 1,
                 lk_expect[p].parts
                 ));
          end
          lk_last[p] = lk_saved[p];
          if (lk_resp[p].hit) lk_uid_of_ftq[int'(lk_resp[p].ftq)] = lk_expect[p].uid;
        end
      end else if (lk_resp_valid[p]) begin
        fail($sformatf("lookup port %0d responded without a request", p));
      end
      lk_expect_valid[p] = 0;
    end

    // Delivery beats
    if (dlv_valid && dlv_ready) begin
      beat_expect_t e;
      beats_seen++;
      if (beat_q.size() == 0) fail("delivery beat without a request");
      else begin
        e = beat_q.pop_front();
        checks++;
        if (dlv.ftq != e.ftq) fail("delivery beat for another entry");
        else if (e.either && !dlv.hit) begin
          // Check may fail: drop the rest of this entry's expected beats
          delivered_misses++;
          while (beat_q.size() > 0 && beat_q[0].ftq == e.ftq && beat_q[0].beat > 0) begin
            void'(beat_q.pop_front());
          end
          if (!(dlv.first && dlv.last && dlv.valid == 0))
            fail("failed delivery not one empty beat");
        end else if (!e.hit) begin
          delivered_misses++;
          if (dlv.hit) fail("delivery passed its check, model says it must fail");
          if (!(dlv.first && dlv.last && dlv.valid == 0))
            fail("failed delivery not one empty beat");
        end else begin
          if (e.beat == 0) delivered_hits++;
          if (!dlv.hit) fail("delivery failed its check, model says it must pass");
          else if (dlv != e.expect_beat) begin
            fail($sformatf(
                 "delivery beat %0d differs: valid %b/%b end %b/%b exit %h/%h co %0d/%0d",
                 e.beat,
                 dlv.valid,
                 e.expect_beat.valid,
                 dlv.entry_end,
                 e.expect_beat.entry_end,
                 dlv.exit_vtype,
                 e.expect_beat.exit_vtype,
                 dlv.carry_out,
                 e.expect_beat.carry_out
                 ));
          end
        end
      end
    end
    if (flush_all) beat_q.delete();

    // New lookups, against the tags of this cycle after its broadcast
    for (int p = 0; p < UcLookupPorts; p++) begin
      if (lk_valid[p] && !flush_all) begin
        int idx;
        lk_expect_valid[p] = 1;
        lk_saved[p] = lk[p];
        lk_expect[p] = '{known: 1, hit: 0, uid: 0, parts: 0};
        idx = find_record(lk[p].window, int'(lk[p].start), c, 0);
        if (idx >= 0 && !clear && !(evict_valid && refs_match(cache[idx], evict))) begin
          record_t r = cache[idx];
          bit ok;
          ok = !cfg.uop_cache_off && !ctx.single_step &&
              range_ok(r, int'(lk[p].end_parcel), lk[p].taken) &&
              (!r.vec || (!lk[p].vstate.unknown && lk[p].vstate.vtype == r.entry_vtype));
          lk_expect[p].uid = r.uid;
          lk_expect[p].parts = parts_of(r);
          lk_expect[p].hit = ok;
          if (ok && !r.certain) lk_expect[p].known = 0;
        end
      end
    end

    // Delivery request
    avoid = 0;
    if (req_valid && req_ready) begin
      int idx;
      avoid = int'(req.last_part) + 1;
      if (req.last_part == 2) pend_part2_cycles = 6;
      if (!flush_all) begin
        idx = find_record(req.window, int'(req.start), c, 0);
        if (idx < 0 || clear || (evict_valid && refs_match(
                cache[idx], evict
            )) || !range_ok(
                cache[idx], int'(req.end_parcel), req.taken
            )) begin
          expect_fail(req, 0);
        end else if (cache[idx].certain && lk_uid_of_ftq.exists(
                int'(req.ftq)
            ) && lk_uid_of_ftq[int'(req.ftq)] == cache[idx].uid &&
                int'(req.last_part) + 1 == parts_of(
                cache[idx]
            )) begin
          expect_beats(cache[idx], req, 0);
        end else begin
          expect_beats(cache[idx], req, 1);
        end
      end
    end
    if (pend_part2_cycles > 0) begin
      avoid++;
      pend_part2_cycles--;
    end

    // Commit of the entry completed in the previous cycle
    if (fb_pending) begin
      fb_pending = 0;
      if (!clear && !(evict_valid && refs_match(fb, evict))) begin
        int occupancy = 0;
        for (int i = cache.size() - 1; i >= 0; i--) begin
          if (same_identity(cache[i], fb.window, fb.start, fb.c, fb.global_page)) cache.delete(i);
        end
        foreach (cache[i]) begin
          if (cache[i].window[UcSetWidth-1:0] == fb.window[UcSetWidth-1:0]) begin
            occupancy += parts_of(cache[i]);
          end
        end
        if (occupancy + parts_of(fb) > UcWays - avoid) begin
          foreach (cache[i]) begin
            if (cache[i].window[UcSetWidth-1:0] == fb.window[UcSetWidth-1:0]) begin
              cache[i].certain = 0;
            end
          end
        end
        fb.uid = next_uid++;
        fb.certain = 1;
        cache.push_back(fb);
        commits_seen++;
      end
    end

    // Broadcast and clears
    if (clear) begin
      cache.delete();
      fb_active = 0;
    end else if (evict_valid) begin
      for (int i = cache.size() - 1; i >= 0; i--) begin
        if (refs_match(cache[i], evict)) cache.delete(i);
      end
      if (fb_active && refs_match(fb, evict)) fb_active = 0;
    end

    // Fill chunk
    fill_take = 0;
    if (fill_valid) begin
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
          if (is_vector(fill.uops[s])) fb.vec = 1;
          fb.uops.push_back(fill.uops[s]);
        end
        if (fb.uops.size() > UcWindowUops) fb_active = 0;
        if (fb_active && fill.last) begin
          fb.end_parcel = int'(fill.end_parcel);
          fb.carry_out  = fill.carry_out;
          fb.exit_vtype = fb.vec ? fill.exit_vstate.vtype : fb.entry_vtype;
          if (fb.vec && (fill.exit_vstate.unknown || fb_entry_unknown)) fb_active = 0;
          if (fb_active) fb_pending = 1;
          fb_active = 0;
        end
      end
    end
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
      if (p == 15 && len32) begin
        e.carry_out  = 1;
        e.end_parcel = 15;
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
          u.offset2 = offset_t'(p + int'(len32) + 1 <= 15 ? p + int'(len32) + 1 : p);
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
      c.ic = own;
      c.carried = carried;
      c.carried_ic = carried_ref;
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
    l.vstate = '{unknown: 0, tag: '0, vtype: e.entry_vtype};
    return l;
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------

  // Per-cycle requests set by the scenarios hits_before the falling edge
  bit         want_evict;
  ic_ref_t    want_evict_ref;
  bit         want_fence;
  bit         want_sfence;
  bit         want_flush;
  uc_lookup_t want_lk             [$];
  int         ready_percent = 100;
  bit         drive_enable = 0;

  // Configuration and context change only at the falling edge
  cfg_t       cfg_next;
  context_t   ctx_next;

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
      if (want_lk.size() > 0) begin
        lk_valid[p] = 1;
        lk[p] = want_lk.pop_front();
      end
    end
    if (!req_valid || req_ready_seen) begin
      req_valid = 0;
      if (req_q.size() > 0) begin
        req_valid = 1;
        req = req_q.pop_front();
      end
    end
    evict_valid = want_evict;
    evict = want_evict_ref;
    fence_i = want_fence;
    ic_flush_all = want_fence;
    sfence_valid = want_sfence;
    flush_all = want_flush;
    want_evict = 0;
    want_fence = 0;
    want_sfence = 0;
    want_flush = 0;
    dlv_ready = ($urandom_range(1, 100) <= ready_percent);
    #4;
    if (rst_n) model_cycle();
    req_ready_seen = req_ready;
    if (flush_all && req_valid) begin
      // a flush withdraws the request
      req_ready_seen = 1;
    end
    cycle++;
  endtask

  task automatic idle(int n);
    repeat (n) drive_cycle();
  endtask

  task automatic drain();
    int guard = 0;
    while ((fill_q.size() > 0 || req_q.size() > 0 || beat_q.size() > 0 || req_valid ||
            fb_pending) && guard < 2000) begin
      drive_cycle();
      guard++;
    end
    idle(3);
  endtask

  // Look up an entry and deliver it on a hit, in one call
  task automatic lookup_and_deliver(entry_t e, int end_parcel, bit taken, output bit hit);
    ftq_ptr_t f = ftq_ptr_t'(ftq_counter++);
    want_lk.push_back(lookup_of(e, f, end_parcel, taken));
    drive_cycle();
    drive_cycle();
    hit = lk_resp_valid[0] && lk_resp[0].hit;
    if (hit) begin
      uc_dlv_req_t rq;
      rq.ftq = f;
      rq.window = e.window;
      rq.start = offset_t'(e.start);
      rq.end_parcel = parcel_t'(end_parcel);
      rq.taken = taken;
      rq.last_part = lk_resp[0].last_part;
      rq.ways = lk_resp[0].ways;
      req_q.push_back(rq);
    end
  endtask

  task automatic reset_dut();
    rst_n = 0;
    lk_valid = '0;
    req_valid = 0;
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
    beat_q.delete();
    cache.delete();
    fb_active = 0;
    fb_pending = 0;
    req_ready_seen = 0;
    lk_uid_of_ftq.delete();
    for (int p = 0; p < UcLookupPorts; p++) lk_expect_valid[p] = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  entry_t ent;
  entry_t ent2;
  bit     hit;

  task automatic case_cold_loop();
    entry_t a;
    entry_t b;
    int hits_before;
    a = make_entry(pool_window[0], 0, 15, 0, 1);
    b = make_entry(pool_window[1], 0, 15, 0, 1);
    // both entries filled twice hits_before either is looked up again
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

  task automatic case_broadcast_every_cycle();
    ftq_ptr_t f;
    ent = make_entry(pool_window[3], 0, 15, 0, 0);
    queue_fill(ent, pool_ref[3], 0, '0, 0);
    drain();
    f = ftq_ptr_t'(ftq_counter++);
    want_lk.push_back(lookup_of(ent, f, ent.end_parcel, ent.taken));
    want_evict = 1;
    want_evict_ref = pool_ref[4];
    drive_cycle();
    want_evict = 1;
    want_evict_ref = pool_ref[5];
    drive_cycle();
    if (!(lk_resp_valid[0] && lk_resp[0].hit)) fail("broadcast case: lookup missed");
    else begin
      uc_dlv_req_t rq;
      rq.ftq = f;
      rq.window = ent.window;
      rq.start = offset_t'(ent.start);
      rq.end_parcel = parcel_t'(ent.end_parcel);
      rq.taken = ent.taken;
      rq.last_part = lk_resp[0].last_part;
      rq.ways = lk_resp[0].ways;
      // the third broadcast hits the window in its delivery cycle
      want_evict = 1;
      want_evict_ref = pool_ref[0];
      drive_cycle();
      req_q.push_back(rq);
      want_evict = 1;
      want_evict_ref = pool_ref[3];
      drive_cycle();
    end
    drain();
    lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
    if (hit) fail("broadcast case: window hits after its line was broadcast");
    drain();
  endtask

  task automatic case_twelve_uops();
    int hits_before = delivered_hits;
    ent = make_entry(pool_window[4], 0, 15, 0, 0);
    while (ent.uops.size() < 12) begin
      ent = make_entry(pool_window[4], 0, 15, 0, 0);
      // pad with cracked uops of the last instruction
      while (ent.uops.size() < 12 && !ent.carry_out) begin
        uop_t u = ent.uops[ent.uops.size()-1];
        ent.uops.push_back(u);
      end
    end
    while (ent.uops.size() > 12) void'(ent.uops.pop_back());
    ent.end_parcel = inst_last(ent.uops[11]);
    ent.carry_out = 0;
    ent.taken = 0;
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
    drain();
  endtask

  task automatic case_carry_only();
    entry_t next;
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
    if (!hit) fail("carry only: zero-uop window misses");
    lookup_and_deliver(next, next.end_parcel, next.taken, hit);
    if (!hit) fail("carry only: carried-in window misses");
    drain();
    // the carried line's broadcast clears the next window too
    want_evict = 1;
    want_evict_ref = pool_ref[2];
    drive_cycle();
    lookup_and_deliver(next, next.end_parcel, next.taken, hit);
    if (hit) fail("carry only: carried-in window survives the broadcast of its carried line");
    drain();
  endtask

  task automatic case_commit_meets_read();
    uc_dlv_req_t rq;
    ftq_ptr_t    f;
    ent = make_entry(pool_window[7], 0, 15, 0, 0);
    queue_fill(ent, pool_ref[4], 0, '0, 0);
    drain();
    f = ftq_ptr_t'(ftq_counter++);
    want_lk.push_back(lookup_of(ent, f, ent.end_parcel, ent.taken));
    drive_cycle();
    drive_cycle();
    if (!(lk_resp_valid[0] && lk_resp[0].hit)) begin
      fail("commit against read: lookup missed");
      return;
    end
    rq.ftq = f;
    rq.window = ent.window;
    rq.start = offset_t'(ent.start);
    rq.end_parcel = parcel_t'(ent.end_parcel);
    rq.taken = ent.taken;
    rq.last_part = lk_resp[0].last_part;
    rq.ways = lk_resp[0].ways;
    // refill of the same window whose commit lands in the delivery cycle
    begin
      entry_t   again = ent;
      ftq_ptr_t g = ftq_ptr_t'(ftq_counter++);
      uc_fill_t c = '0;
      c.ftq   = g;
      c.first = 1;
      c.last  = 1;
      c.count = uc_count_t'((again.uops.size() > 8) ? 8 : again.uops.size());
      for (int s = 0; s < int'(c.count); s++) c.uops[s] = again.uops[s];
      if (again.uops.size() > 8) begin
        c.end_parcel = parcel_t'(inst_last(again.uops[7]));
        c.carry_out  = 0;
      end else begin
        c.end_parcel = parcel_t'(again.end_parcel);
        c.carry_out  = again.carry_out;
      end
      c.window = again.window;
      c.start = '0;
      c.ctx = this_ctx();
      c.ic_valid = 1;
      c.ic = pool_ref[4];
      c.entry_vstate = '{unknown: 0, tag: '0, vtype: again.entry_vtype};
      c.exit_vstate = '{unknown: 0, tag: '0, vtype: again.exit_vtype};
      fill_q.push_back(c);
      fill_gap_q.push_back(0);
    end
    drive_cycle();
    req_q.push_back(rq);
    drain();
    lookup_and_deliver(ent, ent.end_parcel, ent.taken, hit);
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
    reset_dut();
    // access in the first cycle after reset
    want_lk.push_back(lookup_of(ent, ftq_ptr_t'(ftq_counter++), ent.end_parcel, ent.taken));
    ent2 = make_entry(pool_window[8], 0, 15, 0, 1);
    queue_fill(ent2, pool_ref[1], 0, '0, 0);
    drive_cycle();
    drive_cycle();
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
            1, 14
        ) : 0);
        int w = $urandom_range(0, WindowPool - 1);
        int own = $urandom_range(0, RefPool - 1);
        int flags = ($urandom_range(0, 19) == 0) ? $urandom_range(1, 4) : 0;
        e = make_entry(
            pool_window[w],
            start,
            $urandom_range(
                0, 3
            ) == 0 ? $urandom_range(
                4, 15
            ) : 15,
            $urandom_range(
                0, 3
            ) == 0,
            $urandom_range(
                0, 2)
        );
        if ($urandom_range(0, 7) == 0 && e.uops.size() > 0 && !e.carry_out) begin
          for (int k = 0; k < 10; k++) e.uops.push_back(e.uops[e.uops.size()-1]);
        end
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
              end_parcel = $urandom_range(0, 15);
              taken = $urandom_range(0, 1);
            end
            want_lk.push_back(lookup_of(e, ftq_ptr_t'(ftq_counter++), end_parcel, taken));
          end
        end
      end
      if (r < 25) begin
        want_evict = 1;
        want_evict_ref = pool_ref[$urandom_range(0, RefPool-1)];
      end else if (r < 27) begin
        want_fence = 1;
      end else if (r < 29) begin
        want_sfence = 1;
      end else if (r < 33) begin
        want_flush = 1;
      end else if (r < 35) begin
        cfg_next.uop_cache_off = !cfg_next.uop_cache_off;
      end else if (r < 38) begin
        ctx_next.satp.asid = asid_t'($urandom_range(1, 2));
      end
      drive_cycle();

      // Deliver each hit seen in this cycle, sometimes with a stale or wrong hint
      for (int p = 0; p < UcLookupPorts; p++) begin
        if (lk_resp_valid[p] && lk_resp[p].hit && req_q.size() < 6) begin
          uc_dlv_req_t rq;
          rq.ftq = lk_resp[p].ftq;
          rq.window = lk_last[p].window;
          rq.start = lk_last[p].start;
          rq.end_parcel = lk_last[p].end_parcel;
          rq.taken = lk_last[p].taken;
          rq.last_part = lk_resp[p].last_part;
          rq.ways = lk_resp[p].ways;
          // a wrong hint must fail the check or deliver the right window
          if ($urandom_range(0, 19) == 0) begin
            rq.ways[0] = uc_way_t'($urandom);
            lk_uid_of_ftq[int'(rq.ftq)] = -1;
          end
          req_q.push_back(rq);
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
    for (int i = 0; i < WindowPool; i++) begin
      // three windows share each of a few sets, the rest are spread
      pool_window[i] = window_addr_t'((i < 9) ? ((i % 3) + 64 * (i / 3 + 1)) : (i * 5 + 1000));
    end
    for (int i = 0; i < RefPool; i++) pool_ref[i] = ic_ref_t'(i * 7 + 3);

    reset_dut();
    case_cold_loop();
    case_two_ends();
    case_broadcast_every_cycle();
    case_twelve_uops();
    case_shortened_vset();
    case_carry_only();
    case_commit_meets_read();
    case_fill_rules();
    case_reset_mid_traffic();
    $display("directed cases done: %0d checks, %0d errors", checks, errors);
    ready_percent = 70;
    random_traffic(RandomCycles);
    ready_percent = 100;
    cfg_next.uop_cache_off = 0;
    drain();
    $display(
        "random: %0d checks, %0d lookup hits, %0d commits, %0d beats, %0d hits delivered, %0d failed checks, %0d shortened",
        checks, hits_seen, commits_seen, beats_seen, delivered_hits, delivered_misses,
        shortened_seen);
    if (beat_q.size() != 0) fail("expected delivery beats left over");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
