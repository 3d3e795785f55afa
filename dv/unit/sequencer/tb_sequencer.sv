// ============================================================================
// tb_sequencer.sv
// Sequencer testbench with crack model and back-end model
// ============================================================================

module tb_sequencer;

  import flu_pkg::*;
  import flu_seq_pkg::crack_class_t;
  import seq_model_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int Instructions = 4000;
  localparam int VsetTags = 1 << VsetTagWidth;
  localparam int Watchdog = 200000;
  localparam int StallCycles = 40;
  localparam int PerfScalars = 1200;
  localparam int PerfVectors = 300;
  localparam int TrapRounds = 3;
  localparam int TrapVsetvls = 4;
  localparam int TrapCycles = 2000;
  localparam int SwitchAt = 3;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  logic      [ DecodeWidth-1:0] dec_valid;
  dec_uop_t                     dec              [ DecodeWidth];
  logic                         dec_ready;
  logic      [DeliverWidth-1:0] uq_valid;
  uq_uop_t                      uq               [DeliverWidth];
  logic      [DeliverWidth-1:0] uq_sp;
  logic                         uq_ready;
  logic                         flush_all;
  logic                         restore_valid;
  vstate_t                      restore_vstate;
  sp_delta_t                    restore_sp_delta;
  ftq_ptr_t                     restore_ftq;
  logic                         restore_switch;
  logic                         return_valid;
  vset_tag_t                    return_tag;
  vtype_t                       return_vtype;
  logic                         retire_valid;
  ftq_ptr_t                     retire_ftq;
  vstate_t                      uc_vstate;
  logic                         uc_use_valid;
  vset_tag_t                    uc_use_tag;
  ftq_ptr_t                     uc_use_ftq;
  logic                         ckpt_valid;
  ftq_ptr_t                     ckpt_ftq;
  vstate_t                      ckpt_vstate;
  sp_delta_t                    ckpt_sp_delta;
  logic      [             3:0] uops_rom;

  // The crack class comes with each uop from the decoders
  dec_uop_t                     dec_stim         [ DecodeWidth];
  crack_class_t                 stim_class       [ DecodeWidth];

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_class
    flu_seq_class u_class (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .uop_i  (dec_stim[slot].uop),
        .rom_i  (dec_stim[slot].rom),
        .class_o(stim_class[slot])
    );

    always_comb begin
      dec[slot]       = dec_stim[slot];
      dec[slot].crack = stim_class[slot];
    end
  end

`ifdef SEQ_NO_OUTPUT_STAGE
  localparam bit OutputStage = 1'b0;
`else
  localparam bit OutputStage = 1'b1;
