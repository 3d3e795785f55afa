// ============================================================================
// flu_seq_class.sv
// Crack class of one decoded uop
// ============================================================================

module flu_seq_class
  import flu_pkg::*;
  import flu_seq_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  uop_t         uop_i,
    input  logic         rom_i,
    output crack_class_t class_o
);

  `include "flu_assert.svh"

  function automatic exp_rule_t exp_rule(logic lmul, logic sew, logic signed [2:0] offset);
    exp_rule_t rule;
    rule.lmul   = lmul;
    rule.sew    = sew;
    rule.offset = offset;
    return rule;
  endfunction

  always_comb begin
    crack_class_t result;
    vgroup_e      group;
    logic [3:0]   whole_regs;
    logic [2:0]   ext_shift;
    logic signed [2:0] width;

    group      = vgroup_of(uop_i);
    whole_regs = 4'd1;
    ext_shift  = 3'd4 - 3'(uop_i.imm[2:1]);
    width      = 3'(eew_exp(uop_i.vec.eew));

    result          = '0;
    result.group    = group;
    result.shape    = SH_GRID;
    result.layout   = LAYOUT_ELEMENT;
    result.eew_rule = EEW_SEW;
    result.dst      = ExpLmul;
    result.src0     = ExpLmul;
    result.src1     = ExpLmul;
    result.store    = (uop_i.cls == CLS_VMEM) && uop_i.op[7];
    result.v0_data  = v0_is_data(uop_i);

    unique case (group)
      VG_MACC: begin
        result.accumulate = 1'b1;
      end
      VG_WIDEN: begin
        result.dst      = exp_rule(1'b1, 1'b0, 3'sd1);
        result.eew_rule = EEW_WIDE;
      end
      VG_WIDEN_W: begin
        result.dst      = exp_rule(1'b1, 1'b0, 3'sd1);
        result.src1     = exp_rule(1'b1, 1'b0, 3'sd1);
        result.eew_rule = EEW_WIDE;
      end
      VG_WMACC: begin
        result.dst        = exp_rule(1'b1, 1'b0, 3'sd1);
        result.accumulate = 1'b1;
        result.eew_rule   = EEW_WIDE;
      end
      VG_NARROW: begin
        result.src1 = exp_rule(1'b1, 1'b0, 3'sd1);
      end
      VG_EXT: begin
        result.src1    = exp_rule(1'b1, 1'b0, -ext_shift);
        result.sew_min = ext_shift;
      end
      VG_CMP: begin
        result.dst      = ExpOne;
        result.mask_dst = 1'b1;
      end
      VG_RED, VG_WRED: begin
        result.shape  = SH_RED;
        result.dst    = ExpOne;
        result.src0   = ExpOne;
        result.layout = LAYOUT_SCALAR;
        if (group == VG_WRED) begin
          result.eew_rule = EEW_WIDE;
        end
      end
      VG_MASK_LOGIC, VG_MSET: begin
        result.dst      = ExpOne;
        result.src0     = ExpOne;
        result.src1     = ExpOne;
        result.mask_dst = 1'b1;
      end
      VG_SCALAR_OUT, VG_SCALAR_IN: begin
        result.dst  = ExpOne;
        result.src0 = ExpOne;
        result.src1 = ExpOne;
      end
      VG_IOTA: begin
        result.src0 = ExpOne;
        result.src1 = ExpOne;
      end
      VG_GATHER: begin
        result.shape = SH_PERM;
      end
      VG_GATHER16: begin
        result.shape = SH_PERM;
        result.src0  = exp_rule(1'b1, 1'b1, 3'sd1);
      end
      VG_SLIDEUP, VG_SLIDEDOWN, VG_SLIDE1UP, VG_SLIDE1DOWN, VG_COMPRESS: begin
        result.shape = SH_PERM;
        result.src0  = ExpOne;
      end
      VG_WHOLE_MOVE: begin
        result.whole = 1'b1;
        whole_regs   = 4'(uop_i.imm[2:0]) + 4'd1;
      end
      VG_MEM_UNIT, VG_MEM_STRIDED: begin
        result.dst       = exp_rule(1'b1, 1'b1, width);
        result.src0      = ExpOne;
        result.src1      = ExpOne;
        result.fields_m1 = uop_i.vec.nf;
        result.eew_rule  = EEW_WIDTH;
      end
      VG_MEM_INDEXED: begin
        result.src0      = ExpOne;
        result.src1      = exp_rule(1'b1, 1'b1, width);
        result.fields_m1 = uop_i.vec.nf;
      end
      VG_MEM_WHOLE: begin
        result.whole = 1'b1;
        whole_regs   = 4'(uop_i.vec.nf) + 4'd1;
      end
      VG_MEM_MASK: begin
        result.dst      = ExpOne;
        result.src0     = ExpOne;
        result.src1     = ExpOne;
        result.mask_dst = 1'b1;
      end
      default: begin
      end
    endcase

    // Whole-register forms ignore the vtype
    if (result.whole) begin
      result.bad_regs = !((whole_regs == 4'd1) || (whole_regs == 4'd2) || (whole_regs == 4'd4) ||
                          (whole_regs == 4'd8));
      result.dst = exp_rule(1'b0, 1'b0, (whole_regs >= 4'd8) ? 3'sd3 : (whole_regs >= 4'd4) ?
                            3'sd2 : (whole_regs >= 4'd2) ? 3'sd1 : 3'sd0);
      result.src0 = ExpOne;
      result.src1 = (group == VG_WHOLE_MOVE) ? result.dst : ExpOne;
    end

    if (result.mask_dst) begin
      result.layout = LAYOUT_MASK;
    end
    result.no_old   = result.whole || result.store || (group == VG_SCALAR_OUT);
    result.merge_vm = result.v0_data || (result.shape == SH_RED);

    // Four-source split, and the zeroing crack of the masked floating-point
    // multiply-adds (categories 001 and 101)
    result.split_ok = !result.store && !uop_i.vec.vm && (uop_i.src[0].rclass != RC_NONE) &&
                      (uop_i.src[1].rclass != RC_NONE);
    if (result.accumulate && !uop_i.vec.vm && (uop_i.op[7:6] == 2'b01)) begin
      result.zero_split = 1'b1;
      result.split_ok   = 1'b0;
    end

    unique case ({result.zero_split, result.split_ok})
      2'b10:   result.field_uops = 5'(ZeroSplitUops) * (5'(result.fields_m1) + 5'd1);
      2'b01:   result.field_uops = (5'(result.fields_m1) + 5'd1) << 1;
      default: result.field_uops = 5'(result.fields_m1) + 5'd1;
    endcase

    // Configuration uops
    result.vsetvl     = (uop_i.cls == CLS_VSET) && (uop_i.op == OP_VSETVL);
    result.sets_vtype = (uop_i.cls == CLS_VSET) && (uop_i.op != OP_VSETVL);
    result.set_vtype  = vtype_from_imm(uop_i);

    // A ROM sequence needs its shape alone
    if (rom_i) begin
      result       = '0;
      result.shape = SH_ROM;
    end
    class_o = result;
  end

  `FLU_ASSERT_INIT(ClassWidth_A, $bits(crack_class_t) == CrackClassWidth)
  `FLU_ASSERT(ZeroSplitMasked_A, class_o.zero_split |-> !uop_i.vec.vm)

endmodule
