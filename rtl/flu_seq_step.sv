// ============================================================================
// flu_seq_step.sv
// One uop of a crack or ROM sequence
// ============================================================================

module flu_seq_step
  import flu_pkg::*;
  import flu_seq_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  crack_desc_t           desc_i,
    input  logic [CountWidth-1:0] total_i,
    input  crack_state_t          state_i,
    input  rom_uop_t              rom_i,
    output uop_t                  uop_o,
    output crack_state_t          next_o
);

  `include "flu_assert.svh"

  typedef struct packed {
    uop_t         uop;
    crack_state_t next;
  } step_t;

  // --------------------------------------------------------------------------
  // Operand helpers
  // --------------------------------------------------------------------------

  // Architectural vector registers wrap at 32
  function automatic reg_t reg_offset(reg_t base, logic [3:0] offset);
    reg_t result;
    result = base;
    if (base.rclass == RC_VEC) begin
      result.idx = {1'b0, base.idx[4:0] + 5'(offset)};
    end
    return result;
  endfunction

  function automatic reg_t temp_reg(logic [2:0] part);
    reg_t result;
    result.rclass = RC_VEC;
    result.idx    = RegIdxWidth'(TempBase) + RegIdxWidth'(part);
    return result;
  endfunction

  function automatic logic [2:0] low_mask(logic [1:0] bits);
    return 3'((4'd1 << bits) - 4'd1);
  endfunction

  function automatic logic [31:0] zero_imm(logic [2:0] group_reg, logic [1:0] eew);
    return {22'b0, eew, 5'b0, group_reg};
  endfunction

  function automatic logic [31:0] merge_imm(logic [2:0] part, logic [1:0] split_log,
                                            logic [1:0] eew, layout_e layout);
    logic [2:0] group_reg;
    logic [2:0] sub_part;
    group_reg = part >> split_log;
    sub_part  = part & low_mask(split_log);
    return {20'b0, layout, eew, split_log, sub_part, group_reg};
  endfunction

  // --------------------------------------------------------------------------
  // One uop of the sequence
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // The source range depends on the group and LMUL fields alone
  function automatic logic [2:0] first_source(crack_desc_t d, logic [2:0] part);
    unique case (d.group)
      VG_SLIDEDOWN, VG_SLIDE1DOWN, VG_COMPRESS: return part;
      VG_SLIDE1UP:                              return (part == 3'd0) ? 3'd0 : part - 3'd1;
      default:                                  return 3'd0;
    endcase
  endfunction

  function automatic logic [2:0] last_source(crack_desc_t d, logic [2:0] part);
    logic [2:0] top;
    top = low_mask(d.lmul_log);
    unique case (d.group)
      VG_SLIDEUP, VG_SLIDE1UP: return part;
      VG_SLIDE1DOWN:           return (part == top) ? part : part + 3'd1;
      default:                 return top;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic step_t step(crack_desc_t d, logic [CountWidth-1:0] count, crack_state_t s,
                                 rom_uop_t rom);
    step_t              result;
    uop_t               u;
    crack_state_t       n;
    logic         [1:0] shift_dst;
    logic         [3:0] dst_offset;
    logic         [2:0] last_part;
    logic         [2:0] top;
    logic               partial;
    logic               old;
    logic               split;
    reg_t               dst;
    reg_t               src0;
    reg_t               src1;
    reg_t               src2;

    u           = d.base;
    n           = s;
    n.pos       = s.pos + 1'b1;
    shift_dst   = d.part_log - d.dst_log;
    last_part   = low_mask(d.part_log);
    top         = low_mask(d.lmul_log);

    u.crack_idx = s.pos[CrackWidth-1:0];
    u.crack_cnt = (count < CountWidth'(32)) ? count[CrackWidth-1:0] : '0;
    u.last      = (s.pos == count - 1'b1);

    unique case (d.shape)
      // ----------------------------------------------------------------------
      SH_ROM: begin
        u.cls = CLS_SYSTEM;
        u.op  = rom.op;
        if (!rom.keep) begin
          u.dst = '0;
          u.src = '0;
          u.imm = {20'b0, rom.imm};
        end
      end

      // ----------------------------------------------------------------------
      SH_GRID: begin
        dst_offset = 4'(s.field << d.dst_log) + 4'(s.part >> shift_dst);
        dst        = reg_offset(u.dst, dst_offset);
        src0       = reg_offset(u.src[0], 4'(s.part >> d.shift_src0));
        src1       = reg_offset(u.src[1], 4'(s.part >> d.shift_src1));
        partial    = (shift_dst != 2'd0) && ((s.part & low_mask(shift_dst)) != 3'd0);
        old        = d.accumulate || partial || d.need_old;
        if (d.store) begin
          src2 = reg_offset(u.src[2], dst_offset);
        end else begin
          src2 = old ? dst : '0;
        end
        split = d.split_ok && old;

        if (d.zero_split) begin
          u.cls    = CLS_VALU;
          u.op     = OP_VSEQ_ZERO;
          u.src[1] = '0;
          u.src[2] = '0;
          u.vec.vm = 1'b0;
          unique case (s.stage)
            3'd0: begin
              u.dst    = temp_reg(3'd0);
              u.src[0] = src0;
              u.imm    = zero_imm(s.part >> d.shift_src0, d.source_eew);
            end
            3'd1: begin
              u.dst    = temp_reg(3'd1);
              u.src[0] = src1;
              u.imm    = zero_imm(s.part >> d.shift_src1, d.source_eew);
            end
            3'd2: begin
              u.dst    = temp_reg(3'd2);
              u.src[0] = dst;
              u.imm    = zero_imm(s.part, d.merge_eew);
            end
            3'd3: begin
              u.cls    = d.base.cls;
              u.op     = d.base.op;
              u.dst    = temp_reg(3'd2);
              u.src[0] = temp_reg(3'd0);
              u.src[1] = temp_reg(3'd1);
              u.src[2] = temp_reg(3'd2);
              u.vec.vm = 1'b1;
              u.imm    = d.base.imm;
            end
            default: begin
              u.op     = OP_VSEQ_MERGE;
              u.dst    = dst;
              u.src[0] = temp_reg(3'd2);
              u.src[1] = dst;
              u.imm    = merge_imm(s.part, 2'd0, d.merge_eew, LAYOUT_ELEMENT);
            end
          endcase
        end else if (s.merge) begin
          u.cls    = CLS_VALU;
          u.op     = OP_VSEQ_MERGE;
          u.dst    = dst;
          u.src[0] = temp_reg(s.part);
          u.src[1] = src2;
          u.src[2] = '0;
          u.vec.vm = d.merge_vm;
          u.imm    = merge_imm(s.part, shift_dst, d.merge_eew, d.layout);
        end else if (split) begin
          u.dst    = temp_reg(s.part);
          u.src[0] = src0;
          u.src[1] = src1;
          u.src[2] = d.accumulate ? src2 : '0;
          u.vec.vm = d.accumulate;
        end else begin
          u.dst    = dst;
          u.src[0] = src0;
          u.src[1] = src1;
          u.src[2] = src2;
        end
        if (d.store) begin
          u.mf_store = 1'b1;
        end

        if (d.zero_split && (s.stage != 3'(ZeroSplitUops - 1))) begin
          n.stage = s.stage + 1'b1;
        end else if (!d.zero_split && !s.merge && split) begin
          n.merge = 1'b1;
        end else begin
          n.merge = 1'b0;
          n.stage = '0;
          if (s.part == last_part) begin
            n.part  = '0;
            n.field = s.field + 1'b1;
          end else begin
            n.part = s.part + 1'b1;
          end
        end
      end

      // ----------------------------------------------------------------------
      SH_RED: begin
        split = (s.part == top) && !u.vec.vm && d.need_old;
        if (s.merge) begin
          u.cls    = CLS_VALU;
          u.op     = OP_VSEQ_MERGE;
          u.src[0] = temp_reg(3'd0);
          u.src[1] = d.base.dst;
          u.src[2] = '0;
          u.vec.vm = 1'b1;
          u.imm    = merge_imm(3'd0, 2'd0, d.merge_eew, LAYOUT_SCALAR);
        end else begin
          if (s.part != 3'd0) begin
            u.src[0] = temp_reg(3'd0);
          end
          u.src[1] = reg_offset(d.base.src[1], 4'(s.part));
          if ((s.part != top) || split) begin
            u.dst = temp_reg(3'd0);
          end
          u.src[2] = ((s.part == top) && d.need_old && !split) ? d.base.dst : '0;
        end

        if (!s.merge && split) begin
          n.merge = 1'b1;
        end else begin
          n.merge = 1'b0;
          n.part  = s.part + 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      SH_PERM: begin
        dst     = reg_offset(u.dst, 4'(s.part >> shift_dst));
        src0    = reg_offset(u.src[0], 4'(s.part >> d.shift_src0));
        partial = (shift_dst != 2'd0) && ((s.part & low_mask(shift_dst)) != 3'd0);
        if (s.merge) begin
          u.cls    = CLS_VALU;
          u.op     = OP_VSEQ_MERGE;
          u.dst    = dst;
          u.src[0] = temp_reg(s.part);
          u.src[1] = (partial || d.need_old) ? dst : '0;
          u.src[2] = '0;
          u.imm    = merge_imm(s.part, shift_dst, d.merge_eew, LAYOUT_ELEMENT);
          n.merge  = 1'b0;
          n.part   = s.part + 1'b1;
          n.source = first_source(d, s.part + 1'b1);
        end else begin
          u.dst    = temp_reg(s.part);
          u.src[0] = src0;
          u.src[1] = reg_offset(d.base.src[1], 4'(s.source));
          if (s.source != first_source(d, s.part)) begin
            u.src[2] = temp_reg(s.part);
          end else if (d.group == VG_SLIDEUP) begin
            u.src[2] = dst;
          end else begin
            u.src[2] = '0;
          end
          u.vec.vm = 1'b1;
          if (s.source == last_source(d, s.part)) begin
            n.merge = 1'b1;
          end else begin
            n.source = s.source + 1'b1;
          end
        end
      end

      default: begin
      end
    endcase

    if (d.fault) begin
      u           = d.base;
      u.cls       = CLS_FAULT;
      u.op        = OP_FAULT_ILLEGAL;
      u.dst       = '0;
      u.src       = '0;
      u.imm       = '0;
      u.tval_sel  = TVAL_ZERO;
      u.crack_idx = '0;
      u.crack_cnt = CrackWidth'(1);
      u.last      = 1'b1;
    end

    result.uop  = u;
    result.next = n;
    return result;
  endfunction


  step_t result;

  assign result = step(desc_i, total_i, state_i, rom_i);
  assign uop_o  = result.uop;
  assign next_o = result.next;

  `FLU_ASSERT(StepInSequence_A, (state_i.pos < total_i) |-> (next_o.pos == state_i.pos + 1'b1))

endmodule
