// ============================================================================
// flu_seq_desc.sv
// Crack descriptor and length of one decode slot
// ============================================================================

module flu_seq_desc
  import flu_pkg::*;
  import flu_seq_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  uop_t         uop_i,
    input  crack_class_t class_i,
    input  vtype_t       vtype_i,
    output crack_desc_t  desc_o
);

  `include "flu_assert.svh"

  // The configuration fields of the class serve the scalar run
  logic unused_class;

  assign unused_class = ^{class_i.vsetvl, class_i.sets_vtype, class_i.set_vtype};

  // Uops of the triangular permutations (chain and merges) and of slide1up
  // and slide1down for 1, 2, 4 and 8 registers
  localparam logic [5:0] TriangleUops[4] = '{6'd2, 6'd5, 6'd14, 6'd44};
  localparam logic [5:0] Slide1Uops[4] = '{6'd2, 6'd5, 6'd11, 6'd23};

  typedef logic signed [4:0] exponent_t;

  function automatic exponent_t exponent(exp_rule_t rule, exponent_t lmul, exponent_t sew);
    exponent_t result;
    result = exponent_t'(rule.offset);
    if (rule.lmul) begin
      result = result + lmul;
    end
    if (rule.sew) begin
      result = result - sew;
    end
    return result;
  endfunction

  function automatic logic out_of_range(exponent_t value);
    return (value > 5'sd3) || (value < -5'sd3);
  endfunction

  function automatic logic [1:0] exp_to_log(exponent_t value);
    return (value > 5'sd0) ? value[1:0] : 2'd0;
  endfunction

  function automatic logic [2:0] low_mask(logic [1:0] bits);
    return 3'((4'd1 << bits) - 4'd1);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low index bits decide the alignment
  function automatic logic aligned(reg_t operand, logic [1:0] log_regs);
    if (operand.rclass != RC_VEC) begin
      return 1'b1;
    end
    return (operand.idx[2:0] & low_mask(log_regs)) == 3'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Descriptor
  // --------------------------------------------------------------------------

  // Every exponent rule is judged under the vtype alone, which comes from a
  // register, and each operand's rule from the class only selects its entry
  typedef struct packed {
    logic       bad;
    logic [1:0] log;
  } exp_fact_t;

  exp_fact_t fact [2][2][8];
  exponent_t lmul;

  always_comb begin
    exponent_t sew;
    exponent_t value;
    exp_rule_t rule;

    lmul = exponent_t'(lmul_exp(vtype_i.vlmul));
    sew  = exponent_t'({2'b00, vtype_i.vsew});
    for (int use_lmul = 0; use_lmul < 2; use_lmul++) begin
      for (int use_sew = 0; use_sew < 2; use_sew++) begin
        for (int offset = 0; offset < 8; offset++) begin
          rule.lmul                           = 1'(use_lmul);
          rule.sew                            = 1'(use_sew);
          rule.offset                         = 3'(offset);
          value                               = exponent(rule, lmul, sew);
          fact[use_lmul][use_sew][offset].bad = out_of_range(value);
          fact[use_lmul][use_sew][offset].log = exp_to_log(value);
        end
      end
    end
  end

  crack_desc_t       desc;
  logic              illegal;
  logic        [1:0] src0_log;
  logic        [1:0] src1_log;

  always_comb begin
    exp_fact_t dst_fact;
    exp_fact_t src0_fact;
    exp_fact_t src1_fact;

    dst_fact  = fact[class_i.dst.lmul][class_i.dst.sew][class_i.dst.offset[2:0]];
    src0_fact = fact[class_i.src0.lmul][class_i.src0.sew][class_i.src0.offset[2:0]];
    src1_fact = fact[class_i.src1.lmul][class_i.src1.sew][class_i.src1.offset[2:0]];

    if (class_i.whole) begin
      illegal = class_i.bad_regs;
    end else begin
      illegal = vtype_i.vill || ({1'b0, vtype_i.vsew} < {1'b0, class_i.sew_min});
    end
    if (dst_fact.bad || src0_fact.bad || src1_fact.bad) begin
      illegal = 1'b1;
    end

    desc            = '0;
    desc.shape      = class_i.shape;
    desc.group      = class_i.group;
    desc.base       = uop_i;
    desc.fields_m1  = class_i.fields_m1;
    desc.accumulate = class_i.accumulate;
    desc.store      = class_i.store;
    desc.split_ok   = class_i.split_ok;
    desc.zero_split = class_i.zero_split;
    desc.merge_vm   = class_i.merge_vm;
    desc.layout     = class_i.layout;
    desc.source_eew = vtype_i.vsew[1:0];
    unique case (class_i.eew_rule)
      EEW_WIDE:  desc.merge_eew = 2'(vtype_i.vsew + 3'd1);
      EEW_WIDTH: desc.merge_eew = 2'(eew_exp(uop_i.vec.eew));
      default:   desc.merge_eew = vtype_i.vsew[1:0];
    endcase

    desc.lmul_log = exp_to_log(lmul);
    desc.dst_log  = dst_fact.log;
    src0_log      = src0_fact.log;
    src1_log      = src1_fact.log;
    if (class_i.shape == SH_RED) begin
      desc.part_log = src1_log;
      desc.lmul_log = src1_log;
    end else if (class_i.shape == SH_PERM) begin
      desc.part_log = (src0_log > desc.lmul_log) ? src0_log : desc.lmul_log;
    end else begin
      desc.part_log = desc.dst_log;
      if (src0_log > desc.part_log) begin
        desc.part_log = src0_log;
      end
      if (src1_log > desc.part_log) begin
        desc.part_log = src1_log;
      end
    end
    desc.shift_src0 = desc.part_log - src0_log;
    desc.shift_src1 = desc.part_log - src1_log;

    // Old destination
    if (class_i.no_old) begin
      desc.need_old = 1'b0;
    end else if (class_i.shape == SH_RED) begin
      desc.need_old = !vtype_i.vta;
    end else begin
      desc.need_old = (!uop_i.vec.vm && !vtype_i.vma && !class_i.v0_data) ||
                      (!class_i.mask_dst && !vtype_i.vta);
    end
  end

  // --------------------------------------------------------------------------
  // Segment and alignment checks
  // --------------------------------------------------------------------------

  // The checks are made for every register-group size and picked by the
  // sizes afterwards, so that the exponents only select at the end
  logic       misfit;
  logic [3:0] dst_misfit;
  logic [3:0] src0_misfit;
  logic [3:0] src1_misfit;

  always_comb begin
    logic [3:0] fields;
    logic [4:0] data_base;
    logic [5:0] data_end;

    fields    = 4'(class_i.fields_m1) + 4'd1;
    data_base = class_i.store ? uop_i.src[2].idx[4:0] : uop_i.dst.idx[4:0];
    for (int log_regs = 0; log_regs < 4; log_regs++) begin
      logic segment_bad;
      logic align_bad;
      data_end = {1'b0, data_base} + (6'(fields) << log_regs);
      segment_bad = (fields > (4'd8 >> log_regs)) || ((uop_i.cls == CLS_VMEM) && (data_end > 6'd32));
      align_bad = !aligned(uop_i.dst, 2'(log_regs)) ||
          (class_i.store && !aligned(uop_i.src[2], 2'(log_regs)));
      dst_misfit[log_regs] = segment_bad || align_bad;
      src0_misfit[log_regs] = !aligned(uop_i.src[0], 2'(log_regs));
      src1_misfit[log_regs] = !aligned(uop_i.src[1], 2'(log_regs));
    end
    misfit = dst_misfit[desc.dst_log] || src0_misfit[src0_log] || src1_misfit[src1_log];
  end

  // --------------------------------------------------------------------------
  // Sequence length
  // --------------------------------------------------------------------------

  // The ROM length is found by the engine from the op. The lengths avoid
  // adders behind the part counts: a sum of two powers of two is an OR, and
  // the field multiples of an unsplit first part come from the field count
  // alone, in parallel with the exponents.
  logic [CountWidth-1:0] field_multiple[4];

  always_comb begin
    logic [CountWidth-1:0] fields;
    fields            = CountWidth'(class_i.fields_m1) + CountWidth'(1);
    field_multiple[0] = fields;
    field_multiple[1] = (fields << 1) + fields;
    field_multiple[2] = (fields << 3) - fields;
    field_multiple[3] = (fields << 4) - fields;
  end

  // Grids for every pair of part and destination sizes, picked by the sizes
  // at the end
  logic [CountWidth-1:0] split_grid[4] [4];
  logic [CountWidth-1:0] field_grid[4];

  for (genvar part_log = 0; part_log < 4; part_log++) begin : g_grid
    for (genvar dst_log = 0; dst_log < 4; dst_log++) begin : g_dst
      assign split_grid[part_log][dst_log] = field_multiple[(part_log+4-dst_log)%4] << dst_log;
    end
    assign field_grid[part_log] = CountWidth'(class_i.field_uops) << part_log;
  end

  always_comb begin
    logic [CountWidth-1:0] parts;
    logic [CountWidth-1:0] lmul_regs;
    logic [CountWidth-1:0] grid;
    logic [CountWidth-1:0] total;
    logic                  merge_extra;

    parts     = CountWidth'(1) << desc.part_log;
    lmul_regs = CountWidth'(1) << desc.lmul_log;

    // Every part of every field with the uops of its split. When no old
    // value is needed, the part that starts each destination register is not
    // split, which gives NF x r(d) x (2^(k+1) - 1) uops with k = log2 of the
    // parts per destination register.
    if (desc.split_ok && !desc.accumulate && !desc.need_old) begin
      grid = split_grid[desc.part_log][desc.dst_log];
    end else begin
      grid = field_grid[desc.part_log];
    end

    merge_extra = !uop_i.vec.vm && desc.need_old;

    unique case (class_i.shape)
      SH_ROM:  total = '0;
      SH_RED: begin
        if (desc.lmul_log == 2'd0) begin
          total = merge_extra ? CountWidth'(2) : CountWidth'(1);
        end else begin
          total = lmul_regs | CountWidth'(merge_extra);
        end
      end
      SH_PERM: begin
        unique case (class_i.group)
          VG_GATHER, VG_GATHER16: begin
            if (desc.lmul_log == 2'd0) begin
              total = parts << 1;
            end else begin
              total = (parts << desc.lmul_log) | parts;
            end
          end
          VG_SLIDE1UP, VG_SLIDE1DOWN: total = CountWidth'(Slide1Uops[desc.lmul_log]);
          default:                    total = CountWidth'(TriangleUops[desc.lmul_log]);
        endcase
      end
      default: total = grid;
    endcase

    // An illegal crack is one fault uop, which replaces the fields of the
    // first step on the way out. The engine takes its length of one from
    // the fault bit, which keeps the checks off the length.
    desc_o       = desc;
    desc_o.fault = (class_i.shape != SH_ROM) && (illegal || misfit);
    desc_o.total = total;
  end

  `FLU_ASSERT(RomNeverFaults_A, (class_i.shape == SH_ROM) |-> !desc_o.fault)

endmodule
