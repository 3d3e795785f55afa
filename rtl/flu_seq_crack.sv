// ============================================================================
// flu_seq_crack.sv
// Vector crack and ROM sequence engine
// ============================================================================

module flu_seq_crack
  import flu_pkg::*;
  import flu_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    input logic   load_i,
    input logic   load_rom_i,
    input uop_t    load_uop_i,
    input vgroup_e load_group_i,
    input vtype_t load_vtype_i,

    output logic                busy_o,
    output logic                first_o,
    output logic [SeqWidth-1:0] out_valid_o,
    output uop_t                out_uop_o  [SeqWidth],
    input  logic                advance_i,
    output logic                done_o
);

  `include "flu_assert.svh"

  typedef struct packed {
    uop_t         uop;
    crack_state_t next;
  } step_t;

  // Chain uops of the triangular permutations for 1, 2, 4 and 8 registers
  localparam logic [5:0] Triangle[4] = '{6'd1, 6'd3, 6'd10, 6'd36};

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

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low index bits decide the alignment
  function automatic logic aligned(reg_t operand, logic [1:0] log_regs);
    if (operand.rclass != RC_VEC) begin
      return 1'b1;
    end
    return (operand.idx[2:0] & low_mask(log_regs)) == 3'd0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [1:0] exp_to_log(int exponent);
    return (exponent > 0) ? 2'(exponent) : 2'd0;
  endfunction

  // --------------------------------------------------------------------------
  // Descriptor of a loaded instruction
  // --------------------------------------------------------------------------

  crack_desc_t load_desc;

  always_comb begin
    uop_t    u;
    vgroup_e group;
    int      lmul;
    int      sew;
    int      width;
    int      dst_exp;
    int      src0_exp;
    int      src1_exp;
    int      fields;
    int      whole_regs;
    logic    illegal;
    logic    v0_data;
    logic    mask_dst;
    logic    whole;

    u                   = load_uop_i;
    group               = load_group_i;
    lmul                = lmul_exp(load_vtype_i.vlmul);
    sew                 = int'(load_vtype_i.vsew);
    width               = eew_exp(u.vec.eew);
    dst_exp             = lmul;
    src0_exp            = lmul;
    src1_exp            = lmul;
    fields              = 1;
    whole               = 1'b0;
    whole_regs          = 1;
    mask_dst            = 1'b0;
    illegal             = load_vtype_i.vill;
    v0_data             = v0_is_data(u);

    load_desc           = '0;
    load_desc.shape     = SH_GRID;
    load_desc.group     = group;
    load_desc.base      = u;
    load_desc.store     = (u.cls == CLS_VMEM) && u.op[7];
    load_desc.merge_eew = load_vtype_i.vsew[1:0];
    load_desc.layout    = LAYOUT_ELEMENT;

    unique case (group)
      VG_MACC: begin
        load_desc.accumulate = 1'b1;
      end
      VG_WIDEN: begin
        dst_exp             = lmul + 1;
        load_desc.merge_eew = 2'(sew + 1);
      end
      VG_WIDEN_W: begin
        dst_exp             = lmul + 1;
        src1_exp            = lmul + 1;
        load_desc.merge_eew = 2'(sew + 1);
      end
      VG_WMACC: begin
        dst_exp              = lmul + 1;
        load_desc.accumulate = 1'b1;
        load_desc.merge_eew  = 2'(sew + 1);
      end
      VG_NARROW: begin
        src1_exp = lmul + 1;
      end
      VG_EXT: begin
        src1_exp = lmul - (4 - int'(u.imm[2:1]));
        if (sew < 4 - int'(u.imm[2:1])) begin
          illegal = 1'b1;
        end
      end
      VG_CMP: begin
        dst_exp  = 0;
        mask_dst = 1'b1;
      end
      VG_RED, VG_WRED: begin
        load_desc.shape  = SH_RED;
        dst_exp          = 0;
        src0_exp         = 0;
        load_desc.layout = LAYOUT_SCALAR;
        if (group == VG_WRED) begin
          load_desc.merge_eew = 2'(sew + 1);
        end
      end
      VG_MASK_LOGIC, VG_MSET: begin
        dst_exp  = 0;
        src0_exp = 0;
        src1_exp = 0;
        mask_dst = 1'b1;
      end
      VG_SCALAR_OUT, VG_SCALAR_IN: begin
        dst_exp  = 0;
        src0_exp = 0;
        src1_exp = 0;
      end
      VG_IOTA: begin
        src0_exp = 0;
        src1_exp = 0;
      end
      VG_GATHER: begin
        load_desc.shape = SH_PERM;
      end
      VG_GATHER16: begin
        load_desc.shape = SH_PERM;
        src0_exp        = 1 - sew + lmul;
      end
      VG_SLIDEUP, VG_SLIDEDOWN, VG_SLIDE1UP, VG_SLIDE1DOWN, VG_COMPRESS: begin
        load_desc.shape = SH_PERM;
        src0_exp        = 0;
      end
      VG_WHOLE_MOVE: begin
        whole      = 1'b1;
        whole_regs = int'(u.imm[2:0]) + 1;
      end
      VG_MEM_UNIT, VG_MEM_STRIDED: begin
        dst_exp             = width - sew + lmul;
        src0_exp            = 0;
        src1_exp            = 0;
        fields              = int'(u.vec.nf) + 1;
        load_desc.merge_eew = 2'(width);
      end
      VG_MEM_INDEXED: begin
        src0_exp = 0;
        src1_exp = width - sew + lmul;
        fields   = int'(u.vec.nf) + 1;
      end
      VG_MEM_WHOLE: begin
        whole      = 1'b1;
        whole_regs = int'(u.vec.nf) + 1;
      end
      VG_MEM_MASK: begin
        dst_exp  = 0;
        src0_exp = 0;
        src1_exp = 0;
        mask_dst = 1'b1;
      end
      default: begin
      end
    endcase

    // Whole-register forms ignore the vtype
    if (whole) begin
      illegal = !((whole_regs == 1) || (whole_regs == 2) || (whole_regs == 4) || (whole_regs == 8));
      dst_exp = (whole_regs >= 8) ? 3 : (whole_regs >= 4) ? 2 : (whole_regs >= 2) ? 1 : 0;
      src0_exp = 0;
      src1_exp = (group == VG_WHOLE_MOVE) ? dst_exp : 0;
    end

    if ((dst_exp > 3) || (dst_exp < -3) || (src0_exp > 3) || (src0_exp < -3) ||
        (src1_exp > 3) || (src1_exp < -3)) begin
      illegal = 1'b1;
    end

    load_desc.lmul_log  = exp_to_log(lmul);
    load_desc.dst_log   = exp_to_log(dst_exp);
    load_desc.src0_log  = exp_to_log(src0_exp);
    load_desc.src1_log  = exp_to_log(src1_exp);
    load_desc.fields_m1 = 3'(fields - 1);
    if (load_desc.shape == SH_RED) begin
      load_desc.part_log = load_desc.src1_log;
      load_desc.lmul_log = load_desc.src1_log;
    end else if (load_desc.shape == SH_PERM) begin
      load_desc.part_log = (load_desc.src0_log > load_desc.lmul_log) ?
                           load_desc.src0_log : load_desc.lmul_log;
    end else begin
      load_desc.part_log = load_desc.dst_log;
      if (load_desc.src0_log > load_desc.part_log) begin
        load_desc.part_log = load_desc.src0_log;
      end
      if (load_desc.src1_log > load_desc.part_log) begin
        load_desc.part_log = load_desc.src1_log;
      end
    end


    // Old destination and four-source split
    if (whole || load_desc.store || (group == VG_SCALAR_OUT)) begin
      load_desc.need_old = 1'b0;
    end else if (load_desc.shape == SH_RED) begin
      load_desc.need_old = !load_vtype_i.vta;
    end else begin
      load_desc.need_old = (!u.vec.vm && !load_vtype_i.vma && !v0_data) ||
                           (!mask_dst && !load_vtype_i.vta);
    end
    if (mask_dst) begin
      load_desc.layout = LAYOUT_MASK;
    end
    load_desc.split_ok = !load_desc.store && !u.vec.vm && (u.src[0].rclass != RC_NONE) &&
                         (u.src[1].rclass != RC_NONE);

    // Masked floating-point multiply-adds zero their inactive operands first
    load_desc.source_eew = load_vtype_i.vsew[1:0];
    if (load_desc.accumulate && !u.vec.vm && (u.op[7:6] == 2'b01)) begin
      load_desc.zero_split = 1'b1;
      load_desc.split_ok   = 1'b0;
    end
    load_desc.merge_vm = v0_data || (load_desc.shape == SH_RED);

    // An illegal crack is one fault uop, which replaces the fields of the
    // first step on the way out
    if (load_rom_i) begin
      load_desc.shape = SH_ROM;
    end else begin
      load_desc.illegal = illegal;
    end
  end

  // --------------------------------------------------------------------------
  // Engine state
  // --------------------------------------------------------------------------

  crack_desc_t  desc_q;
  logic         desc_load;
  crack_state_t state_q;
  crack_state_t state_d;
  logic         busy_q;
  logic         busy_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      state_q <= '0;
      desc_q  <= '0;
    end else begin
      busy_q  <= busy_d;
      state_q <= state_d;
      if (desc_load) begin
        desc_q <= load_desc;
      end
    end
  end

  // --------------------------------------------------------------------------
  // ROM
  // --------------------------------------------------------------------------

  logic [2:0] rom_index[SeqWidth];
  rom_uop_t rom_uop[SeqWidth];
  logic [2:0] rom_count;

  for (genvar slot = 0; slot < SeqWidth; slot++) begin : g_rom_index
    assign rom_index[slot] = 3'(state_q.pos) + 3'(slot);
  end

  flu_seq_rom #(
      .ReadPorts(SeqWidth)
  ) u_rom_run (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op_i   (desc_q.base.op),
      .index_i(rom_index),
      .count_o(rom_count),
      .uop_o  (rom_uop)
  );

  // --------------------------------------------------------------------------
  // Segment and alignment checks
  // --------------------------------------------------------------------------

  // These checks need only the registered register numbers and group sizes,
  // so they are made after the load, beside the sequence length
  logic fault;

  always_comb begin
    logic [3:0] fields;
    logic [4:0] data_base;
    logic [5:0] data_end;
    logic       misfit;

    fields = 4'(desc_q.fields_m1) + 4'd1;
    data_base = desc_q.store ? desc_q.base.src[2].idx[4:0] : desc_q.base.dst.idx[4:0];
    data_end = {1'b0, data_base} + (6'(fields) << desc_q.dst_log);
    misfit    = (fields > (4'd8 >> desc_q.dst_log)) ||
                ((desc_q.base.cls == CLS_VMEM) && (data_end > 6'd32));
    misfit = misfit || !aligned(desc_q.base.dst, desc_q.dst_log) || !aligned(
        desc_q.base.src[0], desc_q.src0_log) || !aligned(desc_q.base.src[1], desc_q.src1_log) ||
        (desc_q.store && !aligned(desc_q.base.src[2], desc_q.dst_log));
    fault = desc_q.illegal || ((desc_q.shape != SH_ROM) && misfit);
  end

  // --------------------------------------------------------------------------
  // Sequence length
  // --------------------------------------------------------------------------

  // The length is found from the registered descriptor in every cycle of the
  // sequence, which keeps it off the path from the decode slots to the
  // descriptor. Only narrow fields take part.
  logic [CountWidth-1:0] total;

  always_comb begin
    logic [CountWidth-1:0] parts;
    logic [CountWidth-1:0] lmul_regs;
    logic [CountWidth-1:0] regs_dst;
    logic [CountWidth-1:0] per_field;
    logic [CountWidth-1:0] grid;

    parts     = CountWidth'(1) << desc_q.part_log;
    lmul_regs = CountWidth'(1) << desc_q.lmul_log;
    regs_dst  = CountWidth'(1) << desc_q.dst_log;

    // Per field: one uop per part, a merge after each split part
    per_field = parts;
    if (desc_q.zero_split) begin
      per_field = (parts << 2) + parts;
    end else if (desc_q.split_ok) begin
      if (desc_q.accumulate || desc_q.need_old) begin
        per_field = parts << 1;
      end else begin
        per_field = (parts << 1) - regs_dst;
      end
    end
    grid = per_field;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      if (desc_q.fields_m1[bit_index]) begin
        grid = grid + (per_field << bit_index);
      end
    end

    unique case (desc_q.shape)
      SH_ROM:  total = CountWidth'(rom_count);
      SH_RED: begin
        total = lmul_regs + CountWidth'(!desc_q.base.vec.vm && desc_q.need_old);
      end
      SH_PERM: begin
        unique case (desc_q.group)
          VG_GATHER, VG_GATHER16:     total = (parts << desc_q.lmul_log) + parts;
          VG_SLIDE1UP, VG_SLIDE1DOWN: total = (lmul_regs << 1) - CountWidth'(1) + parts;
          default:                    total = CountWidth'(Triangle[desc_q.lmul_log]) + parts;
        endcase
      end
      default: total = grid;
    endcase
    if (fault) begin
      total = CountWidth'(1);
    end
  end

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

  function automatic step_t step(crack_desc_t d, logic illegal, logic [CountWidth-1:0] count,
                                 crack_state_t s, rom_uop_t rom);
    step_t              result;
    uop_t               u;
    crack_state_t       n;
    logic         [1:0] shift_dst;
    logic         [1:0] shift_src0;
    logic         [1:0] shift_src1;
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
    shift_src0  = d.part_log - d.src0_log;
    shift_src1  = d.part_log - d.src1_log;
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
        src0       = reg_offset(u.src[0], 4'(s.part >> shift_src0));
        src1       = reg_offset(u.src[1], 4'(s.part >> shift_src1));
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
              u.imm    = zero_imm(s.part >> shift_src0, d.source_eew);
            end
            3'd1: begin
              u.dst    = temp_reg(3'd1);
              u.src[0] = src1;
              u.imm    = zero_imm(s.part >> shift_src1, d.source_eew);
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
        src0    = reg_offset(u.src[0], 4'(s.part >> shift_src0));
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

    if (illegal) begin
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

  // --------------------------------------------------------------------------
  // Four steps per cycle
  // --------------------------------------------------------------------------

  step_t        steps      [SeqWidth];
  crack_state_t state_next;

  always_comb begin
    crack_state_t state;
    state = state_q;
    for (int slot = 0; slot < SeqWidth; slot++) begin
      steps[slot] = step(desc_q, fault, total, state, rom_uop[slot]);
      state       = steps[slot].next;
    end
    state_next = state;
  end

  for (genvar slot = 0; slot < SeqWidth; slot++) begin : g_step
    assign out_uop_o[slot]   = steps[slot].uop;
    assign out_valid_o[slot] = busy_q && ((state_q.pos + CountWidth'(slot)) < total);
  end

  // The descriptor is written whenever the engine can take a new one, not
  // only on a load, because the load decision comes late in the cycle. A
  // descriptor written without a load is never used.
  assign desc_load = !busy_q || done_o;

  assign busy_o = busy_q;
  assign first_o = busy_q && (state_q.pos == '0);
  assign done_o = busy_q && advance_i && ((state_q.pos + CountWidth'(SeqWidth)) >= total);

  always_comb begin
    busy_d  = busy_q;
    state_d = state_q;
    if (flush_i) begin
      busy_d = 1'b0;
    end else if (load_i) begin
      busy_d  = 1'b1;
      state_d = '0;
    end else if (busy_q && advance_i) begin
      state_d = state_next;
      if (done_o) begin
        busy_d = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(LoadWhenIdle_A, load_i |-> (!busy_q || done_o))
  `FLU_ASSERT(OutValidContiguous_A, ((out_valid_o + SeqWidth'(1)) & out_valid_o) == '0)
  `FLU_ASSERT(TotalNonZero_A, busy_q |-> (total != '0))
  `FLU_ASSERT(FirstHasOutput_A, first_o |-> out_valid_o[0])

endmodule
