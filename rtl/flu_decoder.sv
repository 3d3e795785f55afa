// ============================================================================
// flu_decoder.sv
// One RV64GCV instruction slot to one uop
// ============================================================================

module flu_decoder
  import flu_pkg::*;
  import flu_decode_pkg::*;
  import flu_seq_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  inst_slot_t   slot_i,
    input  priv_e        priv_i,
    output dec_uop_t     dec_o,
    output dec_cf_info_t cf_info_o
);

  `include "flu_assert.svh"

  // Prediction is checked by the decode stage
  logic unused_prediction;

  assign unused_prediction = slot_i.pred_taken ^ slot_i.end_split;

  // --------------------------------------------------------------------------
  // Expansion
  // --------------------------------------------------------------------------

  logic [31:0] rvc_inst;
  logic        rvc_illegal;
  logic [31:0] inst;

  flu_rvc_expand u_rvc_expand (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .parcel_i (slot_i.inst[15:0]),
      .inst_o   (rvc_inst),
      .illegal_o(rvc_illegal)
  );

  assign inst = slot_i.rvc ? rvc_inst : slot_i.inst;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  logic [ 6:0] opcode;
  logic [ 4:0] rd;
  logic [ 4:0] rs1;
  logic [ 4:0] rs2;
  logic [ 4:0] rs3;
  logic [ 2:0] funct3;
  logic [ 6:0] funct7;
  logic [ 4:0] funct5;
  logic [ 1:0] fmt;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  assign opcode = inst[6:0];
  assign rd     = inst[11:7];
  assign rs1    = inst[19:15];
  assign rs2    = inst[24:20];
  assign rs3    = inst[31:27];
  assign funct3 = inst[14:12];
  assign funct7 = inst[31:25];
  assign funct5 = inst[31:27];
  assign fmt    = inst[26:25];

  assign imm_i  = {{20{inst[31]}}, inst[31:20]};
  assign imm_s  = {{20{inst[31]}}, inst[31:25], inst[11:7]};
  assign imm_b  = {{19{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
  assign imm_u  = {inst[31:12], 12'b0};
  assign imm_j  = {{11{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};

  // Rounding modes 101 and 110 are reserved
  logic rm_valid;
  logic fmt_valid;

  assign rm_valid  = (funct3 != 3'b101) && (funct3 != 3'b110);
  assign fmt_valid = !fmt[1];

  // --------------------------------------------------------------------------
  // Vector decode
  // --------------------------------------------------------------------------

  logic vec_match;
  logic vec_legal;
  uop_t vec_uop;
  logic vec_set;

  // Vector encodings have no compressed form, and the raw parcel of a
  // compressed slot never carries a full vector opcode, so the vector
  // decoder reads the raw encoding and stays off the expander's path
  flu_decoder_vec u_decoder_vec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inst_i (slot_i.inst),
      .match_o(vec_match),
      .legal_o(vec_legal),
      .uop_o  (vec_uop),
      .vset_o (vec_set)
  );

  // --------------------------------------------------------------------------
  // Scalar decode
  // --------------------------------------------------------------------------

  uop_t scalar;
  logic scalar_legal;
  logic rom;

  always_comb begin
    scalar           = '0;
    scalar_legal     = 1'b0;
    rom              = 1'b0;
    scalar.crack_cnt = CrackWidth'(1);
    scalar.last      = 1'b1;

    unique case (opcode)
      // Integer register-immediate
      OPC_OP_IMM: begin
        scalar_legal  = 1'b1;
        scalar.cls    = CLS_ALU;
        scalar.dst    = reg_int(rd);
        scalar.src[0] = reg_int(rs1);
        scalar.imm    = imm_i;
        unique case (funct3)
          3'b000: scalar.op = OP_ADD;
          3'b010: scalar.op = OP_SLT;
          3'b011: scalar.op = OP_SLTU;
          3'b100: scalar.op = OP_XOR;
          3'b110: scalar.op = OP_OR;
          3'b111: scalar.op = OP_AND;
          3'b001: begin
            scalar.op    = OP_SLL;
            scalar.imm   = {26'b0, inst[25:20]};
            scalar_legal = (inst[31:26] == 6'b000000);
          end
          default: begin
            scalar.op    = inst[30] ? OP_SRA : OP_SRL;
            scalar.imm   = {26'b0, inst[25:20]};
            scalar_legal = (inst[31] == 1'b0) && (inst[29:26] == 4'b0000);
          end
        endcase
      end

      OPC_OP_IMM_32: begin
        scalar.cls    = CLS_ALU;
        scalar.dst    = reg_int(rd);
        scalar.src[0] = reg_int(rs1);
        unique case (funct3)
          3'b000: begin
            scalar.op    = OP_ADDW;
            scalar.imm   = imm_i;
            scalar_legal = 1'b1;
          end
          3'b001: begin
            scalar.op    = OP_SLLW;
            scalar.imm   = {27'b0, inst[24:20]};
            scalar_legal = (funct7 == 7'b0000000);
          end
          3'b101: begin
            scalar.op    = inst[30] ? OP_SRAW : OP_SRLW;
            scalar.imm   = {27'b0, inst[24:20]};
            scalar_legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
          end
          default: scalar_legal = 1'b0;
        endcase
      end

      OPC_LUI, OPC_AUIPC: begin
        scalar_legal = 1'b1;
        scalar.cls   = CLS_ALU;
        scalar.op    = (opcode == OPC_LUI) ? OP_LUI : OP_AUIPC;
        scalar.dst   = reg_int(rd);
        scalar.imm   = imm_u;
      end

      // Integer register-register
      OPC_OP: begin
        scalar.dst    = reg_int(rd);
        scalar.src[0] = reg_int(rs1);
        scalar.src[1] = reg_int(rs2);
        scalar.cls    = CLS_ALU;
        unique case (funct7)
          7'b0000000: begin
            scalar_legal = 1'b1;
            unique case (funct3)
              3'b000:  scalar.op = OP_ADD;
              3'b001:  scalar.op = OP_SLL;
              3'b010:  scalar.op = OP_SLT;
              3'b011:  scalar.op = OP_SLTU;
              3'b100:  scalar.op = OP_XOR;
              3'b101:  scalar.op = OP_SRL;
              3'b110:  scalar.op = OP_OR;
              default: scalar.op = OP_AND;
            endcase
          end
          7'b0100000: begin
            scalar_legal = (funct3 == 3'b000) || (funct3 == 3'b101);
            scalar.op    = (funct3 == 3'b000) ? OP_SUB : OP_SRA;
          end
          7'b0000001: begin
            scalar_legal = 1'b1;
            scalar.cls   = funct3[2] ? CLS_DIV : CLS_MUL;
            scalar.op    = {7'b0, funct3};
          end
          default: scalar_legal = 1'b0;
        endcase
      end

      OPC_OP_32: begin
        scalar.dst    = reg_int(rd);
        scalar.src[0] = reg_int(rs1);
        scalar.src[1] = reg_int(rs2);
        scalar.cls    = CLS_ALU;
        unique case (funct7)
          7'b0000000: begin
            scalar_legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
            unique case (funct3)
              3'b000:  scalar.op = OP_ADDW;
              3'b001:  scalar.op = OP_SLLW;
              default: scalar.op = OP_SRLW;
            endcase
          end
          7'b0100000: begin
            scalar_legal = (funct3 == 3'b000) || (funct3 == 3'b101);
            scalar.op    = (funct3 == 3'b000) ? OP_SUBW : OP_SRAW;
          end
          7'b0000001: begin
            scalar_legal = (funct3 == 3'b000) || funct3[2];
            scalar.cls   = funct3[2] ? CLS_DIV : CLS_MUL;
            scalar.op    = OP_MULDIV_WORD | {7'b0, funct3};
          end
          default: scalar_legal = 1'b0;
        endcase
      end

      // Control transfers
      OPC_BRANCH: begin
        scalar_legal  = (funct3[2:1] != 2'b01);
        scalar.cls    = CLS_BRANCH;
        scalar.op     = {7'b0, funct3};
        scalar.src[0] = reg_int(rs1);
        scalar.src[1] = reg_int(rs2);
        scalar.imm    = imm_b;
        scalar.cf     = CF_BRANCH;
      end

      OPC_JAL: begin
        scalar_legal = 1'b1;
        scalar.cls   = CLS_JUMP;
        scalar.op    = OP_JAL;
        scalar.dst   = reg_int(rd);
        scalar.imm   = imm_j;
        scalar.cf    = (rd == 5'd1 || rd == 5'd5) ? CF_CALL : CF_JUMP;
      end

      OPC_JALR: begin
        scalar_legal  = (funct3 == 3'b000);
        scalar.cls    = CLS_JUMP;
        scalar.op     = OP_JALR;
        scalar.dst    = reg_int(rd);
        scalar.src[0] = reg_int(rs1);
        scalar.imm    = imm_i;
        if (rd == 5'd1 || rd == 5'd5) begin
          scalar.cf = CF_IND_CALL;
        end else if (rd == 5'd0 && (rs1 == 5'd1 || rs1 == 5'd5)) begin
          scalar.cf = CF_RET;
        end else begin
          scalar.cf = CF_IND;
        end
      end

      // Memory
      OPC_LOAD: begin
        scalar_legal  = (funct3 != 3'b111);
        scalar.cls    = CLS_LOAD;
        scalar.op     = {7'b0, funct3};
        scalar.dst    = reg_int(rd);
        scalar.src[0] = reg_int(rs1);
        scalar.imm    = imm_i;
      end

      OPC_STORE: begin
        scalar_legal  = !funct3[2];
        scalar.cls    = CLS_STORE;
        scalar.op     = {7'b0, funct3};
        scalar.src[0] = reg_int(rs1);
        scalar.src[1] = reg_int(rs2);
        scalar.imm    = imm_s;
      end

      OPC_LOAD_FP: begin
        scalar_legal  = (funct3 == 3'b010) || (funct3 == 3'b011);
        scalar.cls    = CLS_LOAD;
        scalar.op     = OP_MEM_FP | {7'b0, funct3};
        scalar.dst    = reg_fp(rd);
        scalar.src[0] = reg_int(rs1);
        scalar.imm    = imm_i;
      end

      OPC_STORE_FP: begin
        scalar_legal  = (funct3 == 3'b010) || (funct3 == 3'b011);
        scalar.cls    = CLS_STORE;
        scalar.op     = OP_MEM_FP | {7'b0, funct3};
        scalar.src[0] = reg_int(rs1);
        scalar.src[1] = reg_fp(rs2);
        scalar.imm    = imm_s;
      end

      OPC_AMO: begin
        scalar.cls    = CLS_AMO;
        scalar.op     = {inst[26], inst[25], funct5, funct3};
        scalar.dst    = reg_int(rd);
        scalar.src[0] = reg_int(rs1);
        scalar.src[1] = reg_int(rs2);
        if (funct3 == 3'b010 || funct3 == 3'b011) begin
          unique case (funct5)
            5'b00010: scalar_legal = (rs2 == 5'd0);
            5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100,
            5'b11000, 5'b11100:
            scalar_legal = 1'b1;
            default: scalar_legal = 1'b0;
          endcase
        end
      end

      // System and fences
      OPC_MISC_MEM: begin
        scalar.cls = CLS_SYSTEM;
        if (funct3 == 3'b000) begin
          scalar_legal = 1'b1;
          scalar.op    = OP_FENCE;
          scalar.imm   = {20'b0, inst[31:20]};
        end else if (funct3 == 3'b001) begin
          scalar_legal = 1'b1;
          scalar.op    = OP_FENCE_I;
          rom          = 1'b1;
        end
      end

      OPC_SYSTEM: begin
        scalar.cls = CLS_SYSTEM;
        rom        = 1'b1;
        if (funct3 == 3'b000) begin
          unique case (inst)
            32'h0000_0073: begin
              scalar_legal = 1'b1;
              scalar.op    = OP_ECALL;
            end
            32'h0010_0073: begin
              scalar_legal = 1'b1;
              scalar.op    = OP_EBREAK;
            end
            32'h1020_0073: begin
              scalar_legal = 1'b1;
              scalar.op    = OP_SRET;
            end
            32'h3020_0073: begin
              scalar_legal = 1'b1;
              scalar.op    = OP_MRET;
            end
            32'h1050_0073: begin
              scalar_legal = 1'b1;
              scalar.op    = OP_WFI;
            end
            default: begin
              scalar_legal  = (funct7 == 7'b0001001) && (rd == 5'd0);
              scalar.op     = OP_SFENCE_VMA;
              scalar.src[0] = reg_int(rs1);
              scalar.src[1] = reg_int(rs2);
            end
          endcase
        end else begin
          scalar_legal  = (funct3 != 3'b100);
          scalar.op     = {7'b0, funct3};
          scalar.dst    = reg_int(rd);
          scalar.src[0] = funct3[2] ? RegNone : reg_int(rs1);
          scalar.imm    = {15'b0, rs1, inst[31:20]};
        end
      end

      // Floating point
      OPC_OP_FP: begin
        scalar.cls    = CLS_FPU;
        scalar.op     = {3'b0, funct7};
        scalar.rm     = funct3;
        scalar.imm    = {27'b0, rs2};
        scalar.dst    = reg_fp(rd);
        scalar.src[0] = reg_fp(rs1);
        unique case (funct5)
          5'b00000, 5'b00001, 5'b00010: begin
            scalar_legal  = rm_valid;
            scalar.src[1] = reg_fp(rs2);
          end
          5'b00011: begin
            scalar_legal  = rm_valid;
            scalar.cls    = CLS_FDIV;
            scalar.src[1] = reg_fp(rs2);
          end
          5'b01011: begin
            scalar_legal = rm_valid && (rs2 == 5'd0);
            scalar.cls   = CLS_FDIV;
          end
          5'b00100: begin
            scalar_legal  = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            scalar.src[1] = reg_fp(rs2);
          end
          5'b00101: begin
            scalar_legal  = (funct3 == 3'b000) || (funct3 == 3'b001);
            scalar.src[1] = reg_fp(rs2);
          end
          5'b01000: begin
            scalar_legal = rm_valid && (rs2 == {4'b0000, !fmt[0]});
          end
          5'b10100: begin
            scalar_legal  = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            scalar.dst    = reg_int(rd);
            scalar.src[1] = reg_fp(rs2);
          end
          5'b11000: begin
            scalar_legal = rm_valid && (rs2[4:2] == 3'b000);
            scalar.dst   = reg_int(rd);
          end
          5'b11010: begin
            scalar_legal  = rm_valid && (rs2[4:2] == 3'b000);
            scalar.src[0] = reg_int(rs1);
          end
          5'b11100: begin
            scalar_legal = (rs2 == 5'd0) && ((funct3 == 3'b000) || (funct3 == 3'b001));
            scalar.dst   = reg_int(rd);
            if (funct3 == 3'b000) scalar.op = OP_FMV_X | {3'b0, funct7};
          end
          5'b11110: begin
            scalar_legal  = (rs2 == 5'd0) && (funct3 == 3'b000);
            scalar.src[0] = reg_int(rs1);
          end
          default: scalar_legal = 1'b0;
        endcase
        scalar_legal = scalar_legal && fmt_valid;
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        scalar_legal  = rm_valid && fmt_valid;
        scalar.cls    = CLS_FPU;
        scalar.op     = OP_FMA | {6'b0, opcode[3:2], fmt};
        scalar.rm     = funct3;
        scalar.imm    = {27'b0, rs2};
        scalar.dst    = reg_fp(rd);
        scalar.src[0] = reg_fp(rs1);
        scalar.src[1] = reg_fp(rs2);
        scalar.src[2] = reg_fp(rs3);
      end

      default: scalar_legal = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Result select
  // --------------------------------------------------------------------------

  logic priv_illegal;
  logic legal;
  uop_t uop;

  // Read from the raw encoding, because no compressed form is subject to a
  // privilege rule
  flu_decode_priv u_priv (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .inst_i   (slot_i.inst),
      .rvc_i    (slot_i.rvc),
      .priv_i   (priv_i),
      .illegal_o(priv_illegal)
  );

  // Encodings with inst[4:2] = 111 are 48 bits or longer. No major opcode
  // case above matches them, so they decode as illegal.
  assign legal = slot_i.rvc ? (!rvc_illegal && (vec_match ? vec_legal : scalar_legal)) :
                              (vec_match ? vec_legal : scalar_legal) && !priv_illegal;

  always_comb begin
    uop = vec_match ? vec_uop : scalar;

    if (slot_i.fault != FF_NONE) begin
      uop           = '0;
      uop.cls       = CLS_FAULT;
      uop.op        = (slot_i.fault == FF_PAGE_FAULT) ? OP_FAULT_FETCH_PAGE : OP_FAULT_FETCH_ACCESS;
      uop.tval_sel  = slot_i.fault_next_page ? TVAL_NEXT_PAGE : TVAL_PC;
      uop.crack_cnt = CrackWidth'(1);
      uop.last      = 1'b1;
    end else if (!legal) begin
      uop           = '0;
      uop.cls       = CLS_FAULT;
      uop.op        = OP_FAULT_ILLEGAL;
      uop.imm       = slot_i.rvc ? {16'b0, slot_i.inst[15:0]} : slot_i.inst;
      uop.tval_sel  = TVAL_ENCODING;
      uop.crack_cnt = CrackWidth'(1);
      uop.last      = 1'b1;
    end

    uop.offset   = slot_i.offset;
    uop.len32    = !slot_i.rvc;
    uop.mf_store = (uop.cls == CLS_STORE);
  end

  // --------------------------------------------------------------------------
  // Crack class
  // --------------------------------------------------------------------------

  // Found from the vector decoder's uop in parallel with the result select,
  // and zero for every uop that is neither cracked nor a vector configuration
  crack_class_t crack_class;

  flu_seq_class u_class (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .uop_i  (vec_uop),
      .rom_i  (!vec_match && rom),
      .class_o(crack_class)
  );

  // A vector match is never compressed, so its legality skips the expander
  // and the scalar decode
  logic good;
  logic vec_good;

  assign good            = (slot_i.fault == FF_NONE) && legal;
  assign vec_good        = (slot_i.fault == FF_NONE) && vec_match && vec_legal && !priv_illegal;

  assign dec_o.uop       = uop;
  assign dec_o.ftq       = slot_i.ftq;
  assign dec_o.entry_end = slot_i.entry_end;
  assign dec_o.rom       = good && !vec_match && rom;
  assign dec_o.vec_crack = vec_good && !vec_set;
  assign dec_o.vset      = vec_good && vec_set;
  assign dec_o.crack     = (dec_o.rom || vec_good) ? crack_class : '0;

  // --------------------------------------------------------------------------
  // Direct target
  // --------------------------------------------------------------------------

  // The offset is taken from the raw encoding rather than the expanded one
  // so that the target adder starts early in the cycle.
  logic   [12:2] parcel;
  logic   [20:0] rvc_offset;
  logic   [20:0] full_offset;
  logic   [20:0] offset_raw;
  vaddr_t        offset_ext;
  vaddr_t        pc;
  vaddr_t        expected;

  assign parcel = slot_i.inst[12:2];

  always_comb begin
    if (slot_i.inst[14]) begin
      rvc_offset = 21'(signed'({
        parcel[12], parcel[6:5], parcel[2], parcel[11:10], parcel[4:3], 1'b0
      }));
    end else begin
      rvc_offset = 21'(signed'({
        parcel[12],
        parcel[8],
        parcel[10:9],
        parcel[6],
        parcel[7],
        parcel[2],
        parcel[11],
        parcel[5:3],
        1'b0
      }));
    end
    if (slot_i.inst[3]) begin
      full_offset = {
        slot_i.inst[31], slot_i.inst[19:12], slot_i.inst[20], slot_i.inst[30:21], 1'b0
      };
    end else begin
      full_offset = 21'(signed'({
        slot_i.inst[31], slot_i.inst[7], slot_i.inst[30:25], slot_i.inst[11:8], 1'b0
      }));
    end
  end

  assign offset_raw = slot_i.rvc ? rvc_offset : full_offset;

  assign offset_ext = VaWidth'(signed'(offset_raw));
  assign pc         = slot_i.pc;
  assign expected   = slot_i.pred_target;

  // Carry-free test of pc + offset == expected, off the adder's path
  vaddr_t sum_half;
  vaddr_t carry_need;

  assign sum_half   = pc ^ offset_ext ^ expected;
  assign carry_need = ((pc & offset_ext) | ((pc ^ offset_ext) & ~expected)) << 1;

  // Target as a carry select. The offset spans 21 bits, so the bits above
  // them are the PC's, one more or one less, formed beside the low add. The
  // two neighbours are written as prefix masks rather than adds, so that
  // synthesis cannot share one adder behind the select.
  localparam int unsigned OffsetBits = 21;
  localparam int unsigned HighBits = VaWidth - OffsetBits;

  // Both offset forms are added, and the compressed flag picks a target
  // last, because it fans out to every offset bit and would otherwise
  // start the add late.
  localparam int unsigned Forms = 2;
  localparam int unsigned FullForm = 0;
  localparam int unsigned RvcForm = 1;

  logic [OffsetBits-1:0] form_offset[Forms];
  logic [  OffsetBits:0] form_low   [Forms];
  logic [  HighBits-1:0] form_high  [Forms];
  logic [  HighBits-1:0] pc_high;
  logic [  HighBits-1:0] low_ones;
  logic [  HighBits-1:0] low_zeros;
  logic [OffsetBits-1:0] target_low;
  logic [  HighBits-1:0] target_high;

  assign form_offset[FullForm] = full_offset;
  assign form_offset[RvcForm]  = rvc_offset;
  assign pc_high               = pc[VaWidth-1:OffsetBits];

  assign low_ones[0]  = 1'b1;
  assign low_zeros[0] = 1'b1;

  for (genvar i = 1; i < HighBits; i++) begin : g_high_mask
    assign low_ones[i]  = &pc_high[i-1:0];
    assign low_zeros[i] = ~|pc_high[i-1:0];
  end

  for (genvar form = 0; form < Forms; form++) begin : g_form
    assign form_low[form] = {1'b0, pc[OffsetBits-1:0]} + {1'b0, form_offset[form]};

    always_comb begin
      form_high[form] = pc_high;
      if (form_low[form][OffsetBits] && !form_offset[form][OffsetBits-1]) begin
        form_high[form] = pc_high ^ low_ones;
      end else if (!form_low[form][OffsetBits] && form_offset[form][OffsetBits-1]) begin
        form_high[form] = pc_high ^ low_zeros;
      end
    end
  end

  assign target_low  = slot_i.rvc ? form_low[RvcForm][OffsetBits-1:0] :
                                    form_low[FullForm][OffsetBits-1:0];
  assign target_high = slot_i.rvc ? form_high[RvcForm] : form_high[FullForm];

  // Legal control transfers found from the encoding alone, so that the
  // early redirect does not wait for the legality of the whole decode. Each
  // of these encodings is legal exactly when the field checks below hold.
  logic fetched;
  logic raw_jal;
  logic raw_branch;
  logic raw_jalr;
  logic is_jal;
  logic is_branch;

  assign fetched = (slot_i.fault == FF_NONE);

  always_comb begin
    if (slot_i.rvc) begin
      raw_jal = (slot_i.inst[1:0] == 2'b01) && (slot_i.inst[15:13] == 3'b101);
      raw_branch = (slot_i.inst[1:0] == 2'b01) && (slot_i.inst[15:14] == 2'b11);
      raw_jalr   = (slot_i.inst[1:0] == 2'b10) && (slot_i.inst[15:13] == 3'b100) &&
          (slot_i.inst[6:2] == 5'd0) && (slot_i.inst[11:7] != 5'd0);
    end else begin
      raw_jal    = (opcode == OPC_JAL);
      raw_branch = (opcode == OPC_BRANCH) && (funct3[2:1] != 2'b01);
      raw_jalr   = (opcode == OPC_JALR) && (funct3 == 3'b000);
    end
  end

  assign is_jal                 = fetched && raw_jal;
  assign is_branch              = fetched && raw_branch;

  assign cf_info_o.transfer     = fetched && (raw_jal || raw_branch || raw_jalr);
  assign cf_info_o.direct       = is_jal || is_branch;
  assign cf_info_o.jump         = is_jal;
  assign cf_info_o.target_match = (sum_half == carry_need);
  assign cf_info_o.target       = {target_high, target_low};
  assign cf_info_o.next_pc      = pc + (slot_i.rvc ? VaWidth'(2) : VaWidth'(4));
  assign cf_info_o.end_parcel   = parcel_t'(slot_i.offset) + parcel_t'(!slot_i.rvc);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(DecoderRomIsSystem_A, dec_o.rom |-> (dec_o.uop.cls == CLS_SYSTEM))
  `FLU_ASSERT(DecoderStoreFused_A, (dec_o.uop.cls == CLS_STORE) |-> dec_o.uop.mf_store)
  `FLU_ASSERT(DecoderCrackClass_A, dec_o.vec_crack |-> (dec_o.uop.cls inside {CLS_VALU, CLS_VMEM}))
  `FLU_ASSERT(DecoderTargetSum_A, !$isunknown({pc, offset_raw})
                                  |-> (cf_info_o.target == pc + offset_ext))
  `FLU_ASSERT(DecoderVecGood_A, vec_good == (good && vec_match))
  `FLU_ASSERT(DecoderVecRaw_A, vec_match |-> !slot_i.rvc)
  `FLU_ASSERT(DecoderFaultNoCf_A, (dec_o.uop.cls == CLS_FAULT) |-> (dec_o.uop.cf == CF_NONE))
  `FLU_ASSERT(DecoderRawTransfer_A, !$isunknown(slot_i)
                                    |-> (cf_info_o.transfer == (dec_o.uop.cf != CF_NONE)))
  `FLU_ASSERT(DecoderRawJump_A,
              !$isunknown(slot_i)
              |-> (cf_info_o.jump == (good && (uop.cls == CLS_JUMP) && (uop.op == OP_JAL))))

endmodule