`endif

  flu_sequencer #(
      .OutputStage(OutputStage)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dec_valid_i         (dec_valid),
      .dec_i               (dec),
      .dec_ready_o         (dec_ready),
      .uq_valid_o          (uq_valid),
      .uq_o                (uq),
      .uq_sp_o             (uq_sp),
      .uq_ready_i          (uq_ready),
      .flush_all_i         (flush_all),
      .restore_valid_i     (restore_valid),
      .restore_vstate_i    (restore_vstate),
      .restore_sp_delta_i  (restore_sp_delta),
      .restore_ftq_i       (restore_ftq),
      .restore_switch_i    (restore_switch),
      .vtype_return_valid_i(return_valid),
      .vtype_return_tag_i  (return_tag),
      .vtype_return_i      (return_vtype),
      .retire_valid_i      (retire_valid),
      .retire_ftq_i        (retire_ftq),
      .uc_vstate_i         (uc_vstate),
      .uc_use_valid_i      (uc_use_valid),
      .uc_use_tag_i        (uc_use_tag),
      .uc_use_ftq_i        (uc_use_ftq),
      .seq_ckpt_valid_o    (ckpt_valid),
      .seq_ckpt_ftq_o      (ckpt_ftq),
      .seq_ckpt_vstate_o   (ckpt_vstate),
      .seq_ckpt_sp_delta_o (ckpt_sp_delta),
      .uops_rom_o          (uops_rom)
  );

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------

  typedef struct {
    dec_uop_t d;
    vtype_t   ret;
  } inst_t;

  inst_t    stream             [            $];
  ftq_ptr_t next_ftq;
  int       entry_length;
  bit       reset_done;
  bit       perf_mode;
  bit       trap_mode;
  int       segment_cracks;
  int       long_cracks;
  int       masked_macc_cracks;
  int       group_seen         [model_group_e];
  int       main_size;
  int       done_cycle         [           ];

  // Expected uops of every instruction, flattened
  uop_t     flat               [            $];
  int       first_of           [            $];
  int       count_of           [            $];
  vtype_t   after              [            $];
  int       setter             [            $];

  function automatic reg_t int_reg();
    reg_t r;
    int   number;
    number   = $urandom_range(0, 31);
    r.rclass = (number == 0) ? RC_NONE : RC_INT;
    r.idx    = (number == 0) ? '0 : RegIdxWidth'(number);
    return r;
  endfunction

  function automatic reg_t fp_reg();
    reg_t r;
    r.rclass = RC_FP;
    r.idx    = RegIdxWidth'($urandom_range(0, 31));
    return r;
  endfunction

  function automatic reg_t vec_reg();
    int align;
    align = 1 << $urandom_range(0, 3);
    if ($urandom_range(0, 9) < 7) begin
      align = 8;
    end
    return vreg(($urandom_range(0, 31) / align) * align);
  endfunction

  function automatic dec_uop_t base_inst();
    dec_uop_t d;
    d               = '0;
    d.uop.offset    = offset_t'($urandom_range(0, Parcels) - 1);
    d.uop.len32     = 1'b1;
    d.uop.crack_cnt = 5'd1;
    d.uop.last      = 1'b1;
    d.ftq           = next_ftq;
    // A 32-byte window holds at most eight 32-bit instructions
    d.entry_end     = ($urandom_range(0, 4) == 0) || (entry_length == 7);
    return d;
  endfunction

  // A carried instruction opens the next entry, and the instruction before
  // it ends its own entry without entry_end, as the aligner steers them
  function automatic void add(dec_uop_t d, vtype_t ret);
    inst_t item;
    if ((d.uop.offset == offset_t'(-1)) && (entry_length != 0)) begin
      next_ftq     = ftq_inc(next_ftq, 1);
      entry_length = 0;
      d.ftq        = next_ftq;
    end
    item.d   = d;
    item.ret = ret;
    stream.push_back(item);
    entry_length++;
    if (d.entry_end) begin
      next_ftq     = ftq_inc(next_ftq, 1);
      entry_length = 0;
    end
  endfunction

  function automatic vtype_t random_vtype();
    vtype_t v;
    v       = '0;
    v.vlmul = 3'($urandom_range(0, 7));
    if (v.vlmul == 3'b100) v.vlmul = 3'b000;
    v.vsew = 3'($urandom_range(0, 3));
    v.vta  = 1'($urandom_range(0, 1));
    v.vma  = 1'($urandom_range(0, 1));
    if ((lmul_of(v) < 0) && (int'(v.vsew) > 3 + lmul_of(v))) v.vsew = '0;
    if ($urandom_range(0, 19) == 0) begin
      v      = '0;
      v.vill = 1'b1;
    end
    return v;
  endfunction

  // SEW 8 at LMUL 1, under which the unmasked vadd.vv of the directed cases
  // is legal, so that those cases meet no fault uop
  function automatic vtype_t legal_vtype();
    return '0;
  endfunction

  // One in four is a conditional branch, the uop that a mispredict names
  function automatic void add_scalar();
    dec_uop_t d;
    d            = base_inst();
    d.uop.cls    = CLS_ALU;
    d.uop.op     = OpWidth'($urandom_range(0, 19));
    d.uop.dst    = int_reg();
    d.uop.src[0] = int_reg();
    d.uop.src[1] = ($urandom_range(0, 1) == 0) ? int_reg() : '0;
    d.uop.imm    = $urandom();
    if ($urandom_range(0, 3) == 0) begin
      d.uop.cls = CLS_BRANCH;
      d.uop.op  = OpWidth'($urandom_range(0, 5));
      d.uop.dst = '0;
      d.uop.cf  = CF_BRANCH;
    end
    add(d, '0);
  endfunction

  function automatic void add_vset(int kind);
    dec_uop_t d;
    logic [10:0] zimm;
    d = base_inst();
    d.uop.cls = CLS_VSET;
    d.vset = 1'b1;
    d.uop.dst = int_reg();
    zimm = {
      3'b000,
      1'($urandom_range(0, 1)),
      1'($urandom_range(0, 1)),
      3'($urandom_range(0, 3)),
      3'($urandom_range(0, 7))
    };
    if ($urandom_range(0, 15) == 0) zimm[5:3] = 3'($urandom_range(4, 7));
    if ($urandom_range(0, 15) == 0) zimm[10:8] = 3'($urandom_range(1, 7));
    unique case (kind)
      0: begin
        d.uop.op     = OP_VSETVLI;
        d.uop.src[0] = int_reg();
        d.uop.imm    = {21'b0, zimm};
      end
      1: begin
        d.uop.op  = OP_VSETIVLI;
        d.uop.imm = {17'b0, 5'($urandom_range(0, 31)), zimm[9:0]};
      end
      default: begin
        d.uop.op     = OP_VSETVL;
        d.uop.src[0] = int_reg();
        d.uop.src[1] = int_reg();
      end
    endcase
    add(d, random_vtype());
  endfunction

  function automatic void add_rom(logic [OpWidth-1:0] op);
    dec_uop_t d;
    d         = base_inst();
    d.uop.cls = CLS_SYSTEM;
    d.uop.op  = op;
    d.rom     = 1'b1;
    if (op <= OP_CSRRCI) begin
      d.uop.dst    = int_reg();
      d.uop.src[0] = (op < OP_CSRRWI) ? int_reg() : '0;
      d.uop.imm    = {15'b0, 5'($urandom()), 12'($urandom())};
    end else if (op == OP_SFENCE_VMA) begin
      d.uop.src[0] = int_reg();
      d.uop.src[1] = int_reg();
    end
    add(d, '0);
  endfunction

  // Arithmetic encodings with the operand rules of the decoders
  function automatic void add_valu(int cat, int f6, int field, int vm);
    dec_uop_t d;
    reg_t     vd;
    bit       unary;
    d = base_inst();
    d.vec_crack = 1'b1;
    d.uop.cls = CLS_VALU;
    d.uop.op = {1'b0, 3'(cat), 6'(f6)};
    d.uop.imm = 32'(field);
    d.uop.vec.vm = (vm < 0) ? 1'($urandom_range(0, 1)) : 1'(vm);
    vd = vec_reg();
    unary = ((cat == 2) && in_list(f6, '{'o20, 'o22, 'o24})) ||
        ((cat == 1) && in_list(f6, '{'o20, 'o22, 'o23}));
    d.uop.dst = vd;
    d.uop.src[2] = vd;
    unique case (cat)
      0, 1, 2: d.uop.src[0] = unary ? '0 : vec_reg();
      3:       d.uop.src[0] = '0;
      5:       d.uop.src[0] = fp_reg();
      default: d.uop.src[0] = int_reg();
    endcase
    d.uop.src[1] = vec_reg();
    if (((f6 == 'o27) && d.uop.vec.vm && (cat != 2)) || (in_list(
            cat, '{5, 6}
        ) && (f6 == 'o20)) || ((cat == 2) && (f6 == 'o24) && (field == 17))) begin
      d.uop.src[1] = '0;
    end
    if ((cat == 2) && (f6 == 'o20)) begin
      d.uop.dst    = int_reg();
      d.uop.src[2] = '0;
    end
    if ((cat == 1) && (f6 == 'o20)) begin
      d.uop.dst    = fp_reg();
      d.uop.src[2] = '0;
    end
    add(d, '0);
  endfunction

  function automatic void add_vmem(int mop, bit store, int umop, int nf, int vm);
    dec_uop_t d;
    logic [2:0] widths[4] = '{3'b000, 3'b101, 3'b110, 3'b111};
    d             = base_inst();
    d.vec_crack   = 1'b1;
    d.uop.cls     = CLS_VMEM;
    d.uop.op      = {2'b00, store, 2'(mop), (mop == 0) ? 5'(umop) : 5'b0};
    d.uop.vec.vm  = (vm < 0) ? 1'($urandom_range(0, 1)) : 1'(vm);
    d.uop.vec.nf  = 3'(nf);
    d.uop.vec.eew = (umop == 'b01011) ? 3'b000 : widths[$urandom_range(0, 3)];
    d.uop.src[0]  = int_reg();
    if (mop == 2) d.uop.src[1] = int_reg();
    if ((mop == 1) || (mop == 3)) d.uop.src[1] = vec_reg();
    if (store) begin
      d.uop.src[2] = vec_reg();
    end else begin
      d.uop.dst    = vec_reg();
      d.uop.src[2] = d.uop.dst;
    end
    add(d, '0);
  endfunction

  function automatic void add_vector();
    int pick;
    int nf;
    pick = $urandom_range(0, 52);
    nf   = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 7) : 0;
    unique case (pick)
      0: add_valu(0, 'o00, $urandom_range(0, 31), -1);
      1: add_valu(4, 'o00, $urandom_range(0, 31), -1);
      2: add_valu(3, 'o00, $urandom_range(0, 31), -1);
      3: add_valu(1, 'o00, $urandom_range(0, 31), -1);
      4: add_valu(5, 'o00, $urandom_range(0, 31), -1);
      5: add_valu(0, 'o20, $urandom_range(0, 31), 0);
      6: add_valu(0, 'o27, $urandom_range(0, 31), 0);
      7: add_valu(4, 'o27, $urandom_range(0, 31), 1);
      8: add_valu(2, 'o55, $urandom_range(0, 31), -1);
      9: add_valu(1, 'o54, $urandom_range(0, 31), -1);
      10: add_valu(5, 'o54, $urandom_range(0, 31), -1);
      11: add_valu(2, 'o60, $urandom_range(0, 31), -1);
      12: add_valu(6, 'o73, $urandom_range(0, 31), -1);
      13: add_valu(1, 'o60, $urandom_range(0, 31), -1);
      14: add_valu(1, 'o22, $urandom_range(8, 15), -1);
      15: add_valu(2, 'o65, $urandom_range(0, 31), -1);
      16: add_valu(2, 'o75, $urandom_range(0, 31), -1);
      17: add_valu(1, 'o74, $urandom_range(0, 31), -1);
      18: add_valu(0, 'o54, $urandom_range(0, 31), -1);
      19: add_valu(3, 'o56, $urandom_range(0, 31), -1);
      20: add_valu(1, 'o22, $urandom_range(16, 23), -1);
      21: add_valu(2, 'o22, $urandom_range(2, 7), -1);
      22: add_valu(0, 'o30, $urandom_range(0, 31), -1);
      23: add_valu(4, 'o33, $urandom_range(0, 31), -1);
      24: add_valu(1, 'o30, $urandom_range(0, 31), -1);
      25: add_valu(0, 'o21, $urandom_range(0, 31), -1);
      26: add_valu(2, 'o00, $urandom_range(0, 31), -1);
      27: add_valu(1, 'o01, $urandom_range(0, 31), -1);
      28: add_valu(0, 'o60, $urandom_range(0, 31), -1);
      29: add_valu(1, 'o61, $urandom_range(0, 31), -1);
      30: add_valu(2, 'o31, $urandom_range(0, 31), 1);
      31: add_valu(2, 'o20, ($urandom_range(0, 1) == 0) ? 16 : 17, -1);
      32: add_valu(1, 'o20, 0, 1);
      33: add_valu(6, 'o20, $urandom_range(0, 31), 1);
      34: add_valu(5, 'o20, $urandom_range(0, 31), 1);
      35: add_valu(2, 'o24, $urandom_range(1, 3), -1);
      36: add_valu(2, 'o24, $urandom_range(16, 17), -1);
      37: add_valu(0, 'o14, $urandom_range(0, 31), -1);
      38: add_valu(4, 'o14, $urandom_range(0, 31), -1);
      39: add_valu(3, 'o14, $urandom_range(0, 31), -1);
      40: add_valu(0, 'o16, $urandom_range(0, 31), -1);
      41: add_valu(4, 'o16, $urandom_range(0, 31), -1);
      42: add_valu(3, 'o17, $urandom_range(0, 31), -1);
      43: add_valu(6, 'o16, $urandom_range(0, 31), -1);
      44: add_valu(5, 'o17, $urandom_range(0, 31), -1);
      45: add_valu(2, 'o27, $urandom_range(0, 31), 1);
      46: add_valu(3, 'o47, ($urandom_range(0, 7) == 0) ? 2 : (1 << $urandom_range(0, 3)) - 1, 1);
      47: add_vmem(0, 1'($urandom_range(0, 1)), 0, nf, -1);
      48: add_vmem(0, 1'b0, 'b10000, nf, -1);
      49: add_vmem(2, 1'($urandom_range(0, 1)), 0, nf, -1);
      50: add_vmem(($urandom_range(0, 1) == 0) ? 1 : 3, 1'($urandom_range(0, 1)), 0, nf, -1);
      51:
      add_vmem(0, 1'($urandom_range(0, 1)), 'b01000, ($urandom_range(0, 7
               ) == 0) ? 2 : (1 << $urandom_range(0, 3)) - 1, 1);
      default: add_vmem(0, 1'($urandom_range(0, 1)), 'b01011, 0, 1);
    endcase
  endfunction

  function automatic void build_program();
    logic [OpWidth-1:0] rom_ops[13] = '{
        OP_CSRRW,
        OP_CSRRS,
        OP_CSRRC,
        OP_CSRRWI,
        OP_CSRRSI,
        OP_CSRRCI,
        OP_ECALL,
        OP_EBREAK,
        OP_MRET,
        OP_SRET,
        OP_WFI,
        OP_FENCE_I,
        OP_SFENCE_VMA
    };
    int pick;
    vtype_t vt;

    next_ftq     = '0;
    entry_length = 0;

    // Every ROM sequence
    foreach (rom_ops[index]) begin
      add_scalar();
      add_rom(rom_ops[index]);
    end

    // vsetvl, scalars that may be restored to, then a vector instruction
    for (int round = 0; round < 12; round++) begin
      add_vset(2);
      repeat ($urandom_range(2, 5)) add_scalar();
      add_vector();
    end

    while (stream.size() < Instructions) begin
      pick = $urandom_range(0, 99);
      if (pick < 35) begin
        add_scalar();
      end else if (pick < 43) begin
        add_vset($urandom_range(0, 1));
      end else if (pick < 47) begin
        add_vset(2);
        repeat ($urandom_range(0, 3)) add_scalar();
      end else if (pick < 52) begin
        add_rom(rom_ops[$urandom_range(0, 12)]);
      end else begin
        add_vector();
      end
    end

    compute_expected();
  endfunction

  function automatic void compute_expected();
    int     pick;
    vtype_t vt;
    flat.delete();
    first_of.delete();
    count_of.delete();
    after.delete();
    setter.delete();
    vt      = '0;
    vt.vill = 1'b1;
    pick    = -1;
    foreach (stream[index]) begin
      uop_t list[$];
      dec_uop_t d;
      d = stream[index].d;
      if (d.uop.cls == CLS_VSET) begin
        vt   = (d.uop.op == OP_VSETVL) ? stream[index].ret : vtype_of_zimm(d.uop);
        pick = index;
      end
      if (d.rom || (d.uop.cls == CLS_VALU) || (d.uop.cls == CLS_VMEM)) begin
        crack(d.uop, d.rom, vt, list);
      end else begin
        list.push_back(d.uop);
      end
      first_of.push_back(flat.size());
      count_of.push_back(list.size());
      foreach (list[item]) flat.push_back(list[item]);
      after.push_back(vt);
      setter.push_back(pick);
    end
  endfunction

  // Full entries of scalars, then unmasked vadd.vv at LMUL 1 and 4
  function automatic void build_perf_program();
    dec_uop_t d;
    stream.delete();
    next_ftq     = '0;
    entry_length = 0;
    for (int index = 0; index < PerfScalars + 2 * PerfVectors + 2; index++) begin
      d           = base_inst();
      d.entry_end = (entry_length == 7);
      if (d.uop.offset < 0) d.uop.offset = '0;
      if ((index == 0) || (index == PerfScalars + 1 + PerfVectors)) begin
        d.uop.cls    = CLS_VSET;
        d.vset       = 1'b1;
        d.uop.op     = OP_VSETVLI;
        d.uop.dst    = int_reg();
        d.uop.src[0] = int_reg();
        d.uop.imm    = (index == 0) ? 32'h0D0 : 32'h0D2;
      end else if (index <= PerfScalars) begin
        d.uop.cls    = CLS_ALU;
        d.uop.dst    = int_reg();
        d.uop.src[0] = int_reg();
      end else begin
        d.vec_crack  = 1'b1;
        d.uop.cls    = CLS_VALU;
        d.uop.vec.vm = 1'b1;
        d.uop.dst    = vreg(4 * $urandom_range(0, 7));
        d.uop.src[0] = vreg(4 * $urandom_range(0, 7));
        d.uop.src[1] = vreg(4 * $urandom_range(0, 7));
        d.uop.src[2] = d.uop.dst;
      end
      add(d, '0);
    end
    compute_expected();
  endfunction

  // Every masked floating-point multiply-add, .vv and .vf, at LMUL 1 and 8
  // and SEW 16 and 32, with the counts of the count table
  function automatic void build_fma_program();
    int forms[12] = '{'o50, 'o51, 'o52, 'o53, 'o54, 'o55, 'o56, 'o57, 'o74, 'o75, 'o76, 'o77};
    dec_uop_t d;
    stream.delete();
    fma_want.delete();
    next_ftq     = '0;
    entry_length = 0;
    foreach (forms[form]) begin
      for (int cat = 1; cat <= 5; cat += 4) begin
        for (int lmul = 0; lmul <= 3; lmul += 3) begin
          for (int sew = 1; sew <= 2; sew++) begin
            d            = base_inst();
            d.uop.cls    = CLS_VSET;
            d.vset       = 1'b1;
            d.uop.op     = OP_VSETIVLI;
            d.uop.imm    = {22'b0, 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)),
                            3'(sew), 3'(lmul)};
            add(d, '0);
            fma_want.push_back(-1);
            d              = base_inst();
            d.vec_crack    = 1'b1;
            d.uop.cls      = CLS_VALU;
            d.uop.op       = {1'b0, 3'(cat), 6'(forms[form])};
            d.uop.rm       = 3'($urandom_range(0, 4));
            d.uop.imm      = 32'($urandom_range(0, 31));
            d.uop.vec.vm   = 1'b0;
            d.uop.dst      = vreg(8);
            d.uop.src[0]   = (cat == 1) ? vreg(16) : fp_reg();
            d.uop.src[1]   = vreg(24);
            d.uop.src[2]   = vreg(8);
            add(d, '0);
            if (forms[form] < 'o70) begin
              fma_want.push_back((lmul == 0) ? 5 : 40);
            end else begin
              fma_want.push_back((lmul == 0) ? 10 : 1);
            end
          end
        end
      end
    end
    compute_expected();
    foreach (stream[index]) begin
      if ((fma_want[index] >= 0) && (count_of[index] != fma_want[index])) begin
        fail($sformatf("model count of %s at %0d: %0d, table %0d", (stream[index].d.uop.op[8:6] == 1) ?
                       "vv" : "vf", index, count_of[index], fma_want[index]));
      end
    end
  endfunction

  // Rounds of vsetvls and a scalar, every round in one FTQ entry, as the
  // path refetched after each trap-and-redirect into that entry
  function automatic void build_trap_program(bit with_vector);
    stream.delete();
    next_ftq     = ftq_ptr_t'(5);
    entry_length = 0;
    for (int round = 0; round < TrapRounds; round++) begin
      if (with_vector && (round > 0)) add_valu(0, 'o00, 1, 1);
      repeat (TrapVsetvls) add_vset(2);
      add_scalar();
    end
    foreach (stream[index]) begin
      stream[index].d.ftq       = ftq_ptr_t'(5);
      stream[index].d.entry_end = (index == stream.size() - 1);
      stream[index].ret         = legal_vtype();
      if ((index != 0) && (stream[index].d.uop.offset < 0)) stream[index].d.uop.offset = '0;
    end
    compute_expected();
  endfunction

  // A vsetvl and a vsetvli in one entry, and after an entry that the uop
  // cache delivers, two scalars, a vsetvl and a vector instruction
  function automatic void build_switch_program();
    stream.delete();
    next_ftq     = ftq_ptr_t'(9);
    entry_length = 0;
    add_vset(2);
    add_vset(0);
    add_scalar();
    repeat (2) add_scalar();
    add_vset(2);
    add_valu(0, 'o00, 1, 1);
    add_scalar();
    foreach (stream[index]) begin
      stream[index].d.ftq       = (index < SwitchAt) ? ftq_ptr_t'(9) : ftq_ptr_t'(11);
      stream[index].d.entry_end = (index == SwitchAt - 1) || (index == stream.size() - 1);
      stream[index].ret         = legal_vtype();
      if ((index != 0) && (index != SwitchAt) && (stream[index].d.uop.offset < 0)) begin
        stream[index].d.uop.offset = '0;
      end
    end
    compute_expected();
  endfunction

  // A vsetvl in entry 9, then scalars of entries 10 to 13 from the uop cache
  // under its unknown vtype, then a second vsetvl in entry 14
  localparam int UcFirstEntry = 10;
  localparam int UcLastEntry = 13;
  localparam int UcResume = 2;

  function automatic void build_uc_tag_program();
    stream.delete();
    next_ftq     = ftq_ptr_t'(9);
    entry_length = 0;
    add_vset(2);
    add_scalar();
    add_scalar();
    add_vset(2);
    add_scalar();
    foreach (stream[index]) begin
      stream[index].d.ftq       = (index < UcResume) ? ftq_ptr_t'(9) : ftq_ptr_t'(UcLastEntry + 1);
      stream[index].d.entry_end = (index == UcResume - 1) || (index == stream.size() - 1);
    end
    compute_expected();
  endfunction

  // --------------------------------------------------------------------------
  // Back-end state
  // --------------------------------------------------------------------------

  typedef struct {
    int        due;
    int        inst;
    vset_tag_t tag;
  } return_t;

  int        cycle;
  int        errors;
  int        expect_inst;
  int        expect_pos;
  int        fetch_inst;
  int        ckpt_inst;
  int        ckpt_force;
  int        group_size;
  bit        group_active;
  int        tag_of                    [];
  vstate_t   delivered_vstate          [];
  bit        returned                  [];
  return_t   returns                   [$       ];
  sp_delta_t sp_delta;
  ftq_ptr_t  retired;
  bit        retired_any;
  bit        tag_pending               [VsetTags];
  ftq_ptr_t  tag_last                  [VsetTags];
  bit        tag_control               [VsetTags];
  ftq_ptr_t  tag_control_last          [VsetTags];
  ftq_ptr_t  tag_first                 [VsetTags];
  int        last_progress;
  int        delivered_uops;
  int        restores;
  int        restores_unknown_returned;
  int        vector_insts;
  int        ckpts;
  int        fault_uops;
  int        merge_uops;
  bit        tag_returned              [VsetTags];
  int        traps;
  int        returns_at_trap;
  int        unknown_at_trap;
  int        round_end;
  int        fma_want                  [$       ];
  bit        fault_stop;
  int        fixed_group;
  int        fault_cycle;
  int        fault_delay;
  int        fault_flushes;
  int        sp_marks;
  int        sp_late_marks;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic bit names_sp(uop_t u);
    reg_t stack;
    stack = '{rclass: RC_INT, idx: RegIdxWidth'(2)};
    return (u.dst == stack) || (u.src[0] == stack) || (u.src[1] == stack) || (u.src[2] == stack);
  endfunction

  // The first uop of a ROM or vector instruction carries the mark when the
  // instruction names sp. For an instruction of more than one uop that is
  // exactly when one of its expected uops names sp.
  function automatic string sp_mark_error(int inst, logic mark);
    logic want;
    logic any_uop;
    want    = (stream[inst].d.rom || stream[inst].d.vec_crack) && names_sp(stream[inst].d.uop);
    any_uop = 1'b0;
    for (int pos = 0; pos < count_of[inst]; pos++) begin
      any_uop = any_uop || names_sp(flat[first_of[inst]+pos]);
    end
    if (mark != want) return $sformatf("stack mark %0d, expected %0d", mark, want);
    if ((count_of[inst] > 1) && (mark != any_uop)) begin
      return $sformatf("stack mark %0d where a uop names sp is %0d", mark, any_uop);
    end
    return "";
  endfunction

  function automatic bit is_vsetvl(int inst);
    return (stream[inst].d.uop.cls == CLS_VSET) && (stream[inst].d.uop.op == OP_VSETVL);
  endfunction

  // The vtype of a uop may be unknown while its vsetvl has not returned
  function automatic string vstate_error(vstate_t got, int inst);
    vtype_t want;
    int     source;
    if (inst < 0) begin
      want      = '0;
      want.vill = 1'b1;
      source    = -1;
    end else begin
      want   = after[inst];
      source = setter[inst];
    end
    if (got.unknown) begin
      if ((source < 0) || !is_vsetvl(source)) return "unknown vtype without a vsetvl";
      if ((tag_of[source] >= 0) && (got.tag != vset_tag_t'(tag_of[source]))) begin
        return $sformatf("tag %0d, expected %0d", got.tag, tag_of[source]);
      end
      return "";
    end
    if (got.vtype != want) return $sformatf("vtype %h, expected %h", got.vtype, want);
    return "";
  endfunction

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (!rst_n && (dec_ready !== 1'b0)) fail("decode ready in reset");
    if (rst_n) begin
      // Checkpoints
      if (ckpt_valid) begin
        int    inst;
        string problem;
        inst = ckpt_inst;
        while ((inst < stream.size()) && (inst != ckpt_force) && (inst != 0) &&
               !stream[inst-1].d.entry_end && (stream[inst].d.uop.offset != offset_t'(-1))) begin
          inst++;
        end
        ckpts++;
        if (inst >= stream.size()) begin
          fail("checkpoint past the stream");
        end else begin
          if (ckpt_ftq != stream[inst].d.ftq) begin
            fail($sformatf(
                 "checkpoint of inst %0d: ftq %h, expected %h", inst, ckpt_ftq, stream[inst].d.ftq
                 ));
          end
          problem = vstate_error(ckpt_vstate, inst - 1);
          if (problem != "") begin
            fail($sformatf("checkpoint of inst %0d: %s", inst, problem));
          end
          if (ckpt_sp_delta != sp_delta) begin
            fail("checkpoint stack delta");
          end
          ckpt_inst = inst + 1;
        end
      end

      // Delivered uops; the queue takes nothing in a flush cycle
      if (uq_ready && !flush_all) begin
        int rom_count;
        rom_count = 0;
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (uq_valid[slot]) begin
            uop_t  want;
            string problem;
            last_progress = cycle;
            delivered_uops++;
            if (fault_stop) fail("uop delivered after a fault uop");
            if (uq[slot].uop.cls == CLS_FAULT) begin
              fault_uops++;
              fault_stop  = 1'b1;
              fault_cycle = cycle;
              fault_delay = $urandom_range(1, 15);
            end
            if (uq[slot].uop.op == 10'h200 && uq[slot].uop.cls == CLS_VALU) merge_uops++;
            if (uq[slot].from_rom) rom_count++;
            if (expect_inst >= stream.size()) begin
              fail("uop past the end of the stream");
            end else begin
              want = flat[first_of[expect_inst]+expect_pos];
              if (uq[slot].uop !== want) begin
                fail($sformatf(
                     "inst %0d uop %0d: got %p\n expected %p",
                     expect_inst,
                     expect_pos,
                     uq[slot].uop,
                     want
                     ));
              end
              if (uq[slot].ftq != stream[expect_inst].d.ftq) fail("uop ftq");
              if (uq[slot].from_rom != stream[expect_inst].d.rom) fail("from_rom flag");
              if (uq[slot].sp_delta != sp_delta) fail("uop stack delta");
              if (expect_pos == 0) begin
                problem = sp_mark_error(expect_inst, uq_sp[slot]);
                if (problem != "") fail($sformatf("inst %0d: %s", expect_inst, problem));
                if (uq_sp[slot]) sp_marks++;
                if (uq_sp[slot] && (count_of[expect_inst] > 1) &&
                    !names_sp(flat[first_of[expect_inst]])) begin
                  sp_late_marks++;
                end
              end else if (uq_sp[slot]) begin
                fail($sformatf("inst %0d uop %0d: stack mark past the first uop", expect_inst,
                               expect_pos));
              end
              if (is_vsetvl(expect_inst)) begin
                if (!uq[slot].vstate.unknown) fail("vsetvl with a known vtype");
                // A tag is busy while a live uop carries it and its return
                // has not arrived, and while a live control transfer
                // carries it
                if ((tag_pending[uq[slot].vstate.tag] && !tag_returned[uq[slot].vstate.tag]) ||
                    tag_control[uq[slot].vstate.tag]) begin
                  fail($sformatf("tag %0d reused while live", uq[slot].vstate.tag));
                end
                tag_of[expect_inst] = int'(uq[slot].vstate.tag);
                tag_returned[uq[slot].vstate.tag] = 1'b0;
                tag_first[uq[slot].vstate.tag] = uq[slot].ftq;
                returned[expect_inst] = 1'b0;
                returns.push_back('{cycle + $urandom_range(1, 30), expect_inst, uq[slot].vstate.tag
                                  });
              end
              problem = vstate_error(uq[slot].vstate, expect_inst);
              if (problem != "") fail($sformatf("inst %0d: %s", expect_inst, problem));
              if (uq[slot].vstate.unknown) begin
                tag_pending[uq[slot].vstate.tag] = 1'b1;
                tag_last[uq[slot].vstate.tag]    = uq[slot].ftq;
                if (uq[slot].uop.cf != CF_NONE) begin
                  tag_control[uq[slot].vstate.tag]      = 1'b1;
                  tag_control_last[uq[slot].vstate.tag] = uq[slot].ftq;
                end
              end
              delivered_vstate[expect_inst] = uq[slot].vstate;
              expect_pos++;
              if (expect_pos == count_of[expect_inst]) begin
                done_cycle[expect_inst] = cycle;
                if (stream[expect_inst].d.vec_crack && (uq[slot].uop.cls != CLS_FAULT)) begin
                  group_seen[group_of(stream[expect_inst].d.uop)]++;
                  if ((stream[expect_inst].d.uop.cls == CLS_VMEM) &&
                      (stream[expect_inst].d.uop.vec.nf != 0) &&
                      (group_of(
                          stream[expect_inst].d.uop
                      ) != M_WHOLE)) begin
                    segment_cracks++;
                  end
                  if (count_of[expect_inst] > 31) long_cracks++;
                  if (in_list(
                          group_of(stream[expect_inst].d.uop), '{M_MACC, M_WMACC}
                      ) && !stream[expect_inst].d.uop.vec.vm) begin
                    masked_macc_cracks++;
                  end
                end
                if (stream[expect_inst].d.vec_crack) vector_insts++;
                expect_inst++;
                expect_pos = 0;
              end
            end
          end
        end
        if (uops_rom != 4'(rom_count)) begin
          fail($sformatf("ROM event %0d, expected %0d", uops_rom, rom_count));
        end
      end

      // Decode transfer
      if (group_active && dec_ready && !flush_all) begin
        fetch_inst += group_size;
        group_active = 1'b0;
      end

      // Retire
      if (retire_valid) begin
        for (int tag = 0; tag < VsetTags; tag++) begin
          if (tag_pending[tag] && !ftq_older(retire_ftq, tag_last[tag])) tag_pending[tag] = 1'b0;
          if (tag_control[tag] && !ftq_older(retire_ftq, tag_control_last[tag])) begin
            tag_control[tag] = 1'b0;
          end
        end
      end

      if (flush_all && !trap_mode) cut_entry();
      if (flush_all) apply_flush();
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  task automatic drive_group();
    dec_valid = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) dec_stim[slot] = '0;
    if (!group_active && (fetch_inst < stream.size()) && (!trap_mode || (fetch_inst < round_end)) &&
        (perf_mode || ($urandom_range(0, 9) != 0))) begin
      group_size = perf_mode ? DecodeWidth :
                   (fixed_group != 0) ? fixed_group : $urandom_range(1, DecodeWidth);
      if (group_size > stream.size() - fetch_inst) group_size = stream.size() - fetch_inst;
      if (trap_mode && (group_size > round_end - fetch_inst)) group_size = round_end - fetch_inst;
      group_active = 1'b1;
    end
    if (group_active) begin
      for (int slot = 0; slot < group_size; slot++) begin
        dec_valid[slot] = 1'b1;
        dec_stim[slot]  = stream[fetch_inst+slot].d;
      end
    end
  endtask

  task automatic drive_return();
    int found;
    return_valid = 1'b0;
    found        = -1;
    foreach (returns[index]) begin
      if ((found < 0) && (returns[index].due <= cycle)) found = index;
    end
    if (found >= 0) begin
      return_valid = 1'b1;
      return_tag = returns[found].tag;
      return_vtype = stream[returns[found].inst].ret;
      returned[returns[found].inst] = 1'b1;
      tag_returned[returns[found].tag] = 1'b1;
      returns.delete(found);
    end
  endtask

  // Retire lags delivery and never passes a vsetvl that has not returned
  task automatic drive_retire();
    int limit;
    retire_valid = 1'b0;
    if (fault_stop || ($urandom_range(0, 3) != 0)) return;
    limit = expect_inst - 1 - $urandom_range(2, 8);
    if (cycle - last_progress > StallCycles / 2) limit = expect_inst - 1;
    foreach (returns[index]) begin
      if (returns[index].inst - 1 < limit) limit = returns[index].inst - 1;
    end
    while ((limit >= 0) && !stream[limit].d.entry_end) limit--;
    if (limit < 0) return;
    if (retired_any && !ftq_older(retired, stream[limit].d.ftq)) return;
    retire_valid = 1'b1;
    retire_ftq   = stream[limit].d.ftq;
    retired      = retire_ftq;
    retired_any  = 1'b1;
  endtask

  // The back end redirects some cycles after a fault uop, here to the
  // instruction after it
  task automatic drive_fault_flush();
    int restore;
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    restore       = expect_inst - 1;
    if (!fault_stop || (cycle - fault_cycle < fault_delay)) return;
    flush_all        = 1'b1;
    restore_valid    = 1'b1;
    restore_vstate   = delivered_vstate[restore];
    restore_sp_delta = sp_delta_t'($urandom());
    restore_ftq      = stream[restore].d.ftq;
    restores++;
    fault_flushes++;
  endtask

  // Mispredict after the last delivered instruction when it is a branch
  task automatic drive_flush();
    int restore;
    bit unknown_returned;
    int percent;
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    if (perf_mode) return;
    restore = expect_inst - 1;

    if (fault_stop) begin
      drive_fault_flush();
      return;
    end
    if ((expect_pos != 0) || (restore < 0)) return;
    if (stream[restore].d.uop.cf == CF_NONE) return;
    if (retired_any && !ftq_older(retired, stream[restore].d.ftq)) return;
    unknown_returned = delivered_vstate[restore].unknown && (setter[restore] >= 0) &&
                       returned[setter[restore]];
    percent = unknown_returned ? 50 : 2;
    if ($urandom_range(0, 99) >= percent) return;

    flush_all        = 1'b1;
    restore_valid    = 1'b1;
    restore_vstate   = delivered_vstate[restore];
    restore_sp_delta = sp_delta_t'($urandom());
    restore_ftq      = stream[restore].d.ftq;
    restores++;
    if (unknown_returned) restores_unknown_returned++;
  endtask

  // Applied at the clock edge that samples the flush
  task automatic apply_flush();
    return_t kept[$];
    fetch_inst   = expect_inst;
    group_active = 1'b0;
    fault_stop   = 1'b0;
    ckpt_inst    = expect_inst;
    ckpt_force   = expect_inst;
    sp_delta     = restore_sp_delta;
    foreach (returns[index]) begin
      if (returns[index].inst < expect_inst) kept.push_back(returns[index]);
    end
    returns = kept;
    for (int tag = 0; tag < VsetTags; tag++) begin
      if (tag_pending[tag] && ftq_older(restore_ftq, tag_first[tag])) begin
        tag_pending[tag] = 1'b0;
        tag_control[tag] = 1'b0;
      end else if (tag_pending[tag] && ftq_older(restore_ftq, tag_last[tag])) begin
        tag_last[tag] = restore_ftq;
      end
      if (tag_control[tag] && ftq_older(restore_ftq, tag_control_last[tag])) begin
        tag_control_last[tag] = restore_ftq;
      end
    end
    if (fetch_inst >= stream.size()) return;

    // A trap refetches from the retire pointer, which is not younger than the
    // restored entry. Only the tag of a restored state still waiting for its
    // return stays busy. A path switch drops nothing in the back end.
    if (!restore_switch && !ftq_older(restore_ftq, stream[fetch_inst].d.ftq)) begin
      for (int tag = 0; tag < VsetTags; tag++) begin
        if (!(restore_vstate.unknown && (restore_vstate.tag == vset_tag_t'(tag)) &&
              !tag_returned[tag])) begin
          tag_pending[tag] = 1'b0;
          tag_control[tag] = 1'b0;
        end
      end
    end
  endtask

  // A mispredict cuts its entry after the restored instruction, so the
  // refetched path starts in the next entry
  task automatic cut_entry();
    if ((expect_inst < stream.size()) && (stream[expect_inst].d.ftq == restore_ftq)) begin
      for (int index = expect_inst; index < stream.size(); index++) begin
        stream[index].d.ftq = ftq_inc(stream[index].d.ftq, 1);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Model against the count table of the specification
  // --------------------------------------------------------------------------

  function automatic int model_count(int cat, int f6, int field, bit vm, int lmul, bit policy);
    uop_t   u;
    uop_t   list[$];
    vtype_t v;
    u        = '0;
    u.cls    = CLS_VALU;
    u.op     = {1'b0, 3'(cat), 6'(f6)};
    u.imm    = 32'(field);
    u.vec.vm = vm;
    u.dst    = vreg(8);
    u.src[0] = (cat == 3) ? reg_t'('0) : (cat == 4) ? '{RC_INT, 6'd5} : vreg(16);
    u.src[1] = vreg(24);
    u.src[2] = vreg(8);
    v        = '0;
    v.vlmul  = 3'(lmul);
    v.vta    = policy;
    v.vma    = policy;
    crack(u, 1'b0, v, list);
    if (list[0].cls == CLS_FAULT) return -1;
    return list.size();
  endfunction

  task automatic check_count_table();
    // category, funct6, vm, tail and mask agnostic, uops at LMUL 1, 2, 4, 8
    int rows[13][8] = '{
        '{0, 'o00, 1, 1, 1, 2, 4, 8},
        '{0, 'o00, 0, 0, 2, 4, 8, 16},
        '{2, 'o55, 0, 1, 2, 4, 8, 16},
        '{2, 'o60, 1, 1, 2, 4, 8, -1},
        '{0, 'o54, 1, 1, 2, 4, 8, -1},
        '{0, 'o30, 1, 1, 1, 2, 4, 8},
        '{2, 'o00, 1, 1, 1, 2, 4, 8},
        '{0, 'o14, 1, 1, 2, 6, 20, 72},
        '{4, 'o16, 1, 1, 2, 5, 14, 44},
        '{6, 'o16, 1, 1, 2, 5, 11, 23},
        '{1, 'o54, 0, 0, 5, 10, 20, 40},
        '{5, 'o50, 0, 1, 5, 10, 20, 40},
        '{1, 'o74, 0, 0, 10, 20, 40, -1}
    };
    for (int row = 0; row < 13; row++) begin
      for (int lmul = 0; lmul < 4; lmul++) begin
        int got;
        got = model_count(rows[row][0], rows[row][1], 0, 1'(rows[row][2]), lmul, 1'(rows[row][3]));
        if (got != rows[row][4+lmul]) begin
          fail($sformatf(
               "model count of table row %0d at LMUL %0d: %0d, table %0d",
               row,
               1 << lmul,
               got,
               rows[row][4+lmul]
               ));
        end
      end
    end
  endtask

  // Back-end state after a reset of the block
  task automatic restart();
    expect_inst  = 0;
    expect_pos   = 0;
    fetch_inst   = 0;
    ckpt_inst    = 0;
    ckpt_force   = 0;
    group_active = 1'b0;
    fault_stop   = 1'b0;
    sp_delta     = '0;
    retired_any  = 1'b0;
    returns.delete();
    foreach (tag_of[index]) begin
      tag_of[index]   = -1;
      returned[index] = 1'b0;
    end
    for (int tag = 0; tag < VsetTags; tag++) begin
      tag_pending[tag]  = 1'b0;
      tag_control[tag]  = 1'b0;
      tag_returned[tag] = 1'b0;
    end
  endtask

  // Delivered uops are checked against the model by the checker
  task automatic run_fma_forms();
    int cracks;
    rst_n         = 1'b0;
    dec_valid     = '0;
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    return_valid  = 1'b0;
    retire_valid  = 1'b0;
    build_fma_program();
    tag_of           = new[stream.size()];
    delivered_vstate = new[stream.size()];
    returned         = new[stream.size()];
    done_cycle       = new[stream.size()];
    foreach (tag_of[index]) tag_of[index] = -1;
    repeat (3) @(negedge clk);
    restart();
    rst_n         = 1'b1;
    last_progress = cycle;
    while ((expect_inst < stream.size()) && (cycle - last_progress < StallCycles * 50)) begin
      drive_group();
      drive_retire();
      drive_flush();
      uq_ready = ($urandom_range(0, 9) < 8);
      @(negedge clk);
    end
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    cracks = 0;
    foreach (fma_want[index]) begin
      if ((fma_want[index] >= 0) && (index < expect_inst)) cracks++;
    end
    if (expect_inst < stream.size()) begin
      fail($sformatf("multiply-add forms: %0d of %0d instructions delivered", expect_inst,
                     stream.size()));
    end
    $display("multiply-add forms: %0d masked cracks checked, %0d uops", cracks, delivered_uops);
  endtask

  // Each round is delivered and its vsetvls return, then a trap-and-redirect
  // names the entry and the next round is fetched into it again. Every round
  // must be delivered. With return_at_trap each later round starts with a
  // vector instruction, and the return of the last vsetvl of a round arrives
  // in the cycle of the trap that restores the vtype it left unknown, so the
  // vector instruction waits forever unless that return is applied after the
  // restore.
  task automatic run_trap_rounds(bit return_at_trap);
    int round_length;
    trap_mode     = 1'b1;
    traps         = 0;
    rst_n         = 1'b0;
    dec_valid     = '0;
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    return_valid  = 1'b0;
    retire_valid  = 1'b0;
    build_trap_program(return_at_trap);
    round_length = TrapVsetvls + 1 + int'(return_at_trap);
    tag_of           = new[stream.size()];
    delivered_vstate = new[stream.size()];
    returned         = new[stream.size()];
    done_cycle       = new[stream.size()];
    foreach (tag_of[index]) tag_of[index] = -1;
    repeat (3) @(negedge clk);
    restart();
    rst_n         = 1'b1;
    uq_ready      = 1'b1;
    last_progress = cycle;
    round_end     = TrapVsetvls + 1;
    while ((expect_inst < stream.size()) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      flush_all     = 1'b0;
      restore_valid = 1'b0;
      if (return_at_trap) begin
        foreach (returns[index]) begin
          if (returns[index].inst == round_end - 2) returns[index].due = cycle + TrapCycles;
        end
      end
      if (return_at_trap && (expect_inst == round_end) && (expect_pos == 0) &&
          (returns.size() == 1) && (round_end < stream.size())) begin
        return_valid                     = 1'b1;
        return_tag                       = returns[0].tag;
        return_vtype                     = stream[returns[0].inst].ret;
        returned[returns[0].inst]        = 1'b1;
        tag_returned[returns[0].tag]     = 1'b1;
        returns.delete(0);
        flush_all                        = 1'b1;
        restore_valid                    = 1'b1;
        restore_vstate                   = delivered_vstate[round_end-1];
        restore_sp_delta                 = sp_delta;
        restore_ftq                      = stream[round_end-1].d.ftq;
        if (restore_vstate.unknown) unknown_at_trap++;
        round_end                        = round_end + round_length;
        if (round_end > stream.size()) round_end = stream.size();
        traps++;
        returns_at_trap++;
        @(negedge clk);
        continue;
      end
      drive_return();
      if (!return_at_trap && (expect_inst == round_end) && (expect_pos == 0) &&
          (returns.size() == 0) && (round_end < stream.size())) begin
        flush_all        = 1'b1;
        restore_valid    = 1'b1;
        restore_vstate   = delivered_vstate[round_end-1];
        restore_sp_delta = sp_delta;
        restore_ftq      = stream[round_end-1].d.ftq;
        round_end        = round_end + TrapVsetvls + 1;
        if (round_end > stream.size()) round_end = stream.size();
        traps++;
      end
      @(negedge clk);
    end
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    if (expect_inst < stream.size()) begin
      fail($sformatf(
           "decode stopped: %0d of %0d instructions delivered after %0d traps into one entry",
           expect_inst,
           stream.size(),
           traps
           ));
    end else begin
      $display("trap rounds: %0d traps into one entry, %0d vsetvls delivered, %0d returns in a trap cycle",
               traps, TrapRounds * TrapVsetvls, returns_at_trap);
    end
    if (return_at_trap && ((returns_at_trap != TrapRounds - 1) || (unknown_at_trap == 0))) begin
      fail($sformatf("%0d of %0d traps met a return, %0d restored an unknown vtype", returns_at_trap,
                     TrapRounds - 1, unknown_at_trap));
    end
    trap_mode = 1'b0;
  endtask

  // The legacy path resumes at a path switch while the return of a vsetvl
  // that a younger vsetvli has overtaken is outstanding. The first decode
  // group names the restored entry, as after a trap, but the vsetvl still
  // lives in the back end, so its tag must stay busy: the second vsetvl takes
  // another tag, and the late return must find its tag busy.
  task automatic run_switch_case();
    int second;
    trap_mode      = 1'b1;
    rst_n          = 1'b0;
    dec_valid      = '0;
    flush_all      = 1'b0;
    restore_valid  = 1'b0;
    restore_switch = 1'b0;
    return_valid   = 1'b0;
    retire_valid   = 1'b0;
    build_switch_program();
    second           = SwitchAt + 2;
    tag_of           = new[stream.size()];
    delivered_vstate = new[stream.size()];
    returned         = new[stream.size()];
    done_cycle       = new[stream.size()];
    foreach (tag_of[index]) tag_of[index] = -1;
    repeat (3) @(negedge clk);
    restart();
    rst_n         = 1'b1;
    uq_ready      = 1'b1;
    last_progress = cycle;

    // First entry, its return held back
    round_end = SwitchAt;
    while ((expect_inst < SwitchAt) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      @(negedge clk);
    end

    // Path switch to the entry after the cached one
    flush_all        = 1'b1;
    restore_valid    = 1'b1;
    restore_switch   = 1'b1;
    restore_vstate   = delivered_vstate[SwitchAt-1];
    restore_sp_delta = sp_delta;
    restore_ftq      = stream[SwitchAt].d.ftq;
    drive_group();
    @(negedge clk);
    flush_all      = 1'b0;
    restore_valid  = 1'b0;
    restore_switch = 1'b0;

    // Scalars alone, then the rest with returns and retires
    round_end = second;
    while ((expect_inst < second) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      @(negedge clk);
    end
    round_end = stream.size();
    while ((expect_inst < stream.size()) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      drive_return();
      drive_retire();
      @(negedge clk);
    end
    return_valid = 1'b0;
    retire_valid = 1'b0;

    if (expect_inst < stream.size()) begin
      fail($sformatf("path switch: %0d of %0d instructions delivered", expect_inst, stream.size()));
    end else if (tag_of[0] == tag_of[second]) begin
      fail($sformatf("path switch: tag %0d taken again while its vsetvl was live", tag_of[0]));
    end else begin
      $display("path switch: vsetvl tags %0d and %0d, return after the switch", tag_of[0],
               tag_of[second]);
    end
    trap_mode = 1'b0;
  endtask

  // The uop cache delivers entries 10 to 13 while the vsetvl of entry 9 waits
  // for its return, and they carry its tag. The return then arrives and
  // entry 9 retires, but entries 10 to 13 still live in the back end, so the
  // second vsetvl must take another tag. After entry 13 retires the tag is
  // free again.
  task automatic run_uc_tag_case();
    vset_tag_t first_tag;
    trap_mode      = 1'b1;
    rst_n          = 1'b0;
    dec_valid      = '0;
    flush_all      = 1'b0;
    restore_valid  = 1'b0;
    restore_switch = 1'b0;
    return_valid   = 1'b0;
    retire_valid   = 1'b0;
    build_uc_tag_program();
    tag_of           = new[stream.size()];
    delivered_vstate = new[stream.size()];
    returned         = new[stream.size()];
    done_cycle       = new[stream.size()];
    foreach (tag_of[index]) tag_of[index] = -1;
    repeat (3) @(negedge clk);
    restart();
    rst_n         = 1'b1;
    uq_ready      = 1'b1;
    last_progress = cycle;

    // Entry 9 on the legacy path, its return held back
    round_end = UcResume;
    while ((expect_inst < UcResume) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      @(negedge clk);
    end
    first_tag = vset_tag_t'(tag_of[0]);

    // Switch to the uop cache, whose beats report the tag
    uc_vstate = delivered_vstate[UcResume-1];
    for (int entry = UcFirstEntry; entry <= UcLastEntry; entry++) begin
      uc_use_valid          = 1'b1;
      uc_use_tag            = first_tag;
      uc_use_ftq            = ftq_ptr_t'(entry);
      tag_pending[first_tag]      = 1'b1;
      tag_last[first_tag]         = uc_use_ftq;
      tag_control[first_tag]      = 1'b1;
      tag_control_last[first_tag] = uc_use_ftq;
      @(negedge clk);
    end
    uc_use_valid = 1'b0;

    // Back to the legacy path at entry 14, then the return and the retire of
    // entry 9
    flush_all        = 1'b1;
    restore_valid    = 1'b1;
    restore_switch   = 1'b1;
    restore_vstate   = delivered_vstate[UcResume-1];
    restore_sp_delta = sp_delta;
    restore_ftq      = stream[UcResume].d.ftq;
    drive_group();
    @(negedge clk);
    flush_all      = 1'b0;
    restore_valid  = 1'b0;
    restore_switch = 1'b0;
    while (returns.size() != 0) begin
      returns[0].due = cycle;
      drive_return();
      @(negedge clk);
    end
    return_valid = 1'b0;
    uc_vstate    = '0;
    retire_valid = 1'b1;
    retire_ftq   = ftq_ptr_t'(9);
    retired      = retire_ftq;
    retired_any  = 1'b1;
    @(negedge clk);
    retire_valid = 1'b0;
    repeat (2) @(negedge clk);

    // The second vsetvl with no further retire
    round_end = stream.size();
    while ((expect_inst < stream.size()) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      drive_return();
      @(negedge clk);
    end
    return_valid = 1'b0;

    if (expect_inst < stream.size()) begin
      fail($sformatf("uop-cache tag: %0d of %0d instructions delivered", expect_inst,
                     stream.size()));
    end else if (tag_of[0] == tag_of[UcResume+1]) begin
      fail($sformatf("uop-cache tag: tag %0d taken again while entries %0d to %0d carried it",
                     tag_of[0], UcFirstEntry, UcLastEntry));
    end else begin
      // Retiring every entry frees the first tag
      retire_valid = 1'b1;
      retire_ftq   = stream[stream.size()-1].d.ftq;
      @(negedge clk);
      retire_valid = 1'b0;
      repeat (2) @(negedge clk);
      if (!u_dut.u_vtype.free[first_tag]) begin
        fail($sformatf("uop-cache tag: tag %0d still busy after the last retire", first_tag));
      end else begin
        $display("uop-cache tag: vsetvl tags %0d and %0d, tag %0d free after the retire",
                 tag_of[0], tag_of[UcResume+1], first_tag);
      end
    end
    trap_mode = 1'b0;
  endtask


  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  // Entries by explicit pointers, with offsets that never mark a carried
  // instruction
  function automatic void place_entries(int ends[$], int first_ftq);
    int entry;
    int position;
    entry    = 0;
    position = 0;
    foreach (stream[index]) begin
      stream[index].d.ftq        = ftq_ptr_t'(first_ftq + entry);
      stream[index].d.uop.offset = offset_t'((2 * position) % Parcels);
      stream[index].d.entry_end  = (index == ends[entry]);
      stream[index].ret          = legal_vtype();
      position++;
      if (index == ends[entry]) begin
        entry++;
        position = 0;
      end
    end
    compute_expected();
  endfunction

  // Reset of the block and of the back end for the program in the stream
  task automatic start_case(int group);
    trap_mode        = 1'b1;
    fixed_group      = group;
    rst_n            = 1'b0;
    dec_valid        = '0;
    flush_all        = 1'b0;
    restore_valid    = 1'b0;
    restore_switch   = 1'b0;
    return_valid     = 1'b0;
    retire_valid     = 1'b0;
    tag_of           = new[stream.size()];
    delivered_vstate = new[stream.size()];
    returned         = new[stream.size()];
    done_cycle       = new[stream.size()];
    foreach (tag_of[index]) tag_of[index] = -1;
    repeat (3) @(negedge clk);
    restart();
    rst_n         = 1'b1;
    uq_ready      = 1'b1;
    last_progress = cycle;
    round_end     = stream.size();
  endtask

  task automatic end_case();
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    return_valid  = 1'b0;
    retire_valid  = 1'b0;
    fixed_group   = 0;
    trap_mode     = 1'b0;
  endtask

  // An entry of eight vsetvls follows an entry that ends under the unknown
  // vtype of a vsetvl, so the checkpoint of the second entry names that
  // vsetvl's tag, and a vsetvl opens the third entry. The back end holds
  // every return until eight vsetvls are delivered, then returns them all
  // and retires each entry once a uop of a younger one has been delivered.
  // The eighth vsetvl of the second entry and the vsetvl of the third must
  // find tags, although the second entry retires only after the third has
  // delivered a uop. With scalar_behind a scalar of the first entry under
  // the first tag shares a decode group with the second entry's first
  // vsetvl.
  task automatic run_vset_entry_case(bit scalar_behind);
    int  ends[$];
    int  delivered_vsetvls;
    stream.delete();
    next_ftq     = '0;
    entry_length = 0;
    if (scalar_behind) begin
      repeat (2) add_scalar();
      add_vset(2);
      add_scalar();
    end else begin
      repeat (7) add_scalar();
      add_vset(2);
    end
    ends.push_back(stream.size() - 1);
    repeat (8) add_vset(2);
    ends.push_back(stream.size() - 1);
    add_vset(2);
    add_scalar();
    ends.push_back(stream.size() - 1);
    place_entries(ends, 20);
    start_case(3);

    while ((expect_inst < stream.size()) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      delivered_vsetvls = 0;
      foreach (tag_of[index]) if (tag_of[index] >= 0) delivered_vsetvls++;
      foreach (returns[index]) begin
        returns[index].due = (delivered_vsetvls < 8) ? cycle + TrapCycles : cycle;
      end
      drive_return();

      // Then every entry retires once a uop of a younger entry has been
      // delivered, because no uop marks the end of its entry
      retire_valid = 1'b0;
      if ((delivered_vsetvls >= 8) && (returns.size() == 0) && !return_valid && (expect_inst > 0)) begin
        int limit;
        limit = expect_inst - 1;
        while ((limit >= 0) && (!stream[limit].d.entry_end ||
                                !ftq_older(stream[limit].d.ftq, stream[expect_inst-1].d.ftq))) begin
          limit--;
        end
        if ((limit >= 0) && (!retired_any || ftq_older(retired, stream[limit].d.ftq))) begin
          retire_valid = 1'b1;
          retire_ftq   = stream[limit].d.ftq;
          retired      = retire_ftq;
          retired_any  = 1'b1;
        end
      end
      @(negedge clk);
    end
    if (expect_inst < stream.size()) begin
      fail($sformatf("eight vsetvls in one entry%s: %0d of %0d instructions delivered",
                     scalar_behind ? ", scalar behind" : "", expect_inst, stream.size()));
    end else begin
      $display("eight vsetvls in one entry%s: all %0d instructions delivered, last vsetvls tags %0d and %0d",
               scalar_behind ? ", scalar behind" : "", stream.size(), tag_of[ends[1]],
               tag_of[ends[1]+1]);
    end
    end_case();
  endtask

  // A group of a vsetvli that sets vill, a vadd.vv that it makes illegal
  // and four scalars. The fault uop must be the last uop delivered until the
  // back end redirects, 30 cycles later, to the first scalar.
  task automatic run_fault_stop_case();
    dec_uop_t d;
    int       ends[$];
    int       fault_at;
    int       errors_before;
    errors_before = errors;
    stream.delete();
    next_ftq     = '0;
    entry_length = 0;
    d            = base_inst();
    d.uop.cls    = CLS_VSET;
    d.vset       = 1'b1;
    d.uop.op     = OP_VSETVLI;
    d.uop.dst    = int_reg();
    d.uop.src[0] = int_reg();
    d.uop.imm    = 32'h0000_0020;
    add(d, '0);
    add_valu(0, 'o00, 1, 1);
    repeat (4) add_scalar();
    ends.push_back(stream.size() - 1);
    place_entries(ends, 30);
    start_case(DecodeWidth);

    while (!fault_stop && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      @(negedge clk);
    end
    fault_at = expect_inst;
    repeat (30) begin
      drive_group();
      @(negedge clk);
    end
    fault_delay = 0;
    drive_group();
    drive_fault_flush();
    @(negedge clk);
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    while ((expect_inst < stream.size()) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      @(negedge clk);
    end
    if ((fault_at != 2) || (expect_inst < stream.size()) || (errors != errors_before)) begin
      fail($sformatf("fault stop: fault uop after %0d instructions, %0d of %0d delivered",
                     fault_at, expect_inst, stream.size()));
    end else begin
      $display("fault stop: nothing delivered for 30 cycles after the fault uop, %0d instructions after the redirect",
               stream.size() - fault_at);
    end
    end_case();
  endtask

  // vsetivli with zimm = 0x1c8 (SEW 16, LMUL 1, zimm[8] set) sets vill, so
  // the vadd.vv behind it is a fault uop
  task automatic run_vsetivli_reserved_case();
    dec_uop_t d;
    int       ends[$];
    int       errors_before;
    errors_before = errors;
    stream.delete();
    next_ftq     = '0;
    entry_length = 0;
    d            = base_inst();
    d.uop.cls    = CLS_VSET;
    d.vset       = 1'b1;
    d.uop.op     = OP_VSETIVLI;
    d.uop.dst    = int_reg();
    d.uop.imm    = {17'b0, 5'd4, 10'h1c8};
    add(d, '0);
    add_valu(0, 'o00, 1, 1);
    add_scalar();
    ends.push_back(stream.size() - 1);
    place_entries(ends, 40);
    start_case(DecodeWidth);
    while ((expect_inst < stream.size()) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      drive_fault_flush();
      @(negedge clk);
    end
    if ((expect_inst < stream.size()) || (errors != errors_before)) begin
      fail($sformatf("vsetivli reserved bits: %0d of %0d delivered", expect_inst, stream.size()));
    end else if (!after[0].vill || (count_of[1] != 1) || (flat[first_of[1]].cls != CLS_FAULT)) begin
      fail("vsetivli reserved bits: the model expects no vill");
    end else begin
      $display("vsetivli reserved bits: vill delivered, vadd.vv delivered as a fault uop");
    end
    end_case();
  endtask

  // --------------------------------------------------------------------------
  // Restart to a sequenced instruction
  // --------------------------------------------------------------------------

  typedef enum int {
    TARGET_SCALAR,
    TARGET_ROM,
    TARGET_VECTOR,
    TARGET_VECTOR_MASKED,
    TARGET_VECTOR_FAULT
  } target_e;

  // A mispredict whose first instruction is a scalar, a ROM instruction, a
  // vector instruction under a known vtype or one that the vtype makes
  // illegal. The first uop of each must leave the same number of cycles
  // after the flush.
  task automatic measure_restart(target_e kind, logic [OpWidth-1:0] op, output int latency);
    int ends[$];
    stream.delete();
    next_ftq     = '0;
    entry_length = 0;

    // vsetivli to SEW 8 and LMUL 1, or to a reserved SEW for the fault
    add_vset(1);
    stream[0].d.uop.imm = {17'b0, 5'd8, 10'b0};
    if (kind == TARGET_VECTOR_FAULT) stream[0].d.uop.imm[5:3] = 3'b100;
    add_scalar();
    ends.push_back(1);

    unique case (kind)
      TARGET_ROM:           add_rom(op);
      TARGET_VECTOR:        add_valu(0, 0, 0, 1);
      TARGET_VECTOR_MASKED: add_valu(0, 0, 0, 0);
      TARGET_VECTOR_FAULT:  add_valu(0, 0, 0, 1);
      default:              add_scalar();
    endcase
    repeat (3) add_scalar();
    ends.push_back(stream.size() - 1);
    place_entries(ends, 50);
    start_case(DecodeWidth);
    perf_mode = 1'b1;

    // The entry ahead of the restart
    round_end = 2;
    while ((expect_inst < 2) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      @(negedge clk);
    end
    repeat (4) begin
      drive_group();
      @(negedge clk);
    end

    // Flush in one cycle, the restart group from the next
    round_end        = stream.size();
    dec_valid        = '0;
    flush_all        = 1'b1;
    restore_valid    = 1'b1;
    restore_vstate   = delivered_vstate[1];
    restore_sp_delta = sp_delta;
    restore_ftq      = stream[1].d.ftq;
    @(negedge clk);
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    latency       = 1;
    while (!uq_valid[0] && (latency < StallCycles)) begin
      drive_group();
      @(negedge clk);
      latency++;
    end
    if (!uq_valid[0] || (uq[0].ftq != stream[2].d.ftq) || (uq[0].from_rom != (kind == TARGET_ROM))) begin
      fail($sformatf("restart to %s: first uop not delivered", kind.name()));
    end
    if ((kind == TARGET_VECTOR_FAULT) != (uq[0].uop.cls == CLS_FAULT)) begin
      fail($sformatf("restart to %s: first uop of class %s", kind.name(), uq[0].uop.cls.name()));
    end

    // A fault uop ends delivery until the back end redirects
    if (kind == TARGET_VECTOR_FAULT) round_end = 3;
    while ((expect_inst < round_end) && (cycle - last_progress < TrapCycles)) begin
      drive_group();
      @(negedge clk);
    end
    if (expect_inst < round_end) begin
      fail($sformatf("restart: %0d of %0d instructions delivered", expect_inst, round_end));
    end
    perf_mode = 1'b0;
    end_case();
  endtask

  task automatic run_restart_case();
    logic    [OpWidth-1:0] rom_ops[4] = '{OP_CSRRW, OP_ECALL, OP_FENCE_I, OP_WFI};
    target_e               vector_kinds[3] = '{TARGET_VECTOR, TARGET_VECTOR_MASKED, TARGET_VECTOR_FAULT};
    int                    scalar_latency;
    int                    latency;
    measure_restart(TARGET_SCALAR, '0, scalar_latency);
    foreach (rom_ops[index]) begin
      measure_restart(TARGET_ROM, rom_ops[index], latency);
      if (latency != scalar_latency) begin
        fail($sformatf("restart to ROM op %0h: first uop %0d cycles after the flush, scalar %0d",
                       rom_ops[index], latency, scalar_latency));
      end
    end
    foreach (vector_kinds[index]) begin
      measure_restart(vector_kinds[index], '0, latency);
      if (latency != scalar_latency) begin
        fail($sformatf("restart to %s: first uop %0d cycles after the flush, scalar %0d",
                       vector_kinds[index].name(), latency, scalar_latency));
      end
    end
    $display("restart latency: first uop %0d cycles after the flush, ROM and vector targets %0d",
             scalar_latency, latency);
  endtask

  initial begin
    int seed;
    uc_vstate    = '0;
    uc_use_valid = 1'b0;
    uc_use_tag   = '0;
    uc_use_ftq   = '0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    check_count_table();
    perf_mode          = 1'b0;
    trap_mode          = 1'b0;
    segment_cracks     = 0;
    long_cracks        = 0;
    masked_macc_cracks = 0;
    build_program();
    main_size        = stream.size();
    done_cycle       = new[stream.size()];
    tag_of           = new[stream.size()];
    delivered_vstate = new[stream.size()];
    returned         = new[stream.size()];
    foreach (tag_of[index]) tag_of[index] = -1;

    cycle                     = 0;
    expect_inst               = 0;
    expect_pos                = 0;
    fetch_inst                = 0;
    ckpt_inst                 = 0;
    ckpt_force                = 0;
    group_active              = 1'b0;
    sp_delta                  = '0;
    retired_any               = 1'b0;
    last_progress             = 0;
    delivered_uops            = 0;
    restores                  = 0;
    restores_unknown_returned = 0;
    vector_insts              = 0;
    ckpts                     = 0;
    reset_done                = 1'b0;
    fault_uops                = 0;
    fault_flushes             = 0;
    fixed_group               = 0;
    merge_uops                = 0;
    for (int tag = 0; tag < VsetTags; tag++) begin
      tag_pending[tag] = 1'b0;
      tag_control[tag] = 1'b0;
    end
    dec_valid      = '0;
    uq_ready       = 1'b0;
    flush_all      = 1'b0;
    restore_valid  = 1'b0;
    restore_switch = 1'b0;
    return_valid   = 1'b0;
    retire_valid   = 1'b0;

    #2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while ((expect_inst < stream.size()) && (cycle < Watchdog)) begin
      // Reset in the middle of traffic; the program then runs again from
      // its start, presented in the first cycle after the reset
      if (!reset_done && (expect_inst >= Instructions / 3)) begin
        reset_done    = 1'b1;
        rst_n         = 1'b0;
        dec_valid     = '0;
        flush_all     = 1'b0;
        restore_valid = 1'b0;
        return_valid  = 1'b0;
        retire_valid  = 1'b0;
        repeat (3) @(negedge clk);
        restart();
        rst_n = 1'b1;
      end

      drive_group();
      drive_return();
      drive_retire();
      drive_flush();
      unique case ((cycle / 3000) % 3)
        0:       uq_ready = 1'b1;
        1:       uq_ready = ($urandom_range(0, 9) < 7);
        default: uq_ready = ($urandom_range(0, 9) < 2);
      endcase
      @(negedge clk);
      if (cycle - last_progress > StallCycles * 50) begin
        fail($sformatf(
             "no progress at inst %0d (fetch %0d, %0d returns due)",
             expect_inst,
             fetch_inst,
             returns.size()
             ));
        break;
      end
    end

    if (expect_inst < stream.size()) fail("stream not delivered");
    if (restores_unknown_returned == 0) fail("no restore of an unknown vtype with its return");
    if ((segment_cracks == 0) || (long_cracks == 0) || (masked_macc_cracks == 0)) begin
      fail($sformatf(
           "missing cases: %0d segment, %0d over 31 uops, %0d masked multiply-add",
           segment_cracks,
           long_cracks,
           masked_macc_cracks
           ));
    end
    $display("cases: %0d segment accesses, %0d cracks over 31 uops, %0d masked multiply-adds",
             segment_cracks, long_cracks, masked_macc_cracks);
    $display("stack marks: %0d, %0d of them on a first uop that does not name sp", sp_marks,
             sp_late_marks);
    if (sp_late_marks == 0) fail("no instruction marked for sp whose first uop does not name it");
    begin
      model_group_e group;
      group = group.first();
      forever begin
        if (!group_seen.exists(group)) fail($sformatf("group %s never cracked", group.name()));
        if (group == group.last()) break;
        group = group.next();
      end
    end

    returns_at_trap = 0;
    run_trap_rounds(1'b0);
    returns_at_trap = 0;
    unknown_at_trap = 0;
    run_trap_rounds(1'b1);
    run_switch_case();
    run_uc_tag_case();
    run_vset_entry_case(1'b0);
    run_vset_entry_case(1'b1);
    run_fault_stop_case();
    run_vsetivli_reserved_case();
    run_fma_forms();
    run_restart_case();

    // Throughput with full groups, no flush and the queue always ready
    perf_mode     = 1'b1;
    rst_n         = 1'b0;
    dec_valid     = '0;
    flush_all     = 1'b0;
    restore_valid = 1'b0;
    return_valid  = 1'b0;
    retire_valid  = 1'b0;
    build_perf_program();
    tag_of           = new[stream.size()];
    delivered_vstate = new[stream.size()];
    returned         = new[stream.size()];
    done_cycle       = new[stream.size()];
    repeat (3) @(negedge clk);
    restart();
    rst_n         = 1'b1;
    uq_ready      = 1'b1;
    last_progress = cycle;
    while ((expect_inst < stream.size()) && (cycle - last_progress < StallCycles * 50)) begin
      drive_group();
      drive_retire();
      @(negedge clk);
    end
    if (expect_inst < stream.size()) begin
      fail("throughput program not delivered");
    end else begin
      real scalar_rate;
      real lmul1_rate;
      real lmul4_rate;
      scalar_rate = real'(PerfScalars) / real'(done_cycle[PerfScalars] - done_cycle[0]);
      lmul1_rate  = real'(PerfVectors) /
                    real'(done_cycle[PerfScalars+PerfVectors] - done_cycle[PerfScalars]);
      lmul4_rate  = real'(PerfVectors) /
                    real'(done_cycle[PerfScalars+2*PerfVectors+1] - done_cycle[PerfScalars+PerfVectors+1]);
      $display(
          "throughput: %0.2f scalar uops per cycle, %0.2f vector instructions per cycle at LMUL 1, %0.2f at LMUL 4",
          scalar_rate, lmul1_rate, lmul4_rate);
      // Six scalars per cycle; one four-uop crack per cycle with one lost
      // cycle per decode group
      if (scalar_rate < 5.5) fail("scalar throughput below 5.5 uops per cycle");
      if ((lmul1_rate < 0.8) || (lmul4_rate < 0.8)) fail("vector throughput below 0.8 per cycle");
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED (%0d instructions, %0d vector, %0d uops, %0d faults, %0d merges, %0d checkpoints, %0d restores, %0d of them unknown with return)",
          main_size, vector_insts, delivered_uops, fault_uops, merge_uops, ckpts, restores,
          restores_unknown_returned);
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (Watchdog + 100) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
