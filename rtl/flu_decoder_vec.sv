// ============================================================================
// flu_decoder_vec.sv
// Vector configuration, arithmetic and memory decode
// ============================================================================

module flu_decoder_vec
  import flu_pkg::*;
  import flu_decode_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] inst_i,
    output logic        match_o,
    output logic        legal_o,
    output uop_t        uop_o,
    output logic        vset_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Categories by funct3
  // --------------------------------------------------------------------------

  localparam logic [7:0] IVV = 8'b0000_0001;
  localparam logic [7:0] FVV = 8'b0000_0010;
  localparam logic [7:0] MVV = 8'b0000_0100;
  localparam logic [7:0] IVI = 8'b0000_1000;
  localparam logic [7:0] IVX = 8'b0001_0000;
  localparam logic [7:0] FVF = 8'b0010_0000;
  localparam logic [7:0] MVX = 8'b0100_0000;

  localparam logic [2:0] F3Ivv = 3'b000;
  localparam logic [2:0] F3Fvv = 3'b001;
  localparam logic [2:0] F3Mvv = 3'b010;
  localparam logic [2:0] F3Ivi = 3'b011;
  localparam logic [2:0] F3Ivx = 3'b100;
  localparam logic [2:0] F3Fvf = 3'b101;
  localparam logic [2:0] F3Mvx = 3'b110;
  localparam logic [2:0] F3Cfg = 3'b111;

  // Categories in which each funct6 is defined by the V extension 1.0
  function automatic logic [7:0] defined_categories(logic [5:0] funct6);
    unique case (funct6)
      6'b000000: return IVV | IVX | IVI | MVV | FVV | FVF;
      6'b000001: return MVV | FVV;
      6'b000010: return IVV | IVX | MVV | FVV | FVF;
      6'b000011: return IVX | IVI | MVV | FVV;
      6'b000100: return IVV | IVX | MVV | FVV | FVF;
      6'b000101: return IVV | IVX | MVV | FVV;
      6'b000110: return IVV | IVX | MVV | FVV | FVF;
      6'b000111: return IVV | IVX | MVV | FVV;
      6'b001000: return MVV | MVX | FVV | FVF;
      6'b001001: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b001010: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b001011: return IVV | IVX | IVI | MVV | MVX;
      6'b001100: return IVV | IVX | IVI;
      6'b001110: return IVV | IVX | IVI | MVX | FVF;
      6'b001111: return IVX | IVI | MVX | FVF;
      6'b010000: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b010001: return IVV | IVX | IVI;
      6'b010010: return IVV | IVX | MVV | FVV;
      6'b010011: return IVV | IVX | FVV;
      6'b010100: return MVV;
      6'b010111: return IVV | IVX | IVI | MVV | FVF;
      6'b011000: return IVV | IVX | IVI | MVV | FVV | FVF;
      6'b011001: return IVV | IVX | IVI | MVV | FVV | FVF;
      6'b011010: return IVV | IVX | MVV;
      6'b011011: return IVV | IVX | MVV | FVV | FVF;
      6'b011100: return IVV | IVX | IVI | MVV | FVV | FVF;
      6'b011101: return IVV | IVX | IVI | MVV | FVF;
      6'b011110: return IVX | IVI | MVV;
      6'b011111: return IVX | IVI | MVV | FVF;
      6'b100000: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b100001: return IVV | IVX | IVI | MVV | MVX | FVF;
      6'b100010: return IVV | IVX | MVV | MVX;
      6'b100011: return IVV | IVX | MVV | MVX;
      6'b100100: return MVV | MVX | FVV | FVF;
      6'b100101: return IVV | IVX | IVI | MVV | MVX;
      6'b100110: return MVV | MVX;
      6'b100111: return IVV | IVX | IVI | MVV | MVX | FVF;
      6'b101000: return IVV | IVX | IVI | FVV | FVF;
      6'b101001: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b101010: return IVV | IVX | IVI | FVV | FVF;
      6'b101011: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b101100: return IVV | IVX | IVI | FVV | FVF;
      6'b101101: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b101110: return IVV | IVX | IVI | FVV | FVF;
      6'b101111: return IVV | IVX | IVI | MVV | MVX | FVV | FVF;
      6'b110000: return IVV | MVV | MVX | FVV | FVF;
      6'b110001: return IVV | MVV | MVX | FVV;
      6'b110010: return MVV | MVX | FVV | FVF;
      6'b110011: return MVV | MVX | FVV;
      6'b110100: return MVV | MVX | FVV | FVF;
      6'b110101: return MVV | MVX;
      6'b110110: return MVV | MVX | FVV | FVF;
      6'b110111: return MVV | MVX;
      6'b111000: return MVV | MVX | FVV | FVF;
      6'b111010: return MVV | MVX;
      6'b111011: return MVV | MVX;
      6'b111100: return MVV | MVX | FVV | FVF;
      6'b111101: return MVV | MVX | FVV | FVF;
      6'b111110: return MVX | FVV | FVF;
      6'b111111: return MVV | MVX | FVV | FVF;
      default:   return '0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  logic [6:0] opcode;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] rs2;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic       vm;
  logic [2:0] nf;
  logic       mew;
  logic [1:0] mop;
  logic       is_store;

  assign opcode   = inst_i[6:0];
  assign rd       = inst_i[11:7];
  assign rs1      = inst_i[19:15];
  assign rs2      = inst_i[24:20];
  assign funct3   = inst_i[14:12];
  assign funct6   = inst_i[31:26];
  assign vm       = inst_i[25];
  assign nf       = inst_i[31:29];
  assign mew      = inst_i[28];
  assign mop      = inst_i[27:26];
  assign is_store = (opcode == OPC_STORE_FP);

  logic is_opv;
  logic is_vmem;
  logic vector_width;

  assign vector_width = (funct3 == 3'b000) || (funct3 == 3'b101) || (funct3 == 3'b110) ||
                        (funct3 == 3'b111);
  assign is_opv = (opcode == OPC_OP_V);
  assign is_vmem = ((opcode == OPC_LOAD_FP) || (opcode == OPC_STORE_FP)) && vector_width;
  assign match_o = is_opv || is_vmem;

  // --------------------------------------------------------------------------
  // Arithmetic legality
  // --------------------------------------------------------------------------

  logic [7:0] categories;
  logic       defined;
  logic       arith_legal;
  logic       nr_valid;

  assign categories = defined_categories(funct6);
  assign defined    = categories[funct3];
  assign nr_valid   = (rs1 == 5'd0) || (rs1 == 5'd1) || (rs1 == 5'd3) || (rs1 == 5'd7);

  always_comb begin
    arith_legal = defined;

    unique case (funct3)
      F3Ivv, F3Ivx, F3Ivi: begin
        if ((funct6 == 6'b010000 || funct6 == 6'b010010) && vm) arith_legal = 1'b0;
        if (funct6 == 6'b010111 && vm && rs2 != 5'd0) arith_legal = 1'b0;
        if (funct3 == F3Ivi && funct6 == 6'b100111 && (!vm || !nr_valid)) arith_legal = 1'b0;
      end
      F3Mvv: begin
        if (funct6[5:3] == 3'b011 && !vm) arith_legal = 1'b0;
        if (funct6 == 6'b010111 && !vm) arith_legal = 1'b0;
        if (funct6 == 6'b010000) begin
          if (!(rs1 == 5'b00000 || rs1 == 5'b10000 || rs1 == 5'b10001)) arith_legal = 1'b0;
          if (rs1 == 5'b00000 && !vm) arith_legal = 1'b0;
        end
        if (funct6 == 6'b010010 && !(rs1 >= 5'b00010 && rs1 <= 5'b00111)) arith_legal = 1'b0;
        if (funct6 == 6'b010100) begin
          if (!(rs1 == 5'b00001 || rs1 == 5'b00010 || rs1 == 5'b00011 || rs1 == 5'b10000 ||
                rs1 == 5'b10001)) begin
            arith_legal = 1'b0;
          end
          if (rs1 == 5'b10001 && rs2 != 5'd0) arith_legal = 1'b0;
        end
      end
      F3Mvx: begin
        if (funct6 == 6'b010000 && (!vm || rs2 != 5'd0)) arith_legal = 1'b0;
      end
      F3Fvv: begin
        if (funct6 == 6'b010000 && (rs1 != 5'd0 || !vm)) arith_legal = 1'b0;
        if (funct6 == 6'b010010 && (rs1 == 5'b00100 || rs1 == 5'b00101 || rs1 == 5'b01101 ||
                                    rs1[4:3] == 2'b11)) begin
          arith_legal = 1'b0;
        end
        if (funct6 == 6'b010011 && !(rs1 == 5'b00000 || rs1 == 5'b00100 || rs1 == 5'b00101 ||
                                     rs1 == 5'b10000)) begin
          arith_legal = 1'b0;
        end
      end
      F3Fvf: begin
        if (funct6 == 6'b010111 && vm && rs2 != 5'd0) arith_legal = 1'b0;
        if (funct6 == 6'b010000 && (!vm || rs2 != 5'd0)) arith_legal = 1'b0;
      end
      default: arith_legal = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Arithmetic operands
  // --------------------------------------------------------------------------

  logic unary_vs1;
  logic scalar_int_dst;
  logic scalar_fp_dst;
  logic no_vs2;
  logic imm_unsigned;

  assign unary_vs1 = ((funct3 == F3Mvv) &&
                      (funct6 == 6'b010000 || funct6 == 6'b010010 || funct6 == 6'b010100)) ||
                     ((funct3 == F3Fvv) &&
                      (funct6 == 6'b010000 || funct6 == 6'b010010 || funct6 == 6'b010011));

  assign scalar_int_dst = (funct3 == F3Mvv) && (funct6 == 6'b010000);
  assign scalar_fp_dst = (funct3 == F3Fvv) && (funct6 == 6'b010000);

  assign no_vs2 = ((funct6 == 6'b010111) && vm &&
                   (funct3 == F3Ivv || funct3 == F3Ivx || funct3 == F3Ivi || funct3 == F3Fvf)) ||
                  ((funct6 == 6'b010000) && (funct3 == F3Mvx || funct3 == F3Fvf)) ||
                  ((funct3 == F3Mvv) && (funct6 == 6'b010100) && (rs1 == 5'b10001));

  assign imm_unsigned = (funct6 == 6'b001100) || (funct6 == 6'b001110) ||
                        (funct6 == 6'b001111) || (funct6 == 6'b100101) ||
                        (funct6 == 6'b100111) || (funct6[5:3] == 3'b101);

  // --------------------------------------------------------------------------
  // Memory legality
  // --------------------------------------------------------------------------

  logic mem_legal;
  logic nf_whole;

  assign nf_whole = (nf == 3'd0) || (nf == 3'd1) || (nf == 3'd3) || (nf == 3'd7);

  always_comb begin
    mem_legal = !mew;
    if (mop == 2'b00) begin
      unique case (rs2)
        5'b00000: ;
        5'b01000: if (!vm || !nf_whole || (is_store && funct3 != 3'b000)) mem_legal = 1'b0;
        5'b01011: if (!vm || nf != 3'd0 || funct3 != 3'b000) mem_legal = 1'b0;
        5'b10000: if (is_store) mem_legal = 1'b0;
        default:  mem_legal = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Uop
  // --------------------------------------------------------------------------

  always_comb begin
    uop_o           = '0;
    legal_o         = 1'b0;
    vset_o          = 1'b0;
    uop_o.crack_cnt = CrackWidth'(1);
    uop_o.last      = 1'b1;

    if (is_opv && funct3 == F3Cfg) begin
      uop_o.cls = CLS_VSET;
      uop_o.dst = reg_int(rd);
      vset_o    = 1'b1;
      if (!inst_i[31]) begin
        legal_o      = 1'b1;
        uop_o.op     = OP_VSETVLI;
        uop_o.src[0] = reg_int(rs1);
        uop_o.imm    = {21'b0, inst_i[30:20]};
      end else if (inst_i[30]) begin
        legal_o   = 1'b1;
        uop_o.op  = OP_VSETIVLI;
        uop_o.imm = {17'b0, rs1, inst_i[29:20]};
      end else begin
        legal_o      = (inst_i[29:25] == 5'd0);
        uop_o.op     = OP_VSETVL;
        uop_o.src[0] = reg_int(rs1);
        uop_o.src[1] = reg_int(rs2);
      end
    end else if (is_opv) begin
      legal_o    = arith_legal;
      uop_o.cls  = CLS_VALU;
      uop_o.op   = {1'b0, funct3, funct6};
      uop_o.vec.vm = vm;

      if (scalar_int_dst) begin
        uop_o.dst = reg_int(rd);
      end else if (scalar_fp_dst) begin
        uop_o.dst = reg_fp(rd);
      end else begin
        uop_o.dst    = reg_vec(rd);
        uop_o.src[2] = reg_vec(rd);
      end

      unique case (funct3)
        F3Ivx, F3Mvx: uop_o.src[0] = reg_int(rs1);
        F3Fvf:        uop_o.src[0] = reg_fp(rs1);
        F3Ivi:        uop_o.src[0] = RegNone;
        default:      uop_o.src[0] = unary_vs1 ? RegNone : reg_vec(rs1);
      endcase

      uop_o.src[1] = no_vs2 ? RegNone : reg_vec(rs2);

      if (funct3 == F3Ivi && !imm_unsigned) begin
        uop_o.imm = {{27{rs1[4]}}, rs1};
      end else begin
        uop_o.imm = {27'b0, rs1};
      end
    end else if (is_vmem) begin
      legal_o       = mem_legal;
      uop_o.cls     = CLS_VMEM;
      uop_o.op      = {2'b00, is_store, mop, (mop == 2'b00) ? rs2 : 5'd0};
      uop_o.vec.vm  = vm;
      uop_o.vec.nf  = nf;
      uop_o.vec.eew = funct3;
      uop_o.src[0]  = reg_int(rs1);

      unique case (mop)
        2'b10: uop_o.src[1] = reg_int(rs2);
        2'b01, 2'b11: uop_o.src[1] = reg_vec(rs2);
        default: uop_o.src[1] = RegNone;
      endcase

      uop_o.src[2] = reg_vec(rd);
      if (!is_store) uop_o.dst = reg_vec(rd);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(VecLegalOnlyOnMatch_A, legal_o |-> match_o)
  `FLU_ASSERT(VecSetClass_A, vset_o |-> (uop_o.cls == CLS_VSET))

endmodule
