// ============================================================================
// seq_model_pkg.sv
// Reference model of the ROM and vector crack rules
// ============================================================================

package seq_model_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Groups of the crack tables
  // --------------------------------------------------------------------------

  typedef enum int {
    M_PLAIN,
    M_MACC,
    M_WIDEN,
    M_WIDEN_W,
    M_WMACC,
    M_NARROW,
    M_EXT,
    M_CMP,
    M_RED,
    M_WRED,
    M_MASK_LOGIC,
    M_SCALAR_OUT,
    M_SCALAR_IN,
    M_MSET,
    M_IOTA,
    M_GATHER,
    M_GATHER16,
    M_SLIDEUP,
    M_SLIDEDOWN,
    M_SLIDE1UP,
    M_SLIDE1DOWN,
    M_COMPRESS,
    M_WHOLE_MOVE,
    M_UNIT,
    M_STRIDED,
    M_INDEXED,
    M_WHOLE,
    M_MASK
  } model_group_e;

  localparam logic [OpWidth-1:0] MergeOp = 10'h200;
  localparam logic [OpWidth-1:0] ZeroOp = 10'h201;
  localparam int NoExp = -99;

  function automatic bit in_list(int value, int list[$]);
    foreach (list[index]) begin
      if (list[index] == value) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic model_group_e group_of(uop_t u);
    int cat;
    int f6;
    int field;
    bit opi;
    bit opm;
    bit opf;

    if (u.cls == CLS_VMEM) begin
      if (u.op[6:5] == 2'b10) return M_STRIDED;
      if (u.op[6:5] != 2'b00) return M_INDEXED;
      if (u.op[4:0] == 5'b01000) return M_WHOLE;
      if (u.op[4:0] == 5'b01011) return M_MASK;
      return M_UNIT;
    end

    cat   = int'(u.op[8:6]);
    f6    = int'(u.op[5:0]);
    field = int'(u.imm[4:0]);
    opi   = in_list(cat, '{0, 3, 4});
    opm   = in_list(cat, '{2, 6});
    opf   = in_list(cat, '{1, 5});

    if (opm && in_list(f6, '{'o51, 'o53, 'o55, 'o57})) return M_MACC;
    if (opf && (f6 >= 'o50) && (f6 <= 'o57)) return M_MACC;
    if (opm && (((f6 >= 'o60) && (f6 <= 'o63)) || ((f6 >= 'o70) && (f6 <= 'o73)))) return M_WIDEN;
    if (opf && in_list(f6, '{'o60, 'o62, 'o70})) return M_WIDEN;
    if ((cat == 1) && (f6 == 'o22) && (field >= 8) && (field <= 15)) return M_WIDEN;
    if (opm && (f6 >= 'o64) && (f6 <= 'o67)) return M_WIDEN_W;
    if (opf && in_list(f6, '{'o64, 'o66})) return M_WIDEN_W;
    if ((opm || opf) && (f6 >= 'o74) && (f6 <= 'o77)) return M_WMACC;
    if (opi && (f6 >= 'o54) && (f6 <= 'o57)) return M_NARROW;
    if ((cat == 1) && (f6 == 'o22) && (field >= 16) && (field <= 23)) return M_NARROW;
    if ((cat == 2) && (f6 == 'o22)) return M_EXT;
    if (opi && (((f6 >= 'o30) && (f6 <= 'o37)) || (f6 == 'o21) || (f6 == 'o23))) return M_CMP;
    if (opf && in_list(f6, '{'o30, 'o31, 'o33, 'o34, 'o35, 'o37})) return M_CMP;
    if (opm && (f6 <= 'o07)) return M_RED;
    if (opf && in_list(f6, '{'o01, 'o03, 'o05, 'o07})) return M_RED;
    if (opi && in_list(f6, '{'o60, 'o61})) return M_WRED;
    if (opf && in_list(f6, '{'o61, 'o63})) return M_WRED;
    if (opm && (f6 >= 'o30) && (f6 <= 'o37)) return M_MASK_LOGIC;
    if (((cat == 2) || (cat == 1)) && (f6 == 'o20)) return M_SCALAR_OUT;
    if (((cat == 6) || (cat == 5)) && (f6 == 'o20)) return M_SCALAR_IN;
    if (opm && (f6 == 'o24) && (field >= 1) && (field <= 3)) return M_MSET;
    if (opm && (f6 == 'o24) && ((field == 16) || (field == 17))) return M_IOTA;
    if (opi && (f6 == 'o14)) return M_GATHER;
    if ((cat == 0) && (f6 == 'o16)) return M_GATHER16;
    if (((cat == 3) || (cat == 4)) && (f6 == 'o16)) return M_SLIDEUP;
    if (opi && (f6 == 'o17)) return M_SLIDEDOWN;
    if ((opm || opf) && (f6 == 'o16)) return M_SLIDE1UP;
    if ((opm || opf) && (f6 == 'o17)) return M_SLIDE1DOWN;
    if (opm && (f6 == 'o27)) return M_COMPRESS;
    if ((cat == 3) && (f6 == 'o47)) return M_WHOLE_MOVE;
    return M_PLAIN;
  endfunction

  function automatic bit reads_v0_as_data(uop_t u);
    int cat;
    int f6;
    cat = int'(u.op[8:6]);
    f6  = int'(u.op[5:0]);
    if (u.cls != CLS_VALU) return 0;
    if (in_list(cat, '{0, 3, 4}) && in_list(f6, '{'o20, 'o21, 'o22, 'o23, 'o27})) return 1;
    return (cat == 5) && (f6 == 'o27);
  endfunction

  // --------------------------------------------------------------------------
  // Vtype
  // --------------------------------------------------------------------------

  function automatic int lmul_of(vtype_t v);
    case (v.vlmul)
      3'b101:  return -3;
      3'b110:  return -2;
      3'b111:  return -1;
      default: return int'(v.vlmul);
    endcase
  endfunction

  function automatic vtype_t vtype_of_zimm(uop_t u);
    vtype_t v;
    int     lmul;
    int     sew;
    bit     bad;
    v   = '0;
    sew = int'(u.imm[5:3]);
    bad = (sew > 3) || (u.imm[2:0] == 3'b100);
    if ((u.op == OP_VSETVLI) && (u.imm[10:8] != 0)) bad = 1;
    if ((u.op == OP_VSETIVLI) && (u.imm[9:8] != 0)) bad = 1;
    if (!bad) begin
      v.vlmul = u.imm[2:0];
      lmul    = lmul_of(v);
      // SEW may not exceed 64 x LMUL
      if ((8 << sew) * 8 > 64 * (1 << (lmul + 3))) bad = 1;
    end
    if (bad) begin
      v      = '0;
      v.vill = 1'b1;
    end else begin
      v.vlmul = u.imm[2:0];
      v.vsew  = u.imm[5:3];
      v.vta   = u.imm[6];
      v.vma   = u.imm[7];
    end
    return v;
  endfunction

  // --------------------------------------------------------------------------
  // Crack
  // --------------------------------------------------------------------------

  function automatic int regs(int exponent);
    return (exponent > 0) ? (1 << exponent) : 1;
  endfunction

  function automatic int log_of(int exponent);
    return (exponent > 0) ? exponent : 0;
  endfunction

  function automatic reg_t vreg(int number);
    reg_t r;
    r.rclass = RC_VEC;
    r.idx    = RegIdxWidth'(number);
    return r;
  endfunction

  function automatic reg_t plus(reg_t base, int offset);
    reg_t r;
    r = base;
    if (base.rclass == RC_VEC) begin
      r.idx = RegIdxWidth'((int'(base.idx) + offset) % 32);
    end
    return r;
  endfunction

  function automatic bit misaligned(reg_t r, int exponent);
    if ((r.rclass != RC_VEC) || (exponent == NoExp)) return 0;
    return (int'(r.idx) % regs(exponent)) != 0;
  endfunction

  function automatic uop_t fault_of(uop_t u);
    uop_t f;
    f          = u;
    f.cls      = CLS_FAULT;
    f.op       = OP_FAULT_ILLEGAL;
    f.dst      = '0;
    f.src      = '0;
    f.imm      = '0;
    f.tval_sel = TVAL_ZERO;
    return f;
  endfunction

  function automatic logic [31:0] merge_imm(int part, int k, int eew, int layout);
    logic [31:0] imm;
    imm        = '0;
    imm[2:0]   = 3'(part >> k);
    imm[5:3]   = 3'(part % (1 << k));
    imm[7:6]   = 2'(k);
    imm[9:8]   = 2'(eew);
    imm[11:10] = 2'(layout);
    return imm;
  endfunction

  // Applies the four-source rule to one logical uop
  function automatic void emit(ref uop_t out[$], input uop_t logical, input int part,
                               input bit accumulate, input bit store, input bit merge_vm,
                               input logic [31:0] imm_of_merge);
    int   reads;
    uop_t compute;
    uop_t merge;
    reads = 0;
    for (int s = 0; s < 3; s++) begin
      if (logical.src[s].rclass != RC_NONE) reads++;
    end
    if (logical.vec.vm == 1'b0) reads++;
    if (store || (reads <= 3)) begin
      out.push_back(logical);
      return;
    end
    compute     = logical;
    compute.dst = vreg(32 + part);
    if (accumulate) begin
      compute.vec.vm = 1'b1;
    end else begin
      compute.src[2] = '0;
    end
    merge        = logical;
    merge.cls    = CLS_VALU;
    merge.op     = MergeOp;
    merge.src[0] = vreg(32 + part);
    merge.src[1] = logical.src[2];
    merge.src[2] = '0;
    merge.vec.vm = merge_vm;
    merge.imm    = imm_of_merge;
    out.push_back(compute);
    out.push_back(merge);
  endfunction

  function automatic logic [31:0] zero_imm(int group_reg, int width);
    logic [31:0] imm;
    imm      = '0;
    imm[2:0] = 3'(group_reg);
    imm[9:8] = 2'(width);
    return imm;
  endfunction

  // Masked floating-point multiply-add: three zero uops, the compute and the
  // merge for each destination register
  function automatic void zero_crack(ref uop_t out[$], input uop_t u, input int parts,
                                     input int source_log, input int s, input int wd);
    uop_t x;
    reg_t operand[3];
    int   group_reg[3];
    int   width[3];
    for (int p = 0; p < parts; p++) begin
      int g;
      g            = p >> ($clog2(parts) - source_log);
      operand[0]   = plus(u.src[0], g);
      operand[1]   = plus(u.src[1], g);
      operand[2]   = plus(u.dst, p);
      group_reg[0] = g;
      group_reg[1] = g;
      group_reg[2] = p;
      width[0]     = s;
      width[1]     = s;
      width[2]     = wd;
      for (int t = 0; t < 3; t++) begin
        x          = u;
        x.cls      = CLS_VALU;
        x.op       = ZeroOp;
        x.dst      = vreg(32 + t);
        x.src[0]   = operand[t];
        x.src[1]   = '0;
        x.src[2]   = '0;
        x.vec.vm   = 1'b0;
        x.imm      = zero_imm(group_reg[t], width[t]);
        out.push_back(x);
      end
      x        = u;
      x.dst    = vreg(34);
      x.src[0] = vreg(32);
      x.src[1] = vreg(33);
      x.src[2] = vreg(34);
      x.vec.vm = 1'b1;
      out.push_back(x);
      x        = u;
      x.cls    = CLS_VALU;
      x.op     = MergeOp;
      x.dst    = plus(u.dst, p);
      x.src[0] = vreg(34);
      x.src[1] = plus(u.dst, p);
      x.src[2] = '0;
      x.vec.vm = 1'b0;
      x.imm    = merge_imm(p, 0, wd, 0);
      out.push_back(x);
    end
  endfunction

  function automatic void rom_sequence(uop_t u, ref uop_t out[$]);
    uop_t first;
    uop_t self;
    self      = u;
    self.cls  = CLS_SYSTEM;
    first     = u;
    first.cls = CLS_SYSTEM;
    first.dst = '0;
    first.src = '0;
    if (in_list(int'(u.op), '{1, 2, 3, 5, 6, 7, 8, 9, 10, 11, 12})) begin
      first.op  = OP_DRAIN;
      first.imm = '0;
      out.push_back(first);
    end else if (in_list(int'(u.op), '{13, 14})) begin
      first.op  = OP_FENCE;
      first.imm = 32'h0FF;
      out.push_back(first);
    end
    out.push_back(self);
  endfunction

  function automatic void crack(uop_t u, bit rom, vtype_t vt, ref uop_t out[$]);
    model_group_e group;
    int l;
    int s;
    int w;
    int d;
    int a;
    int b;
    int fields;
    int parts;
    int part_log;
    int lmul_regs;
    int nr;
    int eew;
    int layout;
    int k;
    bit acc;
    bit mask_dst;
    bit v0d;
    bit store;
    bit old;
    bit whole;
    bit bad;
    bit perm;
    reg_t data_reg;
    uop_t x;

    out.delete();
    if (rom) begin
      rom_sequence(u, out);
    end else begin
      group    = group_of(u);
      l        = lmul_of(vt);
      s        = int'(vt.vsew);
      w        = (u.vec.eew == 3'b000) ? 0 : int'(u.vec.eew) - 4;
      d        = l;
      a        = l;
      b        = l;
      fields   = 1;
      acc      = 0;
      mask_dst = 0;
      whole    = 0;
      perm     = 0;
      eew      = s;
      layout   = 0;
      store    = (u.cls == CLS_VMEM) && u.op[7];
      v0d      = reads_v0_as_data(u);
      bad      = vt.vill;

      case (group)
        M_MACC:   acc = 1;
        M_WIDEN: begin
          d   = l + 1;
          eew = s + 1;
        end
        M_WIDEN_W: begin
          d   = l + 1;
          b   = l + 1;
          eew = s + 1;
        end
        M_WMACC: begin
          d   = l + 1;
          acc = 1;
          eew = s + 1;
        end
        M_NARROW: b = l + 1;
        M_EXT: begin
          k = (u.imm[2:1] == 2'b01) ? 3 : (u.imm[2:1] == 2'b10) ? 2 : 1;
          a = NoExp;
          b = l - k;
          if (s < k) bad = 1;
        end
        M_CMP: begin
          d = NoExp;
          mask_dst = 1;
        end
        M_RED, M_WRED: begin
          d = NoExp;
          a = NoExp;
          if (group == M_WRED) eew = s + 1;
        end
        M_MASK_LOGIC, M_MSET: begin
          d = NoExp;
          a = NoExp;
          b = NoExp;
          mask_dst = 1;
        end
        M_SCALAR_OUT, M_SCALAR_IN: begin
          d = NoExp;
          a = NoExp;
          b = NoExp;
        end
        M_IOTA: begin
          a = NoExp;
          b = NoExp;
        end
        M_GATHER: perm = 1;
        M_GATHER16: begin
          perm = 1;
          a = 1 - s + l;
        end
        M_SLIDEUP, M_SLIDEDOWN, M_SLIDE1UP, M_SLIDE1DOWN, M_COMPRESS: begin
          perm = 1;
          a    = NoExp;
        end
        M_WHOLE_MOVE: begin
          whole = 1;
          nr = int'(u.imm[2:0]) + 1;
        end
        M_UNIT, M_STRIDED: begin
          d      = w - s + l;
          a      = NoExp;
          b      = NoExp;
          fields = int'(u.vec.nf) + 1;
          eew    = w;
        end
        M_INDEXED: begin
          d      = l;
          a      = NoExp;
          b      = w - s + l;
          fields = int'(u.vec.nf) + 1;
        end
        M_WHOLE: begin
          whole = 1;
          nr = int'(u.vec.nf) + 1;
        end
        M_MASK: begin
          d = NoExp;
          a = NoExp;
          b = NoExp;
          mask_dst = 1;
        end
        default:  ;
      endcase

      if (whole) begin
        bad = !in_list(nr, '{1, 2, 4, 8});
        d   = (nr == 8) ? 3 : (nr == 4) ? 2 : (nr == 2) ? 1 : 0;
        a   = NoExp;
        b   = (group == M_WHOLE_MOVE) ? d : NoExp;
      end
      if (mask_dst) layout = 1;
      if ((group == M_RED) || (group == M_WRED)) layout = 2;

      // Illegal cases
      if ((d != NoExp) && ((d > 3) || (d < -3))) bad = 1;
      if ((a != NoExp) && ((a > 3) || (a < -3))) bad = 1;
      if ((b != NoExp) && ((b > 3) || (b < -3))) bad = 1;
      if (u.cls == CLS_VMEM) begin
        data_reg = store ? u.src[2] : u.dst;
        if (fields * regs(d == NoExp ? 0 : d) > 8) bad = 1;
        if (int'(data_reg.idx) + fields * regs(d == NoExp ? 0 : d) > 32) bad = 1;
        if (store && misaligned(u.src[2], d)) bad = 1;
      end
      if (misaligned(u.dst, d) || misaligned(u.src[0], a) || misaligned(u.src[1], b)) bad = 1;

      if (bad) begin
        out.push_back(fault_of(u));
      end else begin
        // Old destination rule
        if (mask_dst) begin
          old = !u.vec.vm && !vt.vma && !v0d;
        end else begin
          old = !vt.vta || (!u.vec.vm && !vt.vma && !v0d);
        end
        if (whole || store || (group == M_SCALAR_OUT) || (group == M_MASK)) old = 0;

        lmul_regs = regs(l);
        part_log  = 0;
        if ((d != NoExp) && (log_of(d) > part_log)) part_log = log_of(d);
        if ((a != NoExp) && (log_of(a) > part_log)) part_log = log_of(a);
        if ((b != NoExp) && (log_of(b) > part_log)) part_log = log_of(b);
        parts = 1 << part_log;

        if ((group == M_RED) || (group == M_WRED)) begin
          for (int j = 0; j < lmul_regs; j++) begin
            x        = u;
            x.src[0] = (j == 0) ? u.src[0] : vreg(32);
            x.src[1] = plus(u.src[1], j);
            x.dst    = (j == lmul_regs - 1) ? u.dst : vreg(32);
            x.src[2] = ((j == lmul_regs - 1) && !vt.vta) ? u.dst : '0;
            emit(out, x, 0, 0, 0, 1, merge_imm(0, 0, eew, 2));
          end
        end else if (perm) begin
          int   dst_log;
          int   first;
          int   last;
          reg_t dst;
          reg_t temp;
          bit   partial;
          dst_log = log_of(l);
          for (int p = 0; p < parts; p++) begin
            dst     = plus(u.dst, p >> (part_log - dst_log));
            temp    = vreg(32 + p);
            partial = (p % (1 << (part_log - dst_log))) != 0;
            case (group)
              M_SLIDEUP: begin
                first = 0;
                last  = p;
              end
              M_SLIDEDOWN: begin
                first = p;
                last  = lmul_regs - 1;
              end
              M_SLIDE1UP: begin
                first = (p > 0) ? p - 1 : 0;
                last  = p;
              end
              M_SLIDE1DOWN: begin
                first = p;
                last  = (p + 1 < lmul_regs) ? p + 1 : p;
              end
              M_COMPRESS: begin
                first = p;
                last  = lmul_regs - 1;
              end
              default: begin
                first = 0;
                last  = lmul_regs - 1;
              end
            endcase
            for (int j = first; j <= last; j++) begin
              x        = u;
              x.dst    = temp;
              x.src[0] = (a == NoExp) ? u.src[0] : plus(u.src[0], p >> (part_log - log_of(a)));
              x.src[1] = plus(u.src[1], j);
              if (j != first) begin
                x.src[2] = temp;
              end else if (group == M_SLIDEUP) begin
                x.src[2] = dst;
              end else begin
                x.src[2] = '0;
              end
              x.vec.vm = 1'b1;
              out.push_back(x);
            end
            x        = u;
            x.cls    = CLS_VALU;
            x.op     = MergeOp;
            x.dst    = dst;
            x.src[0] = temp;
            x.src[1] = (partial || old) ? dst : '0;
            x.src[2] = '0;
            x.imm    = merge_imm(p, part_log - dst_log, eew, 0);
            out.push_back(x);
          end
        end else if (in_list(group, '{M_MACC, M_WMACC}) && in_list(int'(u.op[8:6]), '{1, 5}) &&
                     !u.vec.vm) begin
          zero_crack(out, u, parts, log_of(l), s, eew);
        end else begin
          int dst_log;
          int dst_regs;
          dst_log  = log_of(d == NoExp ? 0 : d);
          dst_regs = 1 << dst_log;
          for (int f = 0; f < fields; f++) begin
            for (int p = 0; p < parts; p++) begin
              int offset;
              bit partial;
              offset   = f * dst_regs + (p >> (part_log - dst_log));
              partial  = (p % (1 << (part_log - dst_log))) != 0;
              x        = u;
              x.dst    = plus(u.dst, offset);
              x.src[0] = (a == NoExp) ? u.src[0] : plus(u.src[0], p >> (part_log - log_of(a)));
              x.src[1] = (b == NoExp) ? u.src[1] : plus(u.src[1], p >> (part_log - log_of(b)));
              if (store) begin
                x.src[2]   = plus(u.src[2], offset);
                x.mf_store = 1'b1;
              end else if (acc || partial || old) begin
                x.src[2] = x.dst;
              end else begin
                x.src[2] = '0;
              end
              emit(out, x, p, acc, store, v0d, merge_imm(p, part_log - dst_log, eew, layout));
            end
          end
        end
      end
    end

    // Positions
    foreach (out[index]) begin
      if ((out[index].cls == CLS_FAULT) && !rom) begin
        out[index].crack_idx = '0;
        out[index].crack_cnt = 5'd1;
        out[index].last      = 1'b1;
      end else begin
        out[index].crack_idx = 5'(index % 32);
        out[index].crack_cnt = (out.size() <= 31) ? 5'(out.size()) : 5'd0;
        out[index].last      = (index == out.size() - 1);
      end
    end
  endfunction

endpackage
