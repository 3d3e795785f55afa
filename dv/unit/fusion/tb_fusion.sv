// ============================================================================
// tb_fusion.sv
// Fusion testbench with a pair-rule model
// ============================================================================

module tb_fusion;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int RandomGroups = 6000;
  localparam int Watchdog = 200000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic     [DecodeWidth-1:0] in_valid;
  dec_uop_t                   in_uop        [DecodeWidth];
  logic                       in_ready;
  logic     [DecodeWidth-1:0] out_valid;
  dec_uop_t                   out_uop       [DecodeWidth];
  logic                       out_ready;
  cfg_t                       cfg;
  context_t                   context_value;
  logic                       fuse_suppress;
  logic                       flush_all;

  flu_fusion u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dec_valid_i    (in_valid),
      .dec_i          (in_uop),
      .dec_ready_o    (in_ready),
      .dec_valid_o    (out_valid),
      .dec_o          (out_uop),
      .dec_ready_i    (out_ready),
      .cfg_i          (cfg),
      .context_i      (context_value),
      .fuse_suppress_i(fuse_suppress),
      .flush_all_i    (flush_all)
  );

  int cycle;
  int errors;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // --------------------------------------------------------------------------
  // Instruction builders (decoded form of doc/uop.rst)
  // --------------------------------------------------------------------------

  typedef dec_uop_t group_t[$];

  function automatic reg_t x(int index);
    reg_t r;
    r = '0;
    if (index != 0) begin
      r.rclass = RC_INT;
      r.idx    = RegIdxWidth'(index);
    end
    return r;
  endfunction

  function automatic dec_uop_t blank(logic len32);
    dec_uop_t d;
    d               = '0;
    d.uop.len32     = len32;
    d.uop.crack_cnt = CrackWidth'(1);
    d.uop.last      = 1'b1;
    return d;
  endfunction

  function automatic dec_uop_t alu(logic [OpWidth-1:0] op, int rd, int rs1, int rs2,
                                   logic [31:0] imm);
    dec_uop_t d;
    d            = blank(1'b1);
    d.uop.cls    = CLS_ALU;
    d.uop.op     = op;
    d.uop.dst    = x(rd);
    d.uop.src[0] = x(rs1);
    d.uop.src[1] = x(rs2);
    d.uop.imm    = imm;
    return d;
  endfunction

  function automatic logic [31:0] sext12(int value);
    return 32'($signed(12'(value)));
  endfunction

  function automatic dec_uop_t lui(int rd, logic [19:0] upper);
    return alu(OP_LUI, rd, 0, 0, {upper, 12'b0});
  endfunction

  function automatic dec_uop_t auipc(int rd, logic [19:0] upper);
    return alu(OP_AUIPC, rd, 0, 0, {upper, 12'b0});
  endfunction

  function automatic dec_uop_t addi(int rd, int rs1, int value);
    return alu(OP_ADD, rd, rs1, 0, sext12(value));
  endfunction

  function automatic dec_uop_t add(int rd, int rs1, int rs2);
    return alu(OP_ADD, rd, rs1, rs2, 32'b0);
  endfunction

  function automatic dec_uop_t slli(int rd, int rs1, int amount);
    return alu(OP_SLL, rd, rs1, 0, 32'(amount & 63));
  endfunction

  function automatic dec_uop_t srli(int rd, int rs1, int amount);
    return alu(OP_SRL, rd, rs1, 0, 32'(amount & 63));
  endfunction

  function automatic dec_uop_t jalr(int rd, int rs1, int value);
    dec_uop_t d;
    d            = blank(1'b1);
    d.uop.cls    = CLS_JUMP;
    d.uop.op     = OP_JALR;
    d.uop.dst    = x(rd);
    d.uop.src[0] = x(rs1);
    d.uop.imm    = sext12(value);
    if (rd == 1 || rd == 5) begin
      d.uop.cf = CF_IND_CALL;
    end else if (rd == 0 && (rs1 == 1 || rs1 == 5)) begin
      d.uop.cf = CF_RET;
    end else begin
      d.uop.cf = CF_IND;
    end
    return d;
  endfunction

  function automatic dec_uop_t load(int rd, int rs1, int value, logic [2:0] funct3);
    dec_uop_t d;
    d            = blank(1'b1);
    d.uop.cls    = CLS_LOAD;
    d.uop.op     = OpWidth'(funct3);
    d.uop.dst    = x(rd);
    d.uop.src[0] = x(rs1);
    d.uop.imm    = sext12(value);
    return d;
  endfunction

  function automatic dec_uop_t store(int rs2, int rs1, int value);
    dec_uop_t d;
    d              = blank(1'b1);
    d.uop.cls      = CLS_STORE;
    d.uop.op       = OpWidth'(3);
    d.uop.src[0]   = x(rs1);
    d.uop.src[1]   = x(rs2);
    d.uop.imm      = sext12(value);
    d.uop.mf_store = 1'b1;
    return d;
  endfunction

  function automatic dec_uop_t fault(logic [31:0] encoding);
    dec_uop_t d;
    d              = blank(1'b1);
    d.uop.cls      = CLS_FAULT;
    d.uop.op       = OP_FAULT_ILLEGAL;
    d.uop.imm      = encoding;
    d.uop.tval_sel = TVAL_ENCODING;
    return d;
  endfunction

  function automatic dec_uop_t csr_read(int rd);
    dec_uop_t d;
    d         = blank(1'b1);
    d.uop.cls = CLS_SYSTEM;
    d.uop.op  = OP_CSRRS;
    d.uop.dst = x(rd);
    d.uop.imm = 32'h300;
    d.rom     = 1'b1;
    return d;
  endfunction

  function automatic dec_uop_t vadd(int vd);
    dec_uop_t d;
    d            = blank(1'b1);
    d.uop.cls    = CLS_VALU;
    d.uop.dst    = '{rclass: RC_VEC, idx: RegIdxWidth'(vd)};
    d.uop.src[0] = '{rclass: RC_VEC, idx: RegIdxWidth'(1)};
    d.vec_crack  = 1'b1;
    return d;
  endfunction

  // Places a list of instructions in one FTQ entry from a given parcel
  function automatic void place(ref group_t g, input ftq_ptr_t ftq, input int first_parcel,
                                input logic ends);
    int parcel;
    parcel = first_parcel;
    foreach (g[i]) begin
      g[i].ftq        = ftq;
      g[i].uop.offset = offset_t'(parcel);
      g[i].entry_end  = ends && (i == g.size() - 1);
      parcel += g[i].uop.len32 ? 2 : 1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // Pair kind from the pair table of doc/fusion.rst
  function automatic fuse_kind_e model_kind(dec_uop_t a, dec_uop_t b);
    uop_t   f;
    uop_t   s;
    longint sum;
    reg_t   other;
    f = a.uop;
    s = b.uop;
    if (a.ftq != b.ftq || a.entry_end) return FUSE_NONE;
    if (a.rom || b.rom || a.vec_crack || b.vec_crack || a.vset || b.vset) return FUSE_NONE;
    if (f.cls == CLS_FAULT || s.cls == CLS_FAULT) return FUSE_NONE;
    if (f.dst.rclass != RC_INT || s.dst != f.dst) return FUSE_NONE;
    if (f.cls == CLS_ALU && (f.op == OP_LUI || f.op == OP_AUIPC)) begin
      sum = longint'($signed(f.imm)) + longint'($signed(s.imm));
      if (sum > 64'sd2147483647 || sum < -64'sd2147483648) return FUSE_NONE;
      if (s.src[0] != f.dst) return FUSE_NONE;
      if (s.cls == CLS_ALU && s.op == OP_ADD && s.src[1].rclass == RC_NONE) begin
        return (f.op == OP_LUI) ? FUSE_LUI_ADDI : FUSE_AUIPC_ADDI;
      end
      if (f.op == OP_AUIPC && s.cls == CLS_JUMP && s.op == OP_JALR) return FUSE_AUIPC_JALR;
      if (f.op == OP_AUIPC && s.cls == CLS_LOAD && s.op == OpWidth'(3)) return FUSE_AUIPC_LD;
      return FUSE_NONE;
    end
    if (f.cls == CLS_ALU && f.op == OP_SLL && f.src[1].rclass == RC_NONE) begin
      if (s.cls == CLS_ALU && s.op == OP_SRL && s.src[1].rclass == RC_NONE && s.src[0] == f.dst) begin
        return FUSE_SLLI_SRLI;
      end
      if (s.cls == CLS_ALU && s.op == OP_ADD && s.src[1].rclass != RC_NONE) begin
        if (s.src[0] == f.dst) other = s.src[1];
        else if (s.src[1] == f.dst) other = s.src[0];
        else return FUSE_NONE;
        if (other.rclass == RC_NONE || other == f.dst) return FUSE_NONE;
        return FUSE_SLLI_ADD;
      end
      return FUSE_NONE;
    end
    if (f.cls == CLS_ALU && f.op == OP_ADD && f.src[1].rclass != RC_NONE) begin
      if (s.cls == CLS_LOAD && s.op == OpWidth'(3) && s.src[0] == f.dst) return FUSE_ADD_LD;
    end
    return FUSE_NONE;
  endfunction

  function automatic dec_uop_t model_fused(dec_uop_t a, dec_uop_t b, fuse_kind_e kind);
    dec_uop_t d;
    uop_t     f;
    uop_t     s;
    f             = a.uop;
    s             = b.uop;
    d             = a;
    d.entry_end   = b.entry_end;
    d.uop.offset2 = s.offset;
    d.uop.len32_2 = s.len32;
    d.uop.fuse    = kind;
    d.uop.cf      = s.cf;
    d.uop.last    = 1'b1;
    case (kind)
      FUSE_LUI_ADDI: begin
        d.uop.op  = OP_LI;
        d.uop.imm = f.imm + s.imm;
      end
      FUSE_AUIPC_ADDI: begin
        d.uop.op  = OP_AUIPC;
        d.uop.imm = f.imm + s.imm;
      end
      FUSE_AUIPC_JALR: begin
        d.uop.cls = CLS_JUMP;
        d.uop.op  = OP_AUIPC_JALR;
        d.uop.imm = f.imm + s.imm;
      end
      FUSE_AUIPC_LD: begin
        d.uop.cls = CLS_LOAD;
        d.uop.op  = OP_MEM_PCREL + OpWidth'(3);
        d.uop.imm = f.imm + s.imm;
      end
      FUSE_SLLI_SRLI: begin
        d.uop.op  = OP_SHIFT_EXT;
        d.uop.imm = 32'(f.imm[5:0]) | (32'(s.imm[5:0]) << 6);
      end
      FUSE_SLLI_ADD: begin
        d.uop.op     = OP_SHIFT_ADD;
        d.uop.imm    = 32'(f.imm[5:0]);
        d.uop.src[1] = (s.src[0] == f.dst) ? s.src[1] : s.src[0];
      end
      FUSE_ADD_LD: begin
        d.uop.cls = CLS_LOAD;
        d.uop.op  = OP_MEM_INDEXED + OpWidth'(3);
        d.uop.imm = s.imm;
      end
      default: ;
    endcase
    return d;
  endfunction

  // Disable bits in force and the suppress flag, as the rules define them
  logic       model_boundary;
  logic       model_fusion_off;
  logic [6:0] model_pair_off;
  logic       model_suppress;

  function automatic group_t model_group(group_t g);
    group_t     result;
    int         slot;
    int         pairs;
    fuse_kind_e kind;
    slot  = 0;
    pairs = 0;
    while (slot < g.size()) begin
      kind = FUSE_NONE;
      if (slot + 1 < g.size()) begin
        kind = model_kind(g[slot], g[slot+1]);
      end
      if (kind != FUSE_NONE && (model_fusion_off || model_pair_off[int'(kind)-1] ||
                                context_value.single_step || (slot == 0 && model_suppress) ||
                                pairs == FuseMax)) begin
        kind = FUSE_NONE;
      end
      if (kind != FUSE_NONE) begin
        result.push_back(model_fused(g[slot], g[slot+1], kind));
        pairs++;
        slot += 2;
      end else begin
        result.push_back(g[slot]);
        slot++;
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Source and checker
  // --------------------------------------------------------------------------

  group_t     pending       [$];
  group_t     shown;
  logic       showing;
  int         transfers;
  int         fused_total;
  int         kind_count    [8];
  int         hand_checks;
  fuse_kind_e hand_expect   [$];
  logic       hand_active;
  int         ready_percent;
  int         flush_percent;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired");
    end
    if (!rst_n) begin
      model_boundary   <= 1'b1;
      model_fusion_off <= 1'b0;
      model_pair_off   <= '0;
      model_suppress   <= 1'b0;
    end else begin
      logic transfer;
      logic hold;
      logic boundary_next;

      transfer = in_valid[0] && out_ready && !flush_all;
      hold     = in_valid[0] && !out_ready && !flush_all;

      if (in_ready !== out_ready) begin
        fail("ready does not follow the sequencer");
      end

      if (transfer) begin
        group_t want;
        want = model_group(shown);
        transfers++;
        for (int out = 0; out < DecodeWidth; out++) begin
          if (out_valid[out] !== (out < want.size())) begin
            fail($sformatf("slot %0d valid %b, expected %0d slots", out, out_valid[out], want.size()
                 ));
          end else if (out < want.size() && out_uop[out] !== want[out]) begin
            fail($sformatf(
                 "slot %0d: got cls %0d op %0d fuse %0d imm %h, expected cls %0d op %0d fuse %0d imm %h",
                 out,
                 out_uop[out].uop.cls,
                 out_uop[out].uop.op,
                 out_uop[out].uop.fuse,
                 out_uop[out].uop.imm,
                 want[out].uop.cls,
                 want[out].uop.op,
                 want[out].uop.fuse,
                 want[out].uop.imm
                 ));
          end
        end
        foreach (want[i]) begin
          if (want[i].uop.fuse != FUSE_NONE) begin
            fused_total++;
            kind_count[int'(want[i].uop.fuse)]++;
          end
        end

        // Hand-written expectation of a directed group
        if (hand_active) begin
          int found;
          hand_checks++;
          found = 0;
          for (int out = 0; out < DecodeWidth; out++) begin
            if (out_valid[out] && out_uop[out].uop.fuse != FUSE_NONE) begin
              if (found >= hand_expect.size() || out_uop[out].uop.fuse != hand_expect[found]) begin
                fail($sformatf(
                     "directed group: fused kind %0d at slot %0d not expected",
                     out_uop[out].uop.fuse,
                     out
                     ));
              end
              found++;
            end
          end
          if (found != hand_expect.size()) begin
            fail($sformatf("directed group: %0d pairs, expected %0d", found, hand_expect.size()));
          end
        end
      end

      boundary_next = flush_all ? 1'b1 : transfer ? shown[shown.size()-1].entry_end : model_boundary;
      model_boundary <= boundary_next;
      if (boundary_next && !hold) begin
        model_fusion_off <= cfg.fusion_off;
        model_pair_off   <= cfg.fuse_pair_off;
      end
      if (fuse_suppress) begin
        model_suppress <= 1'b1;
      end else if (transfer) begin
        model_suppress <= 1'b0;
      end
    end
  end

  // Drives the next group and the sequencer's ready after each edge
  task automatic drive_step();
    @(negedge clk);
    if (showing && (in_valid[0] && out_ready && !flush_all)) begin
      showing = 1'b0;
    end
    if (flush_all) begin
      showing = 1'b0;
    end
    flush_all     = 1'b0;
    fuse_suppress = 1'b0;
    if (!showing && pending.size() > 0) begin
      shown   = pending.pop_front();
      showing = 1'b1;
    end
    in_valid = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      in_uop[slot] = '0;
      if (showing && slot < shown.size()) begin
        in_valid[slot] = 1'b1;
        in_uop[slot]   = shown[slot];
      end
    end
    out_ready = ($urandom_range(0, 99) < ready_percent);
  endtask

  task automatic run_until_empty();
    int guard;
    guard = 0;
    while (pending.size() > 0 || showing) begin
      drive_step();
      guard++;
      if (guard > 10000) $fatal(1, "source stuck");
    end
    drive_step();
  endtask

  // One directed group with the fused kinds it must produce
  task automatic directed(group_t g, fuse_kind_e kinds[$]);
    run_until_empty();
    hand_expect = kinds;
    hand_active = 1'b1;
    pending.push_back(g);
    run_until_empty();
    hand_active = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Random instruction pairs
  // --------------------------------------------------------------------------

  function automatic int reg_pick();
    return $urandom_range(0, 7) == 0 ? 0 : $urandom_range(1, 31);
  endfunction

  function automatic logic [19:0] upper_pick();
    case ($urandom_range(
        0, 5
    ))
      0:       return 20'h80000;
      1:       return 20'h7FFFF;
      2:       return 20'hFFFFF;
      default: return 20'($urandom());
    endcase
  endfunction

  function automatic int low_pick();
    case ($urandom_range(
        0, 4
    ))
      0:       return -1;
      1:       return -2048;
      2:       return 2047;
      default: return $urandom_range(0, 4095) - 2048;
    endcase
  endfunction

  function automatic group_t random_pair();
    group_t g;
    int     rd;
    int     other;
    rd    = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 31);
    other = reg_pick();
    case ($urandom_range(
        0, 13
    ))
      0: g = '{lui(rd, upper_pick()), addi(rd, rd, low_pick())};
      1: g = '{auipc(rd, upper_pick()), addi(rd, rd, low_pick())};
      2: g = '{auipc(rd, upper_pick()), jalr(rd, rd, low_pick())};
      3: g = '{auipc(rd, upper_pick()), load(rd, rd, low_pick(), 3'd3)};
      4: g = '{slli(rd, other, $urandom_range(0, 63)), srli(rd, rd, $urandom_range(0, 63))};
      5: g = '{slli(rd, other, $urandom_range(0, 63)), add(rd, rd, reg_pick())};
      6: g = '{slli(rd, other, $urandom_range(0, 63)), add(rd, reg_pick(), rd)};
      7: g = '{add(rd, other, reg_pick()), load(rd, rd, low_pick(), 3'd3)};
      8: g = '{auipc(rd, upper_pick()), load(rd, rd, low_pick(), 3'($urandom_range(0, 6)))};
      9: g = '{lui(rd, upper_pick()), addi(reg_pick(), rd, low_pick())};
      10: g = '{add(rd, other, reg_pick()), store(rd, rd, low_pick())};
      11: g = '{fault(32'($urandom())), addi(rd, rd, 1)};
      12: g = '{csr_read(rd), vadd($urandom_range(0, 31))};
      default: g = '{slli(rd, other, 3), add(rd, rd, rd)};
    endcase
    foreach (g[i]) begin
      g[i].uop.len32 = ($urandom_range(0, 3) != 0);
    end
    return g;
  endfunction

  ftq_ptr_t ftq_now;
  int       parcel_now;

  function automatic group_t random_group();
    group_t g;
    group_t pair;
    int     size;
    size = $urandom_range(1, DecodeWidth);
    while (g.size() < size) begin
      pair = random_pair();
      foreach (pair[i]) begin
        if (g.size() < size) begin
          pair[i].ftq        = ftq_now;
          pair[i].uop.offset = offset_t'(parcel_now);
          parcel_now += pair[i].uop.len32 ? 2 : 1;
          if (parcel_now >= Parcels - 1 || $urandom_range(0, 15) == 0) begin
            pair[i].entry_end = 1'b1;
            ftq_now           = ftq_inc(ftq_now, 1);
            parcel_now        = $urandom_range(0, 3);
          end
          g.push_back(pair[i]);
        end
      end
    end
    return g;
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  ftq_ptr_t   entry_a;
  ftq_ptr_t   entry_b;
  fuse_kind_e no_pairs[$];

  initial begin
    group_t g;
    group_t h;

    in_valid      = '0;
    out_ready     = 1'b1;
    cfg           = '0;
    context_value = '0;
    fuse_suppress = 1'b0;
    flush_all     = 1'b0;
    showing       = 1'b0;
    hand_active   = 1'b0;
    ready_percent = 100;
    flush_percent = 0;
    ftq_now       = '0;
    parcel_now    = 0;
    for (int slot = 0; slot < DecodeWidth; slot++) in_uop[slot] = '0;

    // Reset with the first group shown in the first cycle after it
    repeat (3) @(negedge clk);
    entry_a = ftq_ptr_t'(5);
    entry_b = ftq_ptr_t'(6);
    g       = '{lui(10, 20'h12345), addi(10, 10, 1656)};
    place(g, entry_a, 0, 1'b0);
    pending.push_back(g);
    rst_n = 1'b1;
    hand_expect = '{FUSE_LUI_ADDI};
    hand_active = 1'b1;
    run_until_empty();
    hand_active = 1'b0;

    // Each pair kind
    g = '{lui(10, 20'h12345), addi(10, 10, -1)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_LUI_ADDI});
    g = '{auipc(11, 20'h00010), addi(11, 11, 16)};
    place(g, entry_a, 2, 1'b0);
    directed(g, '{FUSE_AUIPC_ADDI});
    g = '{auipc(1, 20'h00001), jalr(1, 1, -4)};
    place(g, entry_a, 0, 1'b1);
    directed(g, '{FUSE_AUIPC_JALR});
    g = '{auipc(12, 20'hFFFFF), load(12, 12, 8, 3'd3)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_AUIPC_LD});
    g = '{slli(13, 14, 32), srli(13, 13, 32)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_SLLI_SRLI});
    g = '{slli(15, 16, 3), add(15, 15, 17)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_SLLI_ADD});
    g = '{slli(15, 16, 3), add(15, 17, 15)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_SLLI_ADD});
    g = '{add(18, 19, 20), load(18, 18, -8, 3'd3)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_ADD_LD});

    // Pairs that must stay apart
    g = '{lui(10, 20'h80000), addi(10, 10, -1)};
    place(g, entry_a, 0, 1'b0);
    directed(g, no_pairs);
    g = '{auipc(10, 20'h80000), load(10, 10, -16, 3'd3)};
    place(g, entry_a, 0, 1'b0);
    directed(g, no_pairs);
    g = '{lui(10, 20'h80000), addi(10, 10, 1)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_LUI_ADDI});
    g = '{lui(0, 20'h1), addi(0, 0, 1)};
    place(g, entry_a, 0, 1'b0);
    directed(g, no_pairs);
    g = '{lui(10, 20'h1), addi(11, 10, 1)};
    place(g, entry_a, 0, 1'b0);
    directed(g, no_pairs);
    g = '{slli(15, 16, 3), add(15, 15, 15)};
    place(g, entry_a, 0, 1'b0);
    directed(g, no_pairs);
    g = '{auipc(10, 20'h1), load(10, 10, 4, 3'd2)};
    place(g, entry_a, 0, 1'b0);
    directed(g, no_pairs);

    // Split across FTQ entries
    g = '{lui(10, 20'h1)};
    place(g, entry_a, 14, 1'b1);
    h = '{addi(10, 10, 1)};
    place(h, entry_b, 0, 1'b0);
    g.push_back(h[0]);
    directed(g, no_pairs);

    // Split across decode groups
    g = '{
        add(1, 2, 3),
        add(4, 5, 6),
        add(7, 8, 9),
        add(10, 11, 12),
        add(13, 14, 15),
        lui(20, 20'h3)
    };
    place(g, entry_a, 0, 1'b0);
    h = '{addi(20, 20, 4)};
    place(h, entry_a, 12, 1'b0);
    run_until_empty();
    hand_expect = no_pairs;
    hand_active = 1'b1;
    pending.push_back(g);
    pending.push_back(h);
    run_until_empty();
    hand_active = 1'b0;

    // Three pairs in one group
    g = '{
        lui(10, 20'h1),
        addi(10, 10, 2),
        slli(11, 12, 4),
        srli(11, 11, 4),
        add(13, 14, 15),
        load(13, 13, 0, 3'd3)
    };
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_LUI_ADDI, FUSE_SLLI_SRLI, FUSE_ADD_LD});

    // A slot that could pair both ways goes with the older one
    g = '{slli(10, 11, 2), add(10, 10, 12), load(10, 10, 0, 3'd3), lui(5, 20'h2), addi(5, 5, 3)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_SLLI_ADD, FUSE_LUI_ADDI});

    // Each disable bit, applied at an entry boundary
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      group_t all;
      all = '{lui(10, 20'h1), addi(10, 10, 2), auipc(11, 20'h1), addi(11, 11, 2)};
      place(all, entry_a, 0, 1'b1);
      pending.push_back(all);
      run_until_empty();
      cfg.fuse_pair_off = 7'(1 << bit_index);
      repeat (2) drive_step();
      g = '{
          lui(10, 20'h1),
          addi(10, 10, 2),
          auipc(11, 20'h1),
          jalr(11, 11, 2),
          auipc(12, 20'h1),
          load(12, 12, 8, 3'd3)
      };
      place(g, entry_a, 0, 1'b1);
      case (bit_index)
        0: directed(g, '{FUSE_AUIPC_JALR, FUSE_AUIPC_LD});
        2: directed(g, '{FUSE_LUI_ADDI, FUSE_AUIPC_LD});
        3: directed(g, '{FUSE_LUI_ADDI, FUSE_AUIPC_JALR});
        default: directed(g, '{FUSE_LUI_ADDI, FUSE_AUIPC_JALR, FUSE_AUIPC_LD});
      endcase
      g = '{
          auipc(11, 20'h1),
          addi(11, 11, 2),
          slli(12, 13, 1),
          srli(12, 12, 1),
          slli(14, 13, 1),
          add(14, 14, 9)
      };
      place(g, entry_b, 0, 1'b1);
      case (bit_index)
        1: directed(g, '{FUSE_SLLI_SRLI, FUSE_SLLI_ADD});
        4: directed(g, '{FUSE_AUIPC_ADDI, FUSE_SLLI_ADD});
        5: directed(g, '{FUSE_AUIPC_ADDI, FUSE_SLLI_SRLI});
        default: directed(g, '{FUSE_AUIPC_ADDI, FUSE_SLLI_SRLI, FUSE_SLLI_ADD});
      endcase
      g = '{add(3, 4, 5), load(3, 3, 0, 3'd3)};
      place(g, entry_a, 0, 1'b1);
      if (bit_index == 6) directed(g, no_pairs);
      else directed(g, '{FUSE_ADD_LD});
    end
    cfg.fuse_pair_off = '0;
    cfg.fusion_off    = 1'b1;
    repeat (2) drive_step();
    g = '{lui(10, 20'h1), addi(10, 10, 2), add(3, 4, 5), load(3, 3, 0, 3'd3)};
    place(g, entry_a, 0, 1'b1);
    directed(g, no_pairs);

    // A change inside an entry waits for its end
    cfg.fusion_off = 1'b0;
    g = '{lui(10, 20'h1), addi(10, 10, 2)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_LUI_ADDI});
    cfg.fusion_off = 1'b1;
    repeat (2) drive_step();
    g = '{lui(10, 20'h1), addi(10, 10, 2)};
    place(g, entry_a, 4, 1'b1);
    directed(g, '{FUSE_LUI_ADDI});
    g = '{lui(10, 20'h1), addi(10, 10, 2)};
    place(g, entry_b, 0, 1'b1);
    directed(g, no_pairs);
    cfg.fusion_off = 1'b0;

    // Single-step, taken at a redirect
    run_until_empty();
    @(negedge clk);
    flush_all = 1'b1;
    context_value.single_step = 1'b1;
    drive_step();
    g = '{lui(10, 20'h1), addi(10, 10, 2), slli(11, 12, 4), srli(11, 11, 4)};
    place(g, entry_a, 0, 1'b1);
    directed(g, no_pairs);
    @(negedge clk);
    flush_all = 1'b1;
    context_value.single_step = 1'b0;
    drive_step();

    // Fusion suppress: only the first instruction after the pulse
    @(negedge clk);
    flush_all     = 1'b1;
    fuse_suppress = 1'b1;
    drive_step();
    g = '{lui(10, 20'h1), addi(10, 10, 2), slli(11, 12, 4), srli(11, 11, 4)};
    place(g, entry_a, 0, 1'b0);
    directed(g, '{FUSE_SLLI_SRLI});
    g = '{lui(10, 20'h1), addi(10, 10, 2)};
    place(g, entry_a, 6, 1'b1);
    directed(g, '{FUSE_LUI_ADDI});

    // Random traffic with backpressure, flushes, configuration changes and
    // a reset
    ready_percent = 70;
    for (int n = 0; n < RandomGroups; n++) begin
      if (pending.size() < 4) begin
        pending.push_back(random_group());
      end
      drive_step();
      if ($urandom_range(0, 39) == 0) begin
        cfg.fusion_off    = ($urandom_range(0, 7) == 0);
        cfg.fuse_pair_off = ($urandom_range(0, 1) == 0) ? '0 : 7'($urandom());
      end
      if ($urandom_range(0, 59) == 0) begin
        flush_all                 = 1'b1;
        fuse_suppress             = ($urandom_range(0, 2) == 0);
        context_value.single_step = ($urandom_range(0, 5) == 0);
        ftq_now                   = ftq_inc(ftq_now, 3);
        parcel_now                = 0;
      end
      if (n == RandomGroups / 2) begin
        @(negedge clk);
        rst_n   = 1'b0;
        showing = 1'b0;
        pending.delete();
        flush_all = 1'b0;
        fuse_suppress = 1'b0;
        repeat (2) @(negedge clk);
        pending.push_back(random_group());
        shown = pending.pop_front();
        showing = 1'b1;
        in_valid = '0;
        foreach (shown[slot]) begin
          in_valid[slot] = 1'b1;
          in_uop[slot]   = shown[slot];
        end
        out_ready = 1'b1;
        rst_n = 1'b1;
      end
    end
    run_until_empty();

    $display("transfers %0d fused %0d directed %0d", transfers, fused_total, hand_checks);
    for (int kind = 1; kind < 8; kind++) begin
      $display("kind %0d fused %0d times", kind, kind_count[kind]);
      if (kind_count[kind] == 0) fail($sformatf("kind %0d never fused", kind));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
