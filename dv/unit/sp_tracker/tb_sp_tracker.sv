// ============================================================================
// tb_sp_tracker.sv
// Stack tracker testbench with a sequential delta model
// ============================================================================

module tb_sp_tracker;

  import flu_pkg::*;
  import flu_uop_cache_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int RandomGroups = 6000;
  localparam int Watchdog = 300000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Reset asserted with an edge at start
  initial #1 rst_n = 1'b0;

  always #5 clk = !clk;

  logic           [ DeliverWidth-1:0] in_valid;
  uq_uop_t                            in_uop         [ DeliverWidth];
  logic                               in_ready;
  logic           [ DeliverWidth-1:0] seq_sp;
  logic           [ DeliverWidth-1:0] out_valid;
  uq_uop_t                            out_uop        [ DeliverWidth];
  logic                               out_ready;
  logic                               flush_all;
  logic                               restore_valid;
  sp_delta_t                          restore_delta;
  vstate_t                            restore_vstate;
  cfg_t                               cfg;
  logic                               ckpt_valid;
  ftq_ptr_t                           ckpt_ftq;
  sp_delta_t                          ckpt_delta;
  vstate_t                            ckpt_vstate;
  logic                               cut_valid;
  sp_delta_t                          cut_delta;
  vstate_t                            cut_vstate;
  sp_delta_t                          start_delta;
  vstate_t                            start_vstate;
  sp_delta_t                          uc_rel         [ DeliverWidth];
  logic           [ DeliverWidth-1:0] uc_abs;
  logic           [ DeliverWidth-1:0] uc_reset;
  uc_beat_entry_t                     uc_entry       [ DeliverWidth];
  logic           [ DeliverWidth-1:0] uc_end;
  sp_delta_t                          uc_net         [UcBeatEntries];
  logic           [UcBeatEntries-1:0] uc_net_abs;

  flu_sp_tracker u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .uq_valid_i        (in_valid),
      .uq_i              (in_uop),
      .uq_ready_o        (in_ready),
      .seq_sp_i          (seq_sp),
      .uc_rel_i          (uc_rel),
      .uc_abs_i          (uc_abs),
      .uc_reset_i        (uc_reset),
      .uc_entry_i        (uc_entry),
      .uc_end_i          (uc_end),
      .uc_net_i          (uc_net),
      .uc_net_abs_i      (uc_net_abs),
      .uq_valid_o        (out_valid),
      .uq_o              (out_uop),
      .uq_ready_i        (out_ready),
      .flush_all_i       (flush_all),
      .restore_valid_i   (restore_valid),
      .restore_sp_delta_i(restore_delta),
      .restore_vstate_i  (restore_vstate),
      .cfg_i             (cfg),
      .cut_valid_i       (cut_valid),
      .cut_delta_i       (cut_delta),
      .cut_vstate_i      (cut_vstate),
      .out_start_delta_o (start_delta),
      .out_start_vstate_o(start_vstate),
      .sp_ckpt_valid_o   (ckpt_valid),
      .sp_ckpt_ftq_o     (ckpt_ftq),
      .sp_ckpt_delta_o   (ckpt_delta),
      .sp_ckpt_vstate_o  (ckpt_vstate)
  );

  int cycle;
  int errors;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // --------------------------------------------------------------------------
  // Uop builders
  // --------------------------------------------------------------------------

  typedef uq_uop_t list_t[$];

  localparam int Sp = 2;

  function automatic reg_t x(int index);
    reg_t r;
    r = '0;
    if (index != 0) begin
      r.rclass = RC_INT;
      r.idx    = RegIdxWidth'(index);
    end
    return r;
  endfunction

  function automatic uq_uop_t blank();
    uq_uop_t u;
    u                   = '0;
    u.uop.len32         = 1'b1;
    u.uop.crack_cnt     = CrackWidth'(1);
    u.uop.last          = 1'b1;
    u.vstate.vtype.vsew = 3'($urandom_range(0, 3));
    u.sp_delta          = sp_delta_t'($urandom());
    return u;
  endfunction

  function automatic uq_uop_t alu(logic [OpWidth-1:0] op, int rd, int rs1, int rs2, int value);
    uq_uop_t u;
    u            = blank();
    u.uop.cls    = CLS_ALU;
    u.uop.op     = op;
    u.uop.dst    = x(rd);
    u.uop.src[0] = x(rs1);
    u.uop.src[1] = x(rs2);
    u.uop.imm    = (rs2 == 0) ? 32'($signed(12'(value))) : 32'b0;
    return u;
  endfunction

  function automatic uq_uop_t addi(int rd, int rs1, int value);
    return alu(OP_ADD, rd, rs1, 0, value);
  endfunction

  function automatic uq_uop_t add(int rd, int rs1, int rs2);
    return alu(OP_ADD, rd, rs1, rs2, 0);
  endfunction

  function automatic uq_uop_t mem(uop_class_e cls, int data, int base, int value, logic fp);
    uq_uop_t u;
    u            = blank();
    u.uop.cls    = cls;
    u.uop.op     = fp ? (OP_MEM_FP + OpWidth'(3)) : OpWidth'(3);
    u.uop.imm    = 32'($signed(12'(value)));
    u.uop.src[0] = x(base);
    if (cls == CLS_LOAD) begin
      u.uop.dst = fp ? reg_t'{rclass: RC_FP, idx: RegIdxWidth'(data)} : x(data);
    end else begin
      u.uop.src[1]   = fp ? reg_t'{rclass: RC_FP, idx: RegIdxWidth'(data)} : x(data);
      u.uop.mf_store = 1'b1;
    end
    return u;
  endfunction

  // Two-uop ROM sequence of a CSR access reading rs1
  function automatic list_t csr_write(int rs1);
    list_t   l;
    uq_uop_t head;
    uq_uop_t body;
    head               = blank();
    head.uop.cls       = CLS_SYSTEM;
    head.uop.op        = OP_DRAIN;
    head.uop.crack_cnt = CrackWidth'(2);
    head.uop.last      = 1'b0;
    head.from_rom      = 1'b1;
    body               = blank();
    body.uop.cls       = CLS_SYSTEM;
    body.uop.op        = OP_CSRRW;
    body.uop.src[0]    = x(rs1);
    body.uop.imm       = 32'h340;
    body.uop.crack_idx = CrackWidth'(1);
    body.uop.crack_cnt = CrackWidth'(2);
    body.from_rom      = 1'b1;
    body.vstate        = head.vstate;
    l.push_back(head);
    l.push_back(body);
    return l;
  endfunction

  // Vector crack of count uops; the scalar is read by the uops in reads
  function automatic list_t vector(int count, int rs1, int reads);
    list_t l;
    for (int i = 0; i < count; i++) begin
      uq_uop_t u;
      u = blank();
      u.uop.cls = CLS_VALU;
      u.uop.op = 10'h044;
      u.uop.dst = '{rclass: RC_VEC, idx: RegIdxWidth'(8 + i)};
      u.uop.src[0] = (reads == 0 || i < reads) ? x(rs1) : '{rclass: RC_VEC, idx: RegIdxWidth'(33)};
      u.uop.src[1] = '{rclass: RC_VEC, idx: RegIdxWidth'(16 + i)};
      u.uop.crack_idx = CrackWidth'(i);
      u.uop.crack_cnt = CrackWidth'(count);
      u.uop.last = (i == count - 1);
      if (i > 0) u.vstate = l[0].vstate;
      l.push_back(u);
    end
    return l;
  endfunction

  // Vector crack of count uops whose uops from index first on read the scalar
  function automatic list_t vector_late(int count, int rs1, int first);
    list_t l;
    l = vector(count, rs1, 0);
    for (int i = 0; i < first && i < count; i++) begin
      l[i].uop.src[0] = '{rclass: RC_VEC, idx: RegIdxWidth'(33)};
    end
    return l;
  endfunction

  // One uop that stands for an instruction that cannot execute
  function automatic uq_uop_t fault_uop();
    uq_uop_t u;
    u         = blank();
    u.uop.cls = CLS_FAULT;
    u.uop.op  = OP_FAULT_ILLEGAL;
    return u;
  endfunction

  function automatic uq_uop_t vset(int rs1);
    uq_uop_t u;
    u            = blank();
    u.uop.cls    = CLS_VSET;
    u.uop.op     = OP_VSETVLI;
    u.uop.dst    = x(10);
    u.uop.src[0] = x(rs1);
    return u;
  endfunction

  function automatic uq_uop_t fused_li(int rd);
    uq_uop_t u;
    u             = alu(OP_LI, rd, 0, 0, 0);
    u.uop.imm     = 32'h0001_2345;
    u.uop.fuse    = FUSE_LUI_ADDI;
    u.uop.offset2 = offset_t'(2);
    u.uop.len32_2 = 1'b1;
    return u;
  endfunction

  function automatic uq_uop_t fused_add_ld(int rd, int rs1, int rs2, int value);
    uq_uop_t u;
    u             = mem(CLS_LOAD, rd, rs1, value, 1'b0);
    u.uop.op      = OP_MEM_INDEXED + OpWidth'(3);
    u.uop.src[1]  = x(rs2);
    u.uop.fuse    = FUSE_ADD_LD;
    u.uop.offset2 = offset_t'(2);
    u.uop.len32_2 = 1'b1;
    return u;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model (doc/sp_tracker.rst, applied one uop at a time)
  // --------------------------------------------------------------------------

  int       model_delta;
  logic     model_off;
  logic     model_first;
  ftq_ptr_t model_last_ftq;
  vstate_t  model_last_vstate;

  function automatic logic is_sp(reg_t r);
    return r.rclass == RC_INT && r.idx == RegIdxWidth'(Sp);
  endfunction

  function automatic logic touches(uq_uop_t u);
    return is_sp(u.uop.dst) || is_sp(u.uop.src[0]) || is_sp(u.uop.src[1]) || is_sp(u.uop.src[2]);
  endfunction

  function automatic int sext12(logic [31:0] value);
    return int'($signed(value[11:0]));
  endfunction

  list_t    expect_out     [$];
  uq_uop_t  want_queue     [$];
  ftq_ptr_t want_ckpt_ftq  [$];
  int       want_ckpt_delta[$];
  logic     want_ckpt_maybe[$];

  // Stored stack fields of a uop-cache beat, as the fill former writes
  // them, and the beat entry of each slot
  typedef struct {
    logic cached;
    logic mark[DeliverWidth];
    int   rel[DeliverWidth];
    logic absolute[DeliverWidth];
    logic reset[DeliverWidth];
    int   entry[DeliverWidth];
    logic ends[DeliverWidth];
    int   net[UcBeatEntries];
    logic net_absolute[UcBeatEntries];
  } side_t;

  side_t model_side;

  function automatic uq_uop_t make_sync(uq_uop_t u, vstate_t previous);
    uq_uop_t s;
    s                = '0;
    s.uop.cls        = CLS_ALU;
    s.uop.op         = OP_SP_SYNC;
    s.uop.dst        = x(Sp);
    s.uop.src[0]     = x(Sp);
    s.uop.imm        = 32'(model_delta);
    s.uop.offset     = u.uop.offset;
    s.uop.len32      = u.uop.len32;
    s.uop.crack_cnt  = CrackWidth'(1);
    s.uop.last       = 1'b1;
    s.ftq            = u.ftq;
    s.vstate         = (u.uop.cls == CLS_VSET) ? previous : u.vstate;
    s.from_uop_cache = u.from_uop_cache;
    s.from_rom       = u.from_rom;
    s.sp_delta       = '0;
    return s;
  endfunction

  function automatic void model_group(list_t g);
    for (int i = 0; i < g.size(); i++) begin
      uq_uop_t u;
      uq_uop_t r;
      logic    single;
      logic    adjust;
      logic    rebase;
      logic    whole;
      vstate_t previous;

      u        = g[i];
      r        = u;
      previous = model_last_vstate;

      // FTQ entry start: checkpoint and disable bit. A beat of the uop
      // cache gives the checkpoint of the first entry it starts in each cycle.
      if (model_first || u.ftq != model_last_ftq) begin
        model_off = cfg.sp_tracker_off;
        want_ckpt_ftq.push_back(u.ftq);
        want_ckpt_delta.push_back(model_delta);
        want_ckpt_maybe.push_back(model_side.cached);
      end
      model_first = 1'b0;
      model_last_ftq = u.ftq;
      model_last_vstate = u.vstate;

      single = (u.uop.crack_idx == 0) && u.uop.last;
      adjust = single && u.uop.cls == CLS_ALU && u.uop.op == OP_ADD && is_sp(u.uop.dst) &&
          is_sp(u.uop.src[0]) && u.uop.src[1].rclass == RC_NONE;
      rebase = single && is_sp(u.uop.src[0]) && !is_sp(u.uop.dst) && !is_sp(u.uop.src[1]) &&
          !is_sp(u.uop.src[2]) &&
          (u.uop.cls == CLS_LOAD || u.uop.cls == CLS_STORE ||
           (u.uop.cls == CLS_ALU && u.uop.op == OP_ADD && u.uop.src[1].rclass == RC_NONE));

      // Any uop of the rest of the instruction within this group, any uop
      // of the whole instruction at the first uop of a multi-uop one, or for
      // the uop cache the reset point stored by the fill
      whole = 1'b0;
      for (int j = i; j < g.size(); j++) begin
        if (touches(g[j])) whole = 1'b1;
        if (g[j].uop.last) break;
      end
      if ((u.uop.crack_idx == 0) && !u.uop.last && model_side.mark[i]) whole = 1'b1;
      if (model_side.cached) whole = model_side.reset[i];

      if (model_off) begin
        if (model_delta != 0) begin
          want_queue.push_back(make_sync(u, previous));
          model_delta = 0;
        end
      end else if (adjust) begin
        int sum;
        sum = model_delta + sext12(u.uop.imm);
        if (sum > 2047 || sum < -2048) begin
          want_queue.push_back(make_sync(u, previous));
          sum = sext12(u.uop.imm);
        end
        model_delta  = sum;
        r.uop.op     = OP_SP_ADJUST;
        r.uop.dst    = '0;
        r.uop.src[0] = '0;
      end else if (rebase) begin
        r.uop.imm = 32'(sext12(u.uop.imm) + model_delta);
      end else if (whole) begin
        if (model_delta != 0) begin
          want_queue.push_back(make_sync(u, previous));
        end
        model_delta = 0;
      end
      r.sp_delta = sp_delta_t'(model_delta);
      want_queue.push_back(r);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  list_t shown;
  side_t shown_side;

  // Under a uop-cache beat the sequencer's marks hold whatever it shows,
  // here random bits
  logic [DeliverWidth-1:0] noise_sp;

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      seq_sp[slot] = shown_side.cached ? noise_sp[slot] : (showing && shown_side.mark[slot]);
    end
  end
  logic     showing;
  logic     took;
  ftq_ptr_t got_ckpt_ftq     [$];
  int       got_ckpt_delta   [$];
  uq_uop_t  got_queue        [$];
  uq_uop_t  seen             [$];
  int       compared;
  int       syncs_seen;
  int       adjusts_seen;
  int       groups_taken;
  int       show_cycles;
  int       last_show_cycles;
  int       held_cycles;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
    if (!rst_n) begin
      if (in_ready !== 1'b0 && in_ready !== 1'b1) fail("ready unknown in reset");
      model_delta       = 0;
      model_off         = 1'b0;
      model_first       = 1'b1;
      model_last_ftq    = '0;
      model_last_vstate = '0;
      want_queue.delete();
      got_queue.delete();
      want_ckpt_ftq.delete();
      want_ckpt_delta.delete();
      want_ckpt_maybe.delete();
      got_ckpt_ftq.delete();
      got_ckpt_delta.delete();
      took = 1'b0;
    end else begin
      if (showing) show_cycles++;
      if (!in_ready && !flush_all) held_cycles++;

      // Input transfer
      if (in_valid[0] && in_ready && !flush_all) begin
        took = 1'b1;
        model_side = shown_side;
        model_group(shown);
        groups_taken++;
        last_show_cycles = show_cycles;
        held_cycles      = 0;
      end

      // Output transfer
      if (out_ready && !flush_all) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (out_valid[slot]) begin
            got_queue.push_back(out_uop[slot]);
            seen.push_back(out_uop[slot]);
            if (out_uop[slot].uop.op == OP_SP_SYNC && out_uop[slot].uop.cls == CLS_ALU)
              syncs_seen++;
            if (out_uop[slot].uop.op == OP_SP_ADJUST) adjusts_seen++;
          end
        end
      end
      while (got_queue.size() > 0 && want_queue.size() > 0) begin
        uq_uop_t got;
        uq_uop_t want;
        got  = got_queue.pop_front();
        want = want_queue.pop_front();
        compared++;
        if (got !== want) begin
          fail($sformatf(
               "uop %0d: got op %0d dst %h src0 %h imm %h delta %0d, expected op %0d dst %h src0 %h imm %h delta %0d",
               compared,
               got.uop.op,
               got.uop.dst,
               got.uop.src[0],
               got.uop.imm,
               $signed(
                   got.sp_delta
               ),
               want.uop.op,
               want.uop.dst,
               want.uop.src[0],
               want.uop.imm,
               $signed(
                   want.sp_delta
               )
               ));
          if (got.vstate !== want.vstate || got.ftq !== want.ftq || got.uop.offset !== want.uop.offset) begin
            fail("vstate, ftq or offset differs");
          end
        end
      end

      // Checkpoints, which can leave ahead of the rest of their group
      if (ckpt_valid && !flush_all) begin
        got_ckpt_ftq.push_back(ckpt_ftq);
        got_ckpt_delta.push_back(int'($signed(ckpt_delta)));
      end
      while (got_ckpt_ftq.size() > 0 && want_ckpt_ftq.size() > 0) begin
        ftq_ptr_t got_ftq;
        ftq_ptr_t want_ftq;
        int       got_delta;
        int       want_delta;
        while ((want_ckpt_ftq.size() > 1) && want_ckpt_maybe[0] &&
               (want_ckpt_ftq[0] != got_ckpt_ftq[0])) begin
          void'(want_ckpt_ftq.pop_front());
          void'(want_ckpt_delta.pop_front());
          void'(want_ckpt_maybe.pop_front());
        end
        got_ftq    = got_ckpt_ftq.pop_front();
        got_delta  = got_ckpt_delta.pop_front();
        want_ftq   = want_ckpt_ftq.pop_front();
        want_delta = want_ckpt_delta.pop_front();
        void'(want_ckpt_maybe.pop_front());
        if (got_ftq !== want_ftq || got_delta != want_delta) begin
          fail($sformatf(
               "checkpoint ftq %h delta %0d, expected %h %0d",
               got_ftq,
               got_delta,
               want_ftq,
               want_delta
               ));
        end
      end

      // Flush and restore
      if (flush_all) begin
        want_queue.delete();
        got_queue.delete();
        want_ckpt_ftq.delete();
        want_ckpt_delta.delete();
        want_ckpt_maybe.delete();
        got_ckpt_ftq.delete();
        got_ckpt_delta.delete();
        model_first = 1'b1;
        if (restore_valid) begin
          model_delta       = int'($signed(restore_delta));
          model_last_vstate = restore_vstate;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Source
  // --------------------------------------------------------------------------

  list_t    groups        [$];
  side_t    sides         [$];
  int       ready_percent;
  ftq_ptr_t ftq_now;
  logic     entry_open;
  list_t    crack_rest;

  task automatic drive_step();
    @(negedge clk);
    if (took) begin
      showing = 1'b0;
      took    = 1'b0;
    end
    if (flush_all) begin
      showing = 1'b0;
      groups.delete();
      sides.delete();
      cache_items.delete();
      crack_rest.delete();
      ftq_now    = ftq_inc(ftq_now, 2);
      entry_open = 1'b0;
    end
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    if (!showing && groups.size() > 0) begin
      shown       = groups.pop_front();
      shown_side  = sides.pop_front();
      showing     = 1'b1;
      show_cycles = 0;
    end
    in_valid = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      in_uop[slot] = '0;
      if (showing && slot < shown.size()) begin
        in_valid[slot] = 1'b1;
        in_uop[slot]   = shown[slot];
      end
    end
    drive_side(showing ? shown_side : legacy_side());
    noise_sp  = DeliverWidth'($urandom());
    out_ready = ($urandom_range(0, 99) < ready_percent);
  endtask

  task automatic run_until_empty();
    int guard;
    guard = 0;
    // A group of several adjustments is placed over as many cycles after it
    // was taken, so wait for the skid and the output register to drain
    while (groups.size() > 0 || showing || !in_ready || (out_valid != '0)) begin
      drive_step();
      guard++;
      if (guard > 10000) $fatal(1, "source stuck");
    end
    repeat (3) drive_step();
  endtask

  // Places a list in one new FTQ entry
  function automatic list_t in_entry(list_t l);
    int parcel;
    ftq_now = ftq_inc(ftq_now, 1);
    parcel  = 0;
    foreach (l[i]) begin
      l[i].ftq        = ftq_now;
      l[i].uop.offset = offset_t'(parcel);
      if (l[i].uop.last) parcel += 2;
    end
    return l;
  endfunction

  // Runs one directed group and checks the output ops, immediates and deltas
  task automatic directed(list_t g, logic [OpWidth-1:0] ops[$], int imms[$], int deltas[$]);
    run_until_empty();
    seen.delete();
    push_group(g, group_marks(g));
    run_until_empty();
    check_seen(ops, imms, deltas);
  endtask

  task automatic check_seen(logic [OpWidth-1:0] ops[$], int imms[$], int deltas[$]);
    if (seen.size() != ops.size()) begin
      fail($sformatf("directed group: %0d uops out, expected %0d", seen.size(), ops.size()));
    end else begin
      foreach (ops[i]) begin
        if (seen[i].uop.op != ops[i] || int'($signed(
                seen[i].uop.imm
            )) != imms[i] || int'($signed(
                seen[i].sp_delta
            )) != deltas[i]) begin
          fail($sformatf(
               "directed uop %0d: op %0d imm %0d delta %0d, expected %0d %0d %0d",
               i,
               seen[i].uop.op,
               $signed(
                   seen[i].uop.imm
               ),
               $signed(
                   seen[i].sp_delta
               ),
               ops[i],
               imms[i],
               deltas[i]
               ));
        end
      end
    end
  endtask

  // Random instruction of the stack mix
  function automatic list_t random_instruction();
    list_t l;
    int    rd;
    rd = $urandom_range(1, 31);
    if (rd == Sp) rd = 8;
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2:
      l.push_back(addi(Sp, Sp, ($urandom_range(0, 3) == 0) ? -2048 : $urandom_range(0, 4095) - 2048
                  ));
      3, 4:
      l.push_back(mem(CLS_STORE, rd, Sp, $urandom_range(0, 4095) - 2048, 1'($urandom_range(0, 1))));
      5, 6:
      l.push_back(mem(CLS_LOAD, rd, Sp, $urandom_range(0, 4095) - 2048, 1'($urandom_range(0, 1))));
      7: l.push_back(addi(rd, Sp, $urandom_range(0, 4095) - 2048));
      8: l.push_back(add(rd, Sp, $urandom_range(0, 31)));
      9: l.push_back(addi(Sp, rd, 0));
      10: l.push_back(mem(CLS_LOAD, Sp, Sp, 8, 1'b0));
      11: l.push_back(mem(CLS_STORE, Sp, Sp, 0, 1'b0));
      12: l = csr_write(($urandom_range(0, 1) == 0) ? Sp : rd);
      13:
      l = vector($urandom_range(1, 12), ($urandom_range(0, 1) == 0) ? Sp : rd,
                 $urandom_range(0, 2));
      14: l.push_back(vset(($urandom_range(0, 1) == 0) ? Sp : rd));
      15: l.push_back(fused_li(($urandom_range(0, 2) == 0) ? Sp : rd));
      16:
      l.push_back(fused_add_ld(rd, ($urandom_range(0, 1) == 0) ? Sp : rd, $urandom_range(0, 31), 16
                  ));
      17: l.push_back(addi(Sp, Sp, 0));
      18:
      l = vector_late($urandom_range(2, 12), ($urandom_range(0, 1) == 0) ? Sp : rd,
                      $urandom_range(1, 11));
      default: l.push_back(add(rd, $urandom_range(0, 31), $urandom_range(0, 31)));
    endcase
    return l;
  endfunction

  // Builds one group of at most DeliverWidth uops with at most one FTQ-entry
  // start, keeping a ROM sequence whole
  int parcel_now;
  logic [DeliverWidth-1:0] random_marks;

  function automatic list_t random_group();
    list_t g;
    int    size;
    logic  started;
    size    = $urandom_range(1, DeliverWidth);
    started = 1'b0;
    random_marks = '0;
    while (g.size() < size) begin
      list_t l;
      if (crack_rest.size() > 0) begin
        g.push_back(crack_rest.pop_front());
        continue;
      end
      l = random_instruction();
      if (l[0].from_rom && g.size() + l.size() > size) break;
      if (!entry_open || $urandom_range(0, 9) == 0) begin
        if (started) break;
        ftq_now    = ftq_inc(ftq_now, 1);
        entry_open = 1'b1;
        started    = 1'b1;
        parcel_now = 0;
      end
      foreach (l[i]) begin
        l[i].ftq        = ftq_now;
        l[i].uop.offset = offset_t'(parcel_now % Parcels);
      end
      parcel_now += 2;
      random_marks[g.size()] = inst_mark(l);
      foreach (l[i]) begin
        if (g.size() < size) g.push_back(l[i]);
        else crack_rest.push_back(l[i]);
      end
    end
    if (g.size() == 0) begin
      g.push_back(add(8, 9, 10));
      g[0].ftq = ftq_now;
    end
    return g;
  endfunction

  // --------------------------------------------------------------------------
  // Uop-cache beats
  // --------------------------------------------------------------------------

  // A cached entry holds whole instructions without ROM uops, and every uop
  // carries the delta before it from the entry start, absolute after a reset
  // point, as the fill former stores it. An entry whose relative delta does
  // not fit 12 bits is never cached, so it is not generated. Items are
  // packed into beats of up to eight slots and three entries, and an entry
  // without uops takes a beat entry and no slot.
  typedef struct {
    logic    has_uop;
    uq_uop_t u;
    int      rel;
    logic    absolute;
    logic    reset;
    int      entry;
    logic    last;
    int      net;
    logic    net_absolute;
  } cache_item_t;

  cache_item_t cache_items             [$];
  int          cache_entries;
  logic        cache_phase;
  int          cache_beats;
  int          cache_multi_entry_beats;
  int          cache_split_entries;

  function automatic side_t legacy_side(logic [DeliverWidth-1:0] marks = '0);
    side_t side;
    side = '{default: '0};
    for (int slot = 0; slot < DeliverWidth; slot++) side.mark[slot] = marks[slot];
    return side;
  endfunction

  // The sequencer marks the first uop of a ROM or vector instruction that
  // names sp anywhere
  function automatic logic inst_mark(list_t l);
    logic names;
    names = 1'b0;
    foreach (l[i]) names = names || touches(l[i]);
    return (l[0].from_rom || (l[0].uop.cls == CLS_VALU)) && names;
  endfunction

  // Marks of a group of whole instructions
  function automatic logic [DeliverWidth-1:0] group_marks(list_t g);
    logic [DeliverWidth-1:0] marks;
    marks = '0;
    for (int i = 0; i < g.size(); i++) begin
      if (g[i].uop.crack_idx == 0) begin
        list_t l;
        for (int j = i; j < g.size(); j++) begin
          l.push_back(g[j]);
          if (g[j].uop.last) break;
        end
        marks[i] = inst_mark(l);
      end
    end
    return marks;
  endfunction

  task automatic push_group(list_t g, logic [DeliverWidth-1:0] marks);
    groups.push_back(g);
    sides.push_back(legacy_side(marks));
  endtask

  task automatic drive_side(side_t side);
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      uc_rel[slot]   = sp_delta_t'(side.rel[slot]);
      uc_abs[slot]   = side.absolute[slot];
      uc_reset[slot] = side.reset[slot];
      uc_entry[slot] = uc_beat_entry_t'(side.entry[slot]);
      uc_end[slot]   = side.ends[slot];
    end
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      uc_net[entry]     = sp_delta_t'(side.net[entry]);
      uc_net_abs[entry] = side.net_absolute[entry];
    end
  endtask

  // Builds one entry into the item queue, or nothing when its deltas would
  // not fit
  function automatic logic make_cache_entry();
    list_t       l;
    cache_item_t items    [$];
    int          count;
    int          running;
    logic        absolute;
    logic        wide;
    ftq_ptr_t    ftq;
    int          parcel;
    ftq    = ftq_inc(ftq_now, 1);
    count  = $urandom_range(0, 7);
    parcel = 0;
    if ($urandom_range(0, 9) == 0) count = 0;
    for (int inst = 0; inst < count; inst++) begin
      list_t one;
      do begin
        one = random_instruction();
      end while (one[0].from_rom);
      foreach (one[i]) begin
        one[i].ftq            = ftq;
        one[i].uop.offset     = offset_t'(parcel % Parcels);
        one[i].from_uop_cache = 1'b1;
        l.push_back(one[i]);
      end
      parcel += 2;
    end

    running  = 0;
    absolute = 1'b0;
    wide     = 1'b0;
    foreach (l[i]) begin
      cache_item_t item;
      uq_uop_t     u;
      logic        single;
      logic        adjust;
      logic        rebase;
      logic        whole;
      u = l[i];
      single = (u.uop.crack_idx == 0) && u.uop.last;
      adjust = single && u.uop.cls == CLS_ALU && u.uop.op == OP_ADD && is_sp(u.uop.dst) &&
          is_sp(u.uop.src[0]) && u.uop.src[1].rclass == RC_NONE;
      rebase = single && is_sp(u.uop.src[0]) && !is_sp(u.uop.dst) && !is_sp(u.uop.src[1]) &&
          !is_sp(u.uop.src[2]) &&
          (u.uop.cls == CLS_LOAD || u.uop.cls == CLS_STORE ||
           (u.uop.cls == CLS_ALU && u.uop.op == OP_ADD && u.uop.src[1].rclass == RC_NONE));
      // The fill former resets at a uop that touches sp and at the first
      // uop of a multi-uop instruction that touches it anywhere
      whole = touches(u);
      if ((u.uop.crack_idx == 0) && !u.uop.last) begin
        for (int j = i; j < l.size(); j++) begin
          if (touches(l[j])) whole = 1'b1;
          if (l[j].uop.last) break;
        end
      end
      item          = '{default: '0};
      item.has_uop  = 1'b1;
      item.u        = u;
      item.rel      = running;
      item.absolute = absolute;
      item.reset    = whole && !adjust && !rebase;
      item.entry    = cache_entries;
      item.last     = (i == l.size() - 1);
      if (item.reset) begin
        running  = 0;
        absolute = 1'b1;
      end else if (adjust) begin
        running = running + sext12(u.uop.imm);
      end
      if ((item.rel > 2047) || (item.rel < -2048) || (running > 2047) || (running < -2048)) begin
        wide = 1'b1;
      end
      items.push_back(item);
    end
    if (wide) return 1'b0;

    if (l.size() == 0) begin
      cache_item_t item;
      item       = '{default: '0};
      item.entry = cache_entries;
      item.last  = 1'b1;
      items.push_back(item);
    end
    foreach (items[i]) begin
      items[i].net          = running;
      items[i].net_absolute = absolute;
      cache_items.push_back(items[i]);
    end
    ftq_now = ftq;
    cache_entries++;
    return 1'b1;
  endfunction

  // One beat from the items: up to the slot limit and three entries
  task automatic push_beat();
    list_t g;
    side_t side;
    int    slot_limit;
    int    entries;
    int    previous_entry;
    while (cache_items.size() < 3 * DeliverWidth) begin
      void'(make_cache_entry());
    end
    slot_limit     = $urandom_range(1, DeliverWidth);
    side           = legacy_side();
    side.cached    = 1'b1;
    entries        = 0;
    previous_entry = -1;
    while (cache_items.size() > 0) begin
      cache_item_t item;
      item = cache_items[0];
      if (item.entry != previous_entry) begin
        if (entries == UcBeatEntries) break;
        side.net[entries]          = item.net;
        side.net_absolute[entries] = item.net_absolute;
        entries++;
        previous_entry = item.entry;
      end
      if (item.has_uop) begin
        if (g.size() == slot_limit) break;
        side.rel[g.size()]      = item.rel;
        side.absolute[g.size()] = item.absolute;
        side.reset[g.size()]    = item.reset;
        side.entry[g.size()]    = entries - 1;
        side.ends[g.size()]     = item.last;
        g.push_back(item.u);
      end
      void'(cache_items.pop_front());
    end
    if (g.size() == 0) return;
    if (entries > 1) cache_multi_entry_beats++;
    if (!side.ends[g.size()-1]) cache_split_entries++;
    cache_beats++;
    groups.push_back(g);
    sides.push_back(side);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  logic [OpWidth-1:0] ops   [$];
  int                 imms  [$];
  int                 deltas[$];

  initial begin
    list_t g;
    list_t rom;
    int    start_expected;

    in_valid                = '0;
    out_ready               = 1'b1;
    flush_all               = 1'b0;
    restore_valid           = 1'b0;
    restore_delta           = '0;
    restore_vstate          = '0;
    cut_valid               = 1'b0;
    cut_delta               = '0;
    cut_vstate              = '0;
    cfg                     = '0;
    showing                 = 1'b0;
    took                    = 1'b0;
    ready_percent           = 100;
    ftq_now                 = '0;
    entry_open              = 1'b0;
    cache_phase             = 1'b0;
    cache_entries           = 0;
    cache_beats             = 0;
    cache_multi_entry_beats = 0;
    cache_split_entries     = 0;
    model_side              = '{default: '0};
    shown_side              = '{default: '0};
    for (int slot = 0; slot < DeliverWidth; slot++) in_uop[slot] = '0;
    uc_rel     = '{default: '0};
    uc_abs     = '0;
    uc_reset   = '0;
    uc_entry   = '{default: '0};
    uc_end     = '0;
    uc_net     = '{default: '0};
    uc_net_abs = '0;

    // Reset with an access in the first cycle after it
    repeat (3) @(negedge clk);
    g = in_entry('{addi(Sp, Sp, -32), mem(CLS_STORE, 1, Sp, 24, 1'b0)});
    shown = g;
    shown_side = legacy_side();
    showing = 1'b1;
    in_valid[0] = 1'b1;
    in_uop[0] = g[0];
    in_valid[1] = 1'b1;
    in_uop[1] = g[1];
    rst_n = 1'b1;
    run_until_empty();

    // Rebasing under an absorbed adjustment
    g = in_entry(
        '{
            addi(Sp, Sp, -32),
            mem(CLS_STORE, 1, Sp, 24, 1'b0),
            mem(CLS_LOAD, 10, Sp, 8, 1'b1),
            addi(11, Sp, 16),
            addi(Sp, Sp, 32)
        }
    );
    ops = '{OP_SP_ADJUST, 10'd3, OP_MEM_FP + 10'd3, OP_ADD, OP_SP_ADJUST};
    imms = '{-32, 24 - 64, 8 - 64, 16 - 64, 32};
    deltas = '{-64, -64, -64, -64, -32};
    directed(g, ops, imms, deltas);

    // Other read and write of sp
    g = in_entry('{add(10, Sp, 11), addi(Sp, Sp, -16), addi(Sp, 12, 0), add(13, 14, 15)});
    ops    = '{OP_SP_SYNC, OP_ADD, OP_SP_ADJUST, OP_SP_SYNC, OP_ADD, OP_ADD};
    imms   = '{-32, 0, -16, -16, 0, 0};
    deltas = '{0, 0, -16, 0, 0, 0};
    directed(g, ops, imms, deltas);

    // Store of sp itself and a load into sp
    g = in_entry(
        '{
            addi(Sp, Sp, -48),
            mem(CLS_STORE, Sp, Sp, 0, 1'b0),
            addi(Sp, Sp, 16),
            mem(CLS_LOAD, Sp, Sp, 8, 1'b0)
        }
    );
    ops = '{OP_SP_ADJUST, OP_SP_SYNC, 10'd3, OP_SP_ADJUST, OP_SP_SYNC, 10'd3};
    imms = '{-48, -48, 0, 16, 16, 8};
    deltas = '{-48, 0, 0, 16, 0, 0};
    directed(g, ops, imms, deltas);

    // Delta overflow
    g = in_entry('{addi(Sp, Sp, -2048), addi(Sp, Sp, -16), mem(CLS_LOAD, 10, Sp, 0, 1'b0)});
    ops    = '{OP_SP_ADJUST, OP_SP_SYNC, OP_SP_ADJUST, 10'd3};
    imms   = '{-2048, -2048, -16, -16};
    deltas = '{-2048, 0, -16, -16};
    directed(g, ops, imms, deltas);

    // ROM sequence reading sp syncs ahead of its first uop
    rom = csr_write(Sp);
    g = in_entry('{rom[0], rom[1], add(8, 9, 10)});
    ops    = '{OP_SP_SYNC, OP_DRAIN, OP_CSRRW, OP_ADD};
    imms   = '{-16, 0, 32'h340, 0};
    deltas = '{0, 0, 0, 0};
    directed(g, ops, imms, deltas);

    // That sync is counted as a ROM uop, as the uop it precedes
    if ((seen.size() == ops.size()) && (!seen[0].from_rom || seen[0].from_uop_cache)) begin
      fail($sformatf("sync ahead of a ROM sequence: from_rom %0d, from_uop_cache %0d",
                     seen[0].from_rom, seen[0].from_uop_cache));
    end

    // A ROM sequence whose first uop heads a group of its own, as the
    // sequencer sends it at the head of an idle engine, syncs ahead of that
    // first uop by the sequencer's mark
    push_group(in_entry('{addi(Sp, Sp, -32)}), '0);
    run_until_empty();
    rom = in_entry(csr_write(Sp));
    seen.delete();
    push_group('{rom[0]}, DeliverWidth'(1));
    push_group('{rom[1]}, '0);
    run_until_empty();
    ops    = '{OP_SP_SYNC, OP_DRAIN, OP_CSRRW};
    imms   = '{-32, 0, 32'h340};
    deltas = '{0, 0, 0};
    check_seen(ops, imms, deltas);

    // The same for a vector crack whose last uop alone reads sp, spread
    // over three groups
    push_group(in_entry('{addi(Sp, Sp, -16)}), '0);
    run_until_empty();
    g = in_entry(vector_late(4, Sp, 3));
    seen.delete();
    push_group('{g[0]}, DeliverWidth'(1));
    push_group('{g[1], g[2]}, '0);
    push_group('{g[3]}, '0);
    run_until_empty();
    ops    = '{OP_SP_SYNC, 10'h044, 10'h044, 10'h044, 10'h044};
    imms   = '{-16, 0, 0, 0, 0};
    deltas = '{0, 0, 0, 0, 0};
    check_seen(ops, imms, deltas);

    // A marked instruction that became one fault uop names no register and
    // gets no sync
    push_group(in_entry('{addi(Sp, Sp, -16)}), '0);
    run_until_empty();
    seen.delete();
    push_group(in_entry('{fault_uop()}), DeliverWidth'(1));
    run_until_empty();
    ops    = '{OP_FAULT_ILLEGAL};
    imms   = '{0};
    deltas = '{-16};
    check_seen(ops, imms, deltas);
    push_group(in_entry('{add(8, Sp, 9)}), '0);
    run_until_empty();

    // A group that needs more than DeliverWidth slots is split
    g = in_entry(
        '{
            addi(Sp, Sp, -16),
            add(8, Sp, 9),
            addi(Sp, Sp, -16),
            add(8, Sp, 9),
            addi(Sp, Sp, -16),
            add(8, Sp, 9),
            add(10, 11, 12),
            add(13, 14, 15)
        }
    );
    ops = '{
        OP_SP_ADJUST,
        OP_SP_SYNC,
        OP_ADD,
        OP_SP_ADJUST,
        OP_SP_SYNC,
        OP_ADD,
        OP_SP_ADJUST,
        OP_SP_SYNC,
        OP_ADD,
        OP_ADD,
        OP_ADD
    };
    imms = '{-16, -16, 0, -16, -16, 0, -16, -16, 0, 0, 0};
    deltas = '{-16, 0, 0, -16, 0, 0, -16, 0, 0, 0, 0};
    directed(g, ops, imms, deltas);
    // Taken at once into the skid, which holds ready low while the rest
    // is placed. A legacy group places one adjustment a cycle, so the
    // second and third adjustments each head a cycle of their own.
    if (last_show_cycles != 1)
      fail($sformatf("split group shown %0d cycles, expected 1", last_show_cycles));
    if (held_cycles != 2)
      fail($sformatf("ready low %0d cycles after a split group, expected 2", held_cycles));

    // Two syncs and one adjustment need ten outputs, so the group is placed
    // over two cycles by its sync count alone
    push_group(in_entry('{addi(Sp, Sp, -16)}), '0);
    run_until_empty();
    g = in_entry(
        '{
            add(8, Sp, 9),
            add(10, 11, 12),
            add(10, 11, 12),
            add(10, 11, 12),
            add(10, 11, 12),
            add(10, 11, 12),
            addi(Sp, Sp, -32),
            add(8, Sp, 9)
        }
    );
    ops = '{
        OP_SP_SYNC,
        OP_ADD,
        OP_ADD,
        OP_ADD,
        OP_ADD,
        OP_ADD,
        OP_ADD,
        OP_SP_ADJUST,
        OP_SP_SYNC,
        OP_ADD
    };
    imms = '{-16, 0, 0, 0, 0, 0, 0, -32, -32, 0};
    deltas = '{0, 0, 0, 0, 0, 0, 0, -32, 0, 0};
    directed(g, ops, imms, deltas);
    if (held_cycles != 1)
      fail($sformatf("ready low %0d cycles after a group of ten outputs, expected 1", held_cycles));
    g = in_entry(
        '{
            add(8, 9, 10),
            add(8, 9, 10),
            add(8, 9, 10),
            add(8, 9, 10),
            add(8, 9, 10),
            add(8, 9, 10),
            add(8, 9, 10),
            add(8, 9, 10)
        }
    );
    push_group(g, '0);
    run_until_empty();
    if (last_show_cycles != 1)
      fail($sformatf("full group shown %0d cycles, expected 1", last_show_cycles));
    if (held_cycles != 0)
      fail($sformatf("ready low %0d cycles after a full group, expected 0", held_cycles));

    // Disabled with a nonzero delta: one sync, then the delta stays zero
    g = in_entry('{addi(Sp, Sp, -64)});
    push_group(g, '0);
    run_until_empty();
    cfg.sp_tracker_off = 1'b1;
    repeat (2) drive_step();
    g = in_entry('{add(8, 9, 10), addi(Sp, Sp, -16), mem(CLS_LOAD, 10, Sp, 8, 1'b0)});
    ops    = '{OP_SP_SYNC, OP_ADD, OP_ADD, 10'd3};
    imms   = '{-64, 0, -16, 8};
    deltas = '{0, 0, 0, 0};
    directed(g, ops, imms, deltas);

    // Restore of a nonzero delta while disabled
    @(negedge clk);
    flush_all     = 1'b1;
    restore_valid = 1'b1;
    restore_delta = sp_delta_t'(-80);
    drive_step();
    g = in_entry('{mem(CLS_LOAD, 10, Sp, 8, 1'b0)});
    ops    = '{OP_SP_SYNC, 10'd3};
    imms   = '{-80, 8};
    deltas = '{0, 0};
    directed(g, ops, imms, deltas);

    // Restore with the tracker on
    cfg.sp_tracker_off = 1'b0;
    @(negedge clk);
    flush_all     = 1'b1;
    restore_valid = 1'b1;
    restore_delta = sp_delta_t'(-48);
    drive_step();
    g = in_entry('{mem(CLS_LOAD, 10, Sp, 8, 1'b0), addi(Sp, Sp, 48),
                   mem(CLS_STORE, 10, Sp, 0, 1'b0)});
    ops = '{10'd3, OP_SP_ADJUST, 10'd3};
    imms = '{-40, 48, 0};
    deltas = '{-48, 0, 0};
    directed(g, ops, imms, deltas);

    // A disable change waits for the uops ahead of the entry start, here a
    // second adjustment that the group places a cycle later
    g = in_entry('{addi(Sp, Sp, -32)});
    push_group(g, '0);
    run_until_empty();
    cfg.sp_tracker_off = 1'b1;
    g = '{addi(Sp, Sp, -16), addi(Sp, Sp, 8), mem(CLS_LOAD, 10, Sp, 8, 1'b0)};
    foreach (g[i]) begin
      g[i].ftq        = ftq_now;
      g[i].uop.offset = offset_t'(2 * (i + 1));
    end
    ftq_now = ftq_inc(ftq_now, 1);
    g.push_back(mem(CLS_LOAD, 11, Sp, 0, 1'b0));
    g[3].ftq = ftq_now;
    ops    = '{OP_SP_ADJUST, OP_SP_ADJUST, 10'd3, OP_SP_SYNC, 10'd3};
    imms   = '{-16, 8, -32, -40, 0};
    deltas = '{-48, -40, -40, 0, 0};
    directed(g, ops, imms, deltas);
    cfg.sp_tracker_off = 1'b0;

    // Trim in the cycle after the tracker: the group leaves, everything taken
    // after it is dropped, and the next group starts from the forwarded delta
    run_until_empty();
    start_expected = model_delta;
    push_group(in_entry('{addi(Sp, Sp, -16), mem(CLS_LOAD, 10, Sp, 0, 1'b0)}), '0);
    do begin
      drive_step();
    end while (out_valid == '0);
    if (int'($signed(start_delta)) != start_expected) begin
      fail($sformatf("group start delta %0d, expected %0d", $signed(start_delta), start_expected));
    end
    cut_valid  = 1'b1;
    cut_delta  = sp_delta_t'(-8);
    cut_vstate = model_last_vstate;
    @(negedge clk);
    cut_valid   = 1'b0;
    model_delta = -8;
    model_first = 1'b1;
    g = in_entry('{mem(CLS_STORE, 1, Sp, 8, 1'b0)});
    ops    = '{10'd3};
    imms   = '{0};
    deltas = '{-8};
    directed(g, ops, imms, deltas);

    // Random traffic with backpressure, flushes, restores, disable changes
    // and a reset
    ready_percent = 70;
    for (int n = 0; n < RandomGroups; n++) begin
      // The paths switch at entry boundaries
      if ($urandom_range(0, 29) == 0) begin
        if (cache_phase && (sides.size() > 0) && sides[$].ends[groups[$].size()-1]) begin
          cache_phase = 1'b0;
          cache_items.delete();
          entry_open = 1'b0;
        end else if (!cache_phase && (crack_rest.size() == 0)) begin
          cache_phase = 1'b1;
          cache_items.delete();
        end
      end
      if (groups.size() < 3) begin
        if (cache_phase) begin
          push_beat();
        end else begin
          begin
          g = random_group();
          push_group(g, random_marks);
        end
        end
      end
      drive_step();
      if ($urandom_range(0, 49) == 0) begin
        flush_all      = 1'b1;
        restore_valid  = 1'b1;
        restore_delta  = ($urandom_range(0, 2) == 0) ? '0 : sp_delta_t'($urandom());
        restore_vstate = vstate_t'($urandom());
      end
      // The tracker reads the bit as it places an entry start, and the model
      // as it takes the group, so the bit changes only while the skid is
      // empty. The output register may still hold the last group.
      if ($urandom_range(0, 9) == 0) begin
        while (!in_ready) drive_step();
        cfg.sp_tracker_off = ($urandom_range(0, 3) == 0);
      end
      if (n == RandomGroups / 2) begin
        @(negedge clk);
        rst_n   = 1'b0;
        showing = 1'b0;
        groups.delete();
        sides.delete();
        cache_items.delete();
        crack_rest.delete();
        entry_open = 1'b0;
        cache_phase = 1'b0;
        flush_all = 1'b0;
        restore_valid = 1'b0;
        repeat (2) @(negedge clk);
        g = random_group();
        shown = g;
        shown_side = legacy_side(random_marks);
        showing = 1'b1;
        show_cycles = 0;
        in_valid = '0;
        foreach (g[slot]) begin
          in_valid[slot] = 1'b1;
          in_uop[slot]   = g[slot];
        end
        out_ready = 1'b1;
        rst_n = 1'b1;
      end
    end
    // The queue takes every output while the last groups drain
    ready_percent = 100;
    run_until_empty();

    $display("groups %0d uops compared %0d syncs %0d adjustments %0d", groups_taken, compared,
             syncs_seen, adjusts_seen);
    $display("uop-cache beats %0d, %0d with more than one entry, %0d ending inside an entry",
             cache_beats, cache_multi_entry_beats, cache_split_entries);
    if ((cache_beats < RandomGroups / 4) || (cache_multi_entry_beats < RandomGroups / 20) ||
        (cache_split_entries < RandomGroups / 20)) begin
      fail("too few uop-cache beats of one kind");
    end
    // A beat's later entry starts give no checkpoint of their own
    while ((want_ckpt_ftq.size() > 0) && want_ckpt_maybe[0] && (got_ckpt_ftq.size() == 0)) begin
      void'(want_ckpt_ftq.pop_front());
      void'(want_ckpt_delta.pop_front());
      void'(want_ckpt_maybe.pop_front());
    end
    if (want_ckpt_ftq.size() != 0 || got_ckpt_ftq.size() != 0) begin
      fail("checkpoints left over");
    end
    if (want_queue.size() != 0 || got_queue.size() != 0) begin
      fail($sformatf(
           "%0d expected and %0d delivered uops left over", want_queue.size(), got_queue.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
