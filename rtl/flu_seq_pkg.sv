// ============================================================================
// flu_seq_pkg.sv
// Sequencer types, vector groups and vtype helpers
// ============================================================================

package flu_seq_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned VsetTags = 1 << VsetTagWidth;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned RomMaxUops = 2;
  localparam int unsigned TempBase = 32;

  // Sequencer-internal merge, outside the {funct3, funct6} space
  localparam logic [OpWidth-1:0] OP_VSEQ_MERGE = 10'h200;
  localparam logic [OpWidth-1:0] OP_VSEQ_ZERO = 10'h201;

  // Uops of one part of a masked floating-point multiply-add
  localparam int unsigned ZeroSplitUops = 5;

  localparam logic [11:0] FenceAllImm = 12'h0FF;

  // --------------------------------------------------------------------------
  // Vector groups
  // --------------------------------------------------------------------------

  typedef enum logic [4:0] {
    VG_PLAIN       = 5'd0,
    VG_MACC        = 5'd1,
    VG_WIDEN       = 5'd2,
    VG_WIDEN_W     = 5'd3,
    VG_WMACC       = 5'd4,
    VG_NARROW      = 5'd5,
    VG_EXT         = 5'd6,
    VG_CMP         = 5'd7,
    VG_RED         = 5'd8,
    VG_WRED        = 5'd9,
    VG_MASK_LOGIC  = 5'd10,
    VG_SCALAR_OUT  = 5'd11,
    VG_SCALAR_IN   = 5'd12,
    VG_MSET        = 5'd13,
    VG_IOTA        = 5'd14,
    VG_GATHER      = 5'd15,
    VG_GATHER16    = 5'd16,
    VG_SLIDEUP     = 5'd17,
    VG_SLIDEDOWN   = 5'd18,
    VG_SLIDE1UP    = 5'd19,
    VG_SLIDE1DOWN  = 5'd20,
    VG_COMPRESS    = 5'd21,
    VG_WHOLE_MOVE  = 5'd22,
    VG_MEM_UNIT    = 5'd23,
    VG_MEM_STRIDED = 5'd24,
    VG_MEM_INDEXED = 5'd25,
    VG_MEM_WHOLE   = 5'd26,
    VG_MEM_MASK    = 5'd27
  } vgroup_e;

  typedef enum logic [1:0] {
    SH_ROM  = 2'd0,
    SH_GRID = 2'd1,
    SH_RED  = 2'd2,
    SH_PERM = 2'd3
  } shape_e;

  typedef enum logic [1:0] {
    LAYOUT_ELEMENT = 2'd0,
    LAYOUT_MASK    = 2'd1,
    LAYOUT_SCALAR  = 2'd2
  } layout_e;

  typedef enum logic [1:0] {
    EEW_SEW   = 2'd0,
    EEW_WIDE  = 2'd1,
    EEW_WIDTH = 2'd2
  } eew_rule_e;

  // EMUL exponent of an operand: the LMUL exponent when lmul is set, minus
  // the SEW exponent when sew is set, plus offset
  typedef struct packed {
    logic              lmul;
    logic              sew;
    logic signed [2:0] offset;
  } exp_rule_t;

  localparam exp_rule_t ExpLmul = '{lmul: 1'b1, sew: 1'b0, offset: 3'sd0};
  localparam exp_rule_t ExpOne = '{lmul: 1'b0, sew: 1'b0, offset: 3'sd0};

  // Crack class of a decoded uop, everything about its crack that does not
  // depend on the vtype, and the vtype that a vsetvli or vsetivli sets. The
  // decoders produce it, so that the sequencer only adds the vtype in each
  // slot and selects. field_uops is NF times the uops of one split part.
  typedef struct packed {
    vgroup_e    group;
    shape_e     shape;
    layout_e    layout;
    eew_rule_e  eew_rule;
    exp_rule_t  dst;
    exp_rule_t  src0;
    exp_rule_t  src1;
    logic [2:0] sew_min;
    logic       whole;
    logic       bad_regs;
    logic       accumulate;
    logic       store;
    logic       mask_dst;
    logic       no_old;
    logic       v0_data;
    logic       split_ok;
    logic       zero_split;
    logic       merge_vm;
    logic [2:0] fields_m1;
    logic [4:0] field_uops;
    logic       vsetvl;
    logic       sets_vtype;
    vtype_t     set_vtype;
  } crack_class_t;

  // Everything the crack engine needs, found for each decode slot under the
  // vtype that the slot would be loaded with, and selected at the load
  typedef struct packed {
    shape_e                shape;
    logic                  fault;
    logic [CountWidth-1:0] total;
    vgroup_e               group;
    uop_t                  base;
    logic [2:0]            fields_m1;
    logic [1:0]            part_log;
    logic [1:0]            lmul_log;
    logic [1:0]            dst_log;
    logic                  accumulate;
    logic                  need_old;
    logic                  store;
    logic                  split_ok;
    logic                  zero_split;
    logic [1:0]            source_eew;
    logic [1:0]            shift_src0;
    logic [1:0]            shift_src1;
    logic                  merge_vm;
    logic [1:0]            merge_eew;
    layout_e               layout;
  } crack_desc_t;

  typedef struct packed {
    logic [CountWidth-1:0] pos;
    logic [2:0]            field;
    logic [2:0]            part;
    logic [2:0]            source;
    logic                  merge;
    logic [2:0]            stage;
  } crack_state_t;

  typedef struct packed {
    logic [OpWidth-1:0] op;
    logic               keep;
    logic [11:0]        imm;
  } rom_uop_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Decode helpers look at a few fields of a whole uop
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic is_vector(uop_t u);
    return (u.cls == CLS_VALU) || (u.cls == CLS_VMEM);
  endfunction

  // Reads or writes sp (x2)
  function automatic logic names_sp(uop_t u);
    reg_t stack;
    stack = '{rclass: RC_INT, idx: RegIdxWidth'(2)};
    return (u.dst == stack) || (u.src[0] == stack) || (u.src[1] == stack) || (u.src[2] == stack);
  endfunction

  // Signed LMUL exponent of a legal vlmul
  function automatic int lmul_exp(logic [2:0] vlmul);
    return vlmul[2] ? (int'(vlmul) - 8) : int'(vlmul);
  endfunction

  // Width field of a vector access as an exponent of 8 bits
  function automatic int eew_exp(logic [2:0] width);
    return int'(width[1:0]);
  endfunction

  function automatic vtype_t vtype_from_imm(uop_t u);
    vtype_t       vtype;
    logic   [2:0] vlmul;
    logic   [2:0] vsew;
    logic         illegal;
    int           lmul;

    vlmul   = u.imm[2:0];
    vsew    = u.imm[5:3];
    lmul    = lmul_exp(vlmul);
    illegal = (vsew > 3'd3) || (vlmul == 3'b100);
    if ((u.op == OP_VSETVLI) && (u.imm[10:8] != 3'b000)) begin
      illegal = 1'b1;
    end
    if ((u.op == OP_VSETIVLI) && (u.imm[9:8] != 2'b00)) begin
      illegal = 1'b1;
    end
    if (!illegal && (lmul < 0) && (int'(vsew) > 3 + lmul)) begin
      illegal = 1'b1;
    end

    vtype = '0;
    if (illegal) begin
      vtype.vill = 1'b1;
    end else begin
      vtype.vma   = u.imm[7];
      vtype.vta   = u.imm[6];
      vtype.vsew  = vsew;
      vtype.vlmul = vlmul;
    end
    return vtype;
  endfunction

  function automatic vgroup_e vgroup_of(uop_t u);
    logic    [2:0] category;
    logic    [5:0] funct6;
    logic    [4:0] field;
    logic          opi;
    logic          opm;
    logic          opf;
    vgroup_e       group;

    category = u.op[8:6];
    funct6   = u.op[5:0];
    field    = u.imm[4:0];
    opi      = (category == 3'b000) || (category == 3'b011) || (category == 3'b100);
    opm      = (category == 3'b010) || (category == 3'b110);
    opf      = (category == 3'b001) || (category == 3'b101);
    group    = VG_PLAIN;

    if (u.cls == CLS_VMEM) begin
      unique case (u.op[6:5])
        2'b00: begin
          if (u.op[4:0] == 5'b01000) begin
            group = VG_MEM_WHOLE;
          end else if (u.op[4:0] == 5'b01011) begin
            group = VG_MEM_MASK;
          end else begin
            group = VG_MEM_UNIT;
          end
        end
        2'b10:   group = VG_MEM_STRIDED;
        default: group = VG_MEM_INDEXED;
      endcase
    end else if (opi) begin
      if (funct6 == 6'b001100) begin
        group = VG_GATHER;
      end else if (funct6 == 6'b001110) begin
        group = (category == 3'b000) ? VG_GATHER16 : VG_SLIDEUP;
      end else if (funct6 == 6'b001111) begin
        group = VG_SLIDEDOWN;
      end else if ((funct6[5:3] == 3'b011) || (funct6 == 6'b010001) || (funct6 == 6'b010011)) begin
        group = VG_CMP;
      end else if (funct6[5:2] == 4'b1011) begin
        group = VG_NARROW;
      end else if ((funct6 == 6'b110000) || (funct6 == 6'b110001)) begin
        group = VG_WRED;
      end else if ((funct6 == 6'b100111) && (category == 3'b011)) begin
        group = VG_WHOLE_MOVE;
      end
    end else if (opm) begin
      if (funct6[5:3] == 3'b000) begin
        group = VG_RED;
      end else if (funct6 == 6'b001110) begin
        group = VG_SLIDE1UP;
      end else if (funct6 == 6'b001111) begin
        group = VG_SLIDE1DOWN;
      end else if (funct6 == 6'b010000) begin
        group = (category == 3'b010) ? VG_SCALAR_OUT : VG_SCALAR_IN;
      end else if (funct6 == 6'b010010) begin
        group = VG_EXT;
      end else if (funct6 == 6'b010100) begin
        group = field[4] ? VG_IOTA : VG_MSET;
      end else if (funct6 == 6'b010111) begin
        group = VG_COMPRESS;
      end else if (funct6[5:3] == 3'b011) begin
        group = VG_MASK_LOGIC;
      end else if ((funct6 == 6'b101001) || (funct6 == 6'b101011) ||
                   (funct6 == 6'b101101) || (funct6 == 6'b101111)) begin
        group = VG_MACC;
      end else if (funct6[5:2] == 4'b1100 || funct6[5:2] == 4'b1110) begin
        group = VG_WIDEN;
      end else if (funct6[5:2] == 4'b1101) begin
        group = VG_WIDEN_W;
      end else if (funct6[5:2] == 4'b1111) begin
        group = VG_WMACC;
      end
    end else if (opf) begin
      if ((funct6 == 6'b000001) || (funct6 == 6'b000011) ||
          (funct6 == 6'b000101) || (funct6 == 6'b000111)) begin
        group = VG_RED;
      end else if ((funct6 == 6'b110001) || (funct6 == 6'b110011)) begin
        group = VG_WRED;
      end else if (funct6 == 6'b001110) begin
        group = VG_SLIDE1UP;
      end else if (funct6 == 6'b001111) begin
        group = VG_SLIDE1DOWN;
      end else if (funct6 == 6'b010000) begin
        group = (category == 3'b001) ? VG_SCALAR_OUT : VG_SCALAR_IN;
      end else if (funct6 == 6'b010010) begin
        if (field[4:3] == 2'b01) begin
          group = VG_WIDEN;
        end else if (field[4:3] == 2'b10) begin
          group = VG_NARROW;
        end
      end else if ((funct6 == 6'b011000) || (funct6 == 6'b011001) || (funct6 == 6'b011011) ||
                   (funct6 == 6'b011100) || (funct6 == 6'b011101) || (funct6 == 6'b011111)) begin
        group = VG_CMP;
      end else if (funct6[5:3] == 3'b101) begin
        group = VG_MACC;
      end else if ((funct6 == 6'b110000) || (funct6 == 6'b110010) || (funct6 == 6'b111000)) begin
        group = VG_WIDEN;
      end else if ((funct6 == 6'b110100) || (funct6 == 6'b110110)) begin
        group = VG_WIDEN_W;
      end else if (funct6[5:2] == 4'b1111) begin
        group = VG_WMACC;
      end
    end
    return group;
  endfunction

  // v0 is a data operand of these when vm is 0
  function automatic logic v0_is_data(uop_t u);
    logic [2:0] category;
    logic [5:0] funct6;
    logic       opi;

    category = u.op[8:6];
    funct6   = u.op[5:0];
    opi      = (category == 3'b000) || (category == 3'b011) || (category == 3'b100);
    if (u.cls != CLS_VALU) begin
      return 1'b0;
    end
    if (opi && ((funct6 == 6'b010000) || (funct6 == 6'b010001) ||
                (funct6 == 6'b010010) || (funct6 == 6'b010011) || (funct6 == 6'b010111))) begin
      return 1'b1;
    end
    return (category == 3'b101) && (funct6 == 6'b010111);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
