// ============================================================================
// flu_ref_model.sv
// Transaction-level model of decode, cracking, fusion and stack tracking
// ============================================================================

package flu_ref_model_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Vector arithmetic legality by funct6
  // --------------------------------------------------------------------------

  // Bits per funct6: [0] OPI V, [1] OPI X, [2] OPI I, [3] OPM V, [4] OPM X,
  // [5] OPF V, [6] OPF F
  localparam logic [6:0] VLegal [64] = '{
    7'b1101111, 7'b0101000, 7'b1101011, 7'b0101110,  // 000000 .. 000011
    7'b1101011, 7'b0101011, 7'b1101011, 7'b0101011,  // 000100 .. 000111
    7'b1111000, 7'b1111111, 7'b1111111, 7'b0011111,  // 001000 .. 001011
    7'b0000111, 7'b0000000, 7'b1010111, 7'b1010110,  // 001100 .. 001111
    7'b1111111, 7'b0000111, 7'b0101011, 7'b0100011,  // 010000 .. 010011
    7'b0001000, 7'b0000000, 7'b0000000, 7'b1001111,  // 010100 .. 010111
    7'b1101111, 7'b1101111, 7'b0001011, 7'b1101011,  // 011000 .. 011011
    7'b1101111, 7'b1001111, 7'b0001110, 7'b1001110,  // 011100 .. 011111
    7'b1111111, 7'b1011111, 7'b0011011, 7'b0011011,  // 100000 .. 100011
    7'b1111000, 7'b0011111, 7'b0011000, 7'b1011111,  // 100100 .. 100111
    7'b1100111, 7'b1111111, 7'b1100111, 7'b1111111,  // 101000 .. 101011
    7'b1100111, 7'b1111111, 7'b1100111, 7'b1111111,  // 101100 .. 101111
    7'b1111001, 7'b0111001, 7'b1111000, 7'b0111000,  // 110000 .. 110011
    7'b1111000, 7'b0011000, 7'b1111000, 7'b0011000,  // 110100 .. 110111
    7'b1111000, 7'b0000000, 7'b0011000, 7'b0011000,  // 111000 .. 111011
    7'b1111000, 7'b1111000, 7'b1110000, 7'b1111000   // 111100 .. 111111
  };

  // Merge uop of a split vector operation
  localparam logic [OpWidth-1:0] OpVseqMerge = 10'h200;

  // Zero uop of a masked floating-point multiply-add
  localparam logic [OpWidth-1:0] OpVseqZero  = 10'h201;

  // Privilege rules that make a SYSTEM encoding illegal
  localparam int PrivRuleMret     = 0;
  localparam int PrivRuleSret     = 1;
  localparam int PrivRuleWfi      = 2;
  localparam int PrivRuleSfence   = 3;
  localparam int PrivRuleCsrLevel = 4;
  localparam int PrivRuleReadOnly = 5;
  localparam int PrivRules        = 6;

  typedef enum int {
    VG_PLAIN,
    VG_MACC,
    VG_WIDEN,
    VG_WIDEN_W,
    VG_WMACC,
    VG_NARROW,
    VG_EXT,
    VG_CMP,
    VG_RED,
    VG_MASK_LOGIC,
    VG_SCALAR_OUT,
    VG_SCALAR_IN,
    VG_MSET,
    VG_IOTA,
    VG_GATHER,
    VG_GATHER16,
    VG_SLIDEUP,
    VG_SLIDEDOWN,
    VG_SLIDE1UP,
    VG_SLIDE1DOWN,
    VG_COMPRESS,
    VG_WHOLE_MOVE
  } vgroup_e;

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  class flu_ref_model;

    bit fusion_on     = 0;
    bit sp_tracker_on = 0;

    // Static privilege checks at the privilege of the last trap-and-redirect
    // transfer, and the rule that the last expand applied
    bit          priv_checks_on = 0;
    int unsigned priv           = 3;
    int          priv_rule      = -1;

    // ------------------------------------------------------------------------
    // Operand helpers
    // ------------------------------------------------------------------------

    static function reg_t int_reg(logic [4:0] index);
      reg_t r;
      r = '0;
      if (index != 5'd0) begin
        r.rclass = RC_INT;
        r.idx    = {1'b0, index};
      end
      return r;
    endfunction

    static function reg_t fp_reg(logic [4:0] index);
      reg_t r;
      r.rclass = RC_FP;
      r.idx    = {1'b0, index};
      return r;
    endfunction

    static function reg_t vec_reg(logic [4:0] index);
      reg_t r;
      r.rclass = RC_VEC;
      r.idx    = {1'b0, index};
      return r;
    endfunction

    static function logic [31:0] imm_i(logic [31:0] inst);
      return {{20{inst[31]}}, inst[31:20]};
    endfunction

    static function logic [31:0] imm_s(logic [31:0] inst);
      return {{20{inst[31]}}, inst[31:25], inst[11:7]};
    endfunction

    static function logic [31:0] imm_b(logic [31:0] inst);
      return {{19{inst[31]}}, inst[31], inst[7], inst[30:25], inst[11:8], 1'b0};
    endfunction

    static function logic [31:0] imm_u(logic [31:0] inst);
      return {inst[31:12], 12'h0};
    endfunction

    static function logic [31:0] imm_j(logic [31:0] inst);
      return {{11{inst[31]}}, inst[31], inst[19:12], inst[20], inst[30:21], 1'b0};
    endfunction

    static function bit is_link(logic [4:0] index);
      return index == 5'd1 || index == 5'd5;
    endfunction

    // Parcel offset of an instruction in its entry's window; a 32-bit
    // instruction starting at the last parcel belongs to the next window.
    static function offset_t offset_of(logic [63:0] pc, bit len32);
      if (len32 && pc[WindowLsb-1:1] == ParcelWidth'(Parcels - 1)) return offset_t'(-1);
      return offset_t'({1'b0, pc[WindowLsb-1:1]});
    endfunction

    static function uop_t blank_uop(logic [63:0] pc, bit len32);
      uop_t u;
      u           = '0;
      u.offset    = offset_of(pc, len32);
      u.len32     = len32;
      u.crack_cnt = CrackWidth'(1);
      u.last      = 1'b1;
      return u;
    endfunction

    static function uop_t fault_uop(logic [31:0] encoding, logic [63:0] pc, bit len32);
      uop_t u;
      u          = blank_uop(pc, len32);
      u.cls      = CLS_FAULT;
      u.op       = OP_FAULT_ILLEGAL;
      u.imm      = len32 ? encoding : {16'h0, encoding[15:0]};
      u.tval_sel = TVAL_ENCODING;
      return u;
    endfunction

    // Fetch fault uop of a slot; next_page for the second half of a
    // straddling instruction
    static function uop_t fetch_fault_uop(logic [63:0] pc, bit len32, bit page_fault, bit next_page);
      uop_t u;
      u          = blank_uop(pc, len32);
      u.cls      = CLS_FAULT;
      u.op       = page_fault ? OP_FAULT_FETCH_PAGE : OP_FAULT_FETCH_ACCESS;
      u.tval_sel = next_page ? TVAL_NEXT_PAGE : TVAL_PC;
      return u;
    endfunction

    // ------------------------------------------------------------------------
    // Compressed expansion
    // ------------------------------------------------------------------------

    static function bit expand_rvc(logic [15:0] c, output logic [31:0] inst);
      logic [4:0]  rd;
      logic [4:0]  rs2;
      logic [4:0]  rdp;
      logic [4:0]  rsp;
      logic [4:0]  rs2p;
      logic [11:0] imm;
      logic [5:0]  shamt;
      inst  = 32'h0;
      rd    = c[11:7];
      rs2   = c[6:2];
      rdp   = {2'b01, c[4:2]};
      rsp   = {2'b01, c[9:7]};
      rs2p  = {2'b01, c[4:2]};
      shamt = {c[12], c[6:2]};
      case ({c[1:0], c[15:13]})
        // Quadrant 0
        5'b00_000: begin
          imm = {2'b0, c[10:7], c[12:11], c[5], c[6], 2'b00};
          if (imm == 12'h0) return 0;
          inst = {imm, 5'd2, 3'b000, rdp, 7'b0010011};
        end
        5'b00_001: inst = {4'b0, c[6:5], c[12:10], 3'b000, 2'b01, c[9:7], 3'b011, rdp, 7'b0000111};
        5'b00_010: inst = {5'b0, c[5], c[12:10], c[6], 2'b00, 2'b01, c[9:7], 3'b010, rdp, 7'b0000011};
        5'b00_011: inst = {4'b0, c[6:5], c[12:10], 3'b000, 2'b01, c[9:7], 3'b011, rdp, 7'b0000011};
        5'b00_100: return 0;
        5'b00_101: inst = {4'b0, c[6:5], c[12], rs2p, 2'b01, c[9:7], 3'b011, c[11:10], 3'b000, 7'b0100111};
        5'b00_110: inst = {5'b0, c[5], c[12], rs2p, 2'b01, c[9:7], 3'b010, c[11:10], c[6], 2'b00, 7'b0100011};
        5'b00_111: inst = {4'b0, c[6:5], c[12], rs2p, 2'b01, c[9:7], 3'b011, c[11:10], 3'b000, 7'b0100011};

        // Quadrant 1
        5'b01_000: inst = {{7{c[12]}}, c[6:2], rd, 3'b000, rd, 7'b0010011};
        5'b01_001: begin
          if (rd == 5'd0) return 0;
          inst = {{7{c[12]}}, c[6:2], rd, 3'b000, rd, 7'b0011011};
        end
        5'b01_010: inst = {{7{c[12]}}, c[6:2], 5'd0, 3'b000, rd, 7'b0010011};
        5'b01_011: begin
          if (rd == 5'd2) begin
            imm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
            if (imm == 12'h0) return 0;
            inst = {imm, 5'd2, 3'b000, 5'd2, 7'b0010011};
          end else begin
            if ({c[12], c[6:2]} == 6'd0) return 0;
            inst = {{15{c[12]}}, c[6:2], rd, 7'b0110111};
          end
        end
        5'b01_100: begin
          case (c[11:10])
            2'b00: inst = {6'b000000, shamt, rsp, 3'b101, rsp, 7'b0010011};
            2'b01: inst = {6'b010000, shamt, rsp, 3'b101, rsp, 7'b0010011};
            2'b10: inst = {{7{c[12]}}, c[6:2], rsp, 3'b111, rsp, 7'b0010011};
            default: begin
              case ({c[12], c[6:5]})
                3'b000: inst = {7'b0100000, rs2p, rsp, 3'b000, rsp, 7'b0110011};
                3'b001: inst = {7'b0000000, rs2p, rsp, 3'b100, rsp, 7'b0110011};
                3'b010: inst = {7'b0000000, rs2p, rsp, 3'b110, rsp, 7'b0110011};
                3'b011: inst = {7'b0000000, rs2p, rsp, 3'b111, rsp, 7'b0110011};
                3'b100: inst = {7'b0100000, rs2p, rsp, 3'b000, rsp, 7'b0111011};
                3'b101: inst = {7'b0000000, rs2p, rsp, 3'b000, rsp, 7'b0111011};
                default: return 0;
              endcase
            end
          endcase
        end
        5'b01_101: inst = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], {9{c[12]}}, 5'd0, 7'b1101111};
        5'b01_110: inst = {{4{c[12]}}, c[6:5], c[2], 5'd0, 2'b01, c[9:7], 3'b000, c[11:10], c[4:3], c[12], 7'b1100011};
        5'b01_111: inst = {{4{c[12]}}, c[6:5], c[2], 5'd0, 2'b01, c[9:7], 3'b001, c[11:10], c[4:3], c[12], 7'b1100011};

        // Quadrant 2
        5'b10_000: inst = {6'b000000, shamt, rd, 3'b001, rd, 7'b0010011};
        5'b10_001: inst = {3'b0, c[4:2], c[12], c[6:5], 3'b000, 5'd2, 3'b011, rd, 7'b0000111};
        5'b10_010: begin
          if (rd == 5'd0) return 0;
          inst = {4'b0, c[3:2], c[12], c[6:4], 2'b00, 5'd2, 3'b010, rd, 7'b0000011};
        end
        5'b10_011: begin
          if (rd == 5'd0) return 0;
          inst = {3'b0, c[4:2], c[12], c[6:5], 3'b000, 5'd2, 3'b011, rd, 7'b0000011};
        end
        5'b10_100: begin
          if (!c[12]) begin
            if (rs2 == 5'd0) begin
              if (rd == 5'd0) return 0;
              inst = {12'h0, rd, 3'b000, 5'd0, 7'b1100111};
            end else begin
              inst = {7'b0, rs2, 5'd0, 3'b000, rd, 7'b0110011};
            end
          end else begin
            if (rs2 == 5'd0 && rd == 5'd0) inst = 32'h0010_0073;
            else if (rs2 == 5'd0) inst = {12'h0, rd, 3'b000, 5'd1, 7'b1100111};
            else inst = {7'b0, rs2, rd, 3'b000, rd, 7'b0110011};
          end
        end
        5'b10_101: inst = {3'b0, c[9:7], c[12], rs2, 5'd2, 3'b011, c[11:10], 3'b000, 7'b0100111};
        5'b10_110: inst = {4'b0, c[8:7], c[12], rs2, 5'd2, 3'b010, c[11:9], 2'b00, 7'b0100011};
        5'b10_111: inst = {3'b0, c[9:7], c[12], rs2, 5'd2, 3'b011, c[11:10], 3'b000, 7'b0100011};
        default: return 0;
      endcase
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // 32-bit decode
    // ------------------------------------------------------------------------

    // Fills u from a 32-bit encoding; returns 0 for an illegal one
    static function bit decode32(logic [31:0] inst, ref uop_t u);
      logic [6:0] opcode;
      logic [2:0] funct3;
      logic [6:0] funct7;
      logic [5:0] funct6;
      logic [4:0] funct5;
      logic [4:0] rd;
      logic [4:0] rs1;
      logic [4:0] rs2;
      opcode = inst[6:0];
      funct3 = inst[14:12];
      funct7 = inst[31:25];
      funct6 = inst[31:26];
      funct5 = inst[31:27];
      rd     = inst[11:7];
      rs1    = inst[19:15];
      rs2    = inst[24:20];

      if (opcode[1:0] != 2'b11 || opcode[4:2] == 3'b111) return 0;

      case (opcode)
        // OP-IMM
        7'b0010011: begin
          u.cls    = CLS_ALU;
          u.dst    = int_reg(rd);
          u.src[0] = int_reg(rs1);
          u.imm    = imm_i(inst);
          case (funct3)
            3'b000: u.op = OP_ADD;
            3'b010: u.op = OP_SLT;
            3'b011: u.op = OP_SLTU;
            3'b100: u.op = OP_XOR;
            3'b110: u.op = OP_OR;
            3'b111: u.op = OP_AND;
            3'b001: begin
              if (inst[31:26] != 6'b000000) return 0;
              u.op  = OP_SLL;
              u.imm = {26'h0, inst[25:20]};
            end
            default: begin
              if (inst[31:26] == 6'b000000) u.op = OP_SRL;
              else if (inst[31:26] == 6'b010000) u.op = OP_SRA;
              else return 0;
              u.imm = {26'h0, inst[25:20]};
            end
          endcase
        end

        // OP-IMM-32
        7'b0011011: begin
          u.cls    = CLS_ALU;
          u.dst    = int_reg(rd);
          u.src[0] = int_reg(rs1);
          case (funct3)
            3'b000: begin
              u.op  = OP_ADDW;
              u.imm = imm_i(inst);
            end
            3'b001: begin
              if (funct7 != 7'b0000000) return 0;
              u.op  = OP_SLLW;
              u.imm = {27'h0, inst[24:20]};
            end
            3'b101: begin
              if (funct7 == 7'b0000000) u.op = OP_SRLW;
              else if (funct7 == 7'b0100000) u.op = OP_SRAW;
              else return 0;
              u.imm = {27'h0, inst[24:20]};
            end
            default: return 0;
          endcase
        end

        // LUI, AUIPC
        7'b0110111, 7'b0010111: begin
          u.cls = CLS_ALU;
          u.op  = opcode[5] ? OP_LUI : OP_AUIPC;
          u.dst = int_reg(rd);
          u.imm = imm_u(inst);
        end

        // OP, OP-32
        7'b0110011, 7'b0111011: begin
          u.dst    = int_reg(rd);
          u.src[0] = int_reg(rs1);
          u.src[1] = int_reg(rs2);
          u.imm    = '0;
          if (funct7 == 7'b0000001) begin
            if (!opcode[3]) begin
              u.cls = funct3[2] ? CLS_DIV : CLS_MUL;
              u.op  = OpWidth'(funct3);
            end else begin
              if (funct3 == 3'b000) u.cls = CLS_MUL;
              else if (funct3[2]) u.cls = CLS_DIV;
              else return 0;
              u.op = OP_MULDIV_WORD + OpWidth'(funct3);
            end
          end else begin
            u.cls = CLS_ALU;
            case ({opcode[3], funct7, funct3})
              {1'b0, 7'b0000000, 3'b000}: u.op = OP_ADD;
              {1'b0, 7'b0000000, 3'b001}: u.op = OP_SLL;
              {1'b0, 7'b0000000, 3'b010}: u.op = OP_SLT;
              {1'b0, 7'b0000000, 3'b011}: u.op = OP_SLTU;
              {1'b0, 7'b0000000, 3'b100}: u.op = OP_XOR;
              {1'b0, 7'b0000000, 3'b101}: u.op = OP_SRL;
              {1'b0, 7'b0000000, 3'b110}: u.op = OP_OR;
              {1'b0, 7'b0000000, 3'b111}: u.op = OP_AND;
              {1'b0, 7'b0100000, 3'b000}: u.op = OP_SUB;
              {1'b0, 7'b0100000, 3'b101}: u.op = OP_SRA;
              {1'b1, 7'b0000000, 3'b000}: u.op = OP_ADDW;
              {1'b1, 7'b0000000, 3'b001}: u.op = OP_SLLW;
              {1'b1, 7'b0000000, 3'b101}: u.op = OP_SRLW;
              {1'b1, 7'b0100000, 3'b000}: u.op = OP_SUBW;
              {1'b1, 7'b0100000, 3'b101}: u.op = OP_SRAW;
              default: return 0;
            endcase
          end
        end

        // BRANCH
        7'b1100011: begin
          if (funct3 == 3'b010 || funct3 == 3'b011) return 0;
          u.cls    = CLS_BRANCH;
          u.op     = OpWidth'(funct3);
          u.src[0] = int_reg(rs1);
          u.src[1] = int_reg(rs2);
          u.imm    = imm_b(inst);
          u.cf     = CF_BRANCH;
        end

        // JAL
        7'b1101111: begin
          u.cls = CLS_JUMP;
          u.op  = OP_JAL;
          u.dst = int_reg(rd);
          u.imm = imm_j(inst);
          u.cf  = is_link(rd) ? CF_CALL : CF_JUMP;
        end

        // JALR
        7'b1100111: begin
          if (funct3 != 3'b000) return 0;
          u.cls    = CLS_JUMP;
          u.op     = OP_JALR;
          u.dst    = int_reg(rd);
          u.src[0] = int_reg(rs1);
          u.imm    = imm_i(inst);
          if (is_link(rd)) u.cf = CF_IND_CALL;
          else if (rd == 5'd0 && is_link(rs1)) u.cf = CF_RET;
          else u.cf = CF_IND;
        end

        // LOAD
        7'b0000011: begin
          if (funct3 == 3'b111) return 0;
          u.cls    = CLS_LOAD;
          u.op     = OpWidth'(funct3);
          u.dst    = int_reg(rd);
          u.src[0] = int_reg(rs1);
          u.imm    = imm_i(inst);
        end

        // STORE
        7'b0100011: begin
          if (funct3[2]) return 0;
          u.cls      = CLS_STORE;
          u.op       = OpWidth'(funct3);
          u.src[0]   = int_reg(rs1);
          u.src[1]   = int_reg(rs2);
          u.imm      = imm_s(inst);
          u.mf_store = 1'b1;
        end

        // LOAD-FP, STORE-FP
        7'b0000111, 7'b0100111: begin
          if (funct3 == 3'b010 || funct3 == 3'b011) begin
            u.op     = OP_MEM_FP + OpWidth'(funct3);
            u.src[0] = int_reg(rs1);
            if (opcode[5]) begin
              u.cls      = CLS_STORE;
              u.src[1]   = fp_reg(rs2);
              u.imm      = imm_s(inst);
              u.mf_store = 1'b1;
            end else begin
              u.cls = CLS_LOAD;
              u.dst = fp_reg(rd);
              u.imm = imm_i(inst);
            end
          end else if (funct3 == 3'b001 || funct3 == 3'b100) begin
            return 0;
          end else begin
            return decode_vmem(inst, u);
          end
        end

        // AMO
        7'b0101111: begin
          if (funct3 != 3'b010 && funct3 != 3'b011) return 0;
          case (funct5)
            5'b00010: if (rs2 != 5'd0) return 0;
            5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000,
            5'b10000, 5'b10100, 5'b11000, 5'b11100: ;
            default: return 0;
          endcase
          u.cls    = CLS_AMO;
          u.op     = {inst[26], inst[25], funct5, funct3};
          u.dst    = int_reg(rd);
          u.src[0] = int_reg(rs1);
          u.src[1] = int_reg(rs2);
        end

        // MISC-MEM
        7'b0001111: begin
          u.cls = CLS_SYSTEM;
          if (funct3 == 3'b000) begin
            u.op  = OP_FENCE;
            u.imm = {20'h0, inst[31:20]};
          end else if (funct3 == 3'b001) begin
            u.op = OP_FENCE_I;
          end else begin
            return 0;
          end
        end

        // SYSTEM
        7'b1110011: begin
          u.cls = CLS_SYSTEM;
          if (funct3 == 3'b000) begin
            if (inst == 32'h0000_0073) u.op = OP_ECALL;
            else if (inst == 32'h0010_0073) u.op = OP_EBREAK;
            else if (inst == 32'h1020_0073) u.op = OP_SRET;
            else if (inst == 32'h3020_0073) u.op = OP_MRET;
            else if (inst == 32'h1050_0073) u.op = OP_WFI;
            else if (funct7 == 7'b0001001 && rd == 5'd0) begin
              u.op     = OP_SFENCE_VMA;
              u.src[0] = int_reg(rs1);
              u.src[1] = int_reg(rs2);
            end else begin
              return 0;
            end
          end else if (funct3 == 3'b100) begin
            return 0;
          end else begin
            u.op  = OpWidth'(funct3);
            u.dst = int_reg(rd);
            u.imm = {15'h0, inst[19:15], inst[31:20]};
            if (!funct3[2]) u.src[0] = int_reg(rs1);
          end
        end

        // OP-FP
        7'b1010011: return decode_fp(inst, u);

        // Fused multiply-add
        7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111: begin
          if (inst[26:25] > 2'b01 || funct3 == 3'b101 || funct3 == 3'b110) return 0;
          u.cls    = CLS_FPU;
          u.op     = OP_FMA + OpWidth'({opcode[3:2], inst[26:25]});
          u.rm     = funct3;
          u.dst    = fp_reg(rd);
          u.src[0] = fp_reg(rs1);
          u.src[1] = fp_reg(rs2);
          u.src[2] = fp_reg(inst[31:27]);
          u.imm    = {27'h0, rs2};
        end

        // OP-V
        7'b1010111: begin
          if (funct3 == 3'b111) begin
            u.cls = CLS_VSET;
            u.dst = int_reg(rd);
            if (!inst[31]) begin
              u.op     = OP_VSETVLI;
              u.src[0] = int_reg(rs1);
              u.imm    = {21'h0, inst[30:20]};
            end else if (inst[30]) begin
              u.op  = OP_VSETIVLI;
              u.imm = {17'h0, inst[19:15], inst[29:20]};
            end else if (funct7 == 7'b1000000) begin
              u.op     = OP_VSETVL;
              u.src[0] = int_reg(rs1);
              u.src[1] = int_reg(rs2);
            end else begin
              return 0;
            end
          end else begin
            return decode_valu(inst, u);
          end
        end

        default: return 0;
      endcase
      return 1;
    endfunction

    static function bit rounding_ok(logic [2:0] funct3);
      return funct3 != 3'b101 && funct3 != 3'b110;
    endfunction

    static function bit decode_fp(logic [31:0] inst, ref uop_t u);
      logic [2:0] funct3;
      logic [4:0] funct5;
      logic [1:0] fmt;
      logic [4:0] rd;
      logic [4:0] rs1;
      logic [4:0] rs2;
      funct3 = inst[14:12];
      funct5 = inst[31:27];
      fmt    = inst[26:25];
      rd     = inst[11:7];
      rs1    = inst[19:15];
      rs2    = inst[24:20];
      if (fmt > 2'b01) return 0;
      u.cls = CLS_FPU;
      u.op  = OpWidth'(inst[31:25]);
      u.rm  = funct3;
      u.imm = {27'h0, rs2};
      case (funct5)
        5'b00000, 5'b00001, 5'b00010, 5'b00011: begin
          if (!rounding_ok(funct3)) return 0;
          if (funct5 == 5'b00011) u.cls = CLS_FDIV;
          u.dst    = fp_reg(rd);
          u.src[0] = fp_reg(rs1);
          u.src[1] = fp_reg(rs2);
        end
        5'b01011: begin
          if (rs2 != 5'd0 || !rounding_ok(funct3)) return 0;
          u.cls    = CLS_FDIV;
          u.dst    = fp_reg(rd);
          u.src[0] = fp_reg(rs1);
        end
        5'b00100, 5'b00101: begin
          if (funct3 > ((funct5 == 5'b00100) ? 3'b010 : 3'b001)) return 0;
          u.dst    = fp_reg(rd);
          u.src[0] = fp_reg(rs1);
          u.src[1] = fp_reg(rs2);
        end
        5'b01000: begin
          if (!((fmt == 2'b00 && rs2 == 5'd1) || (fmt == 2'b01 && rs2 == 5'd0))) return 0;
          if (!rounding_ok(funct3)) return 0;
          u.dst    = fp_reg(rd);
          u.src[0] = fp_reg(rs1);
        end
        5'b10100: begin
          if (funct3 > 3'b010) return 0;
          u.dst    = int_reg(rd);
          u.src[0] = fp_reg(rs1);
          u.src[1] = fp_reg(rs2);
        end
        5'b11000: begin
          if (rs2[4:2] != 3'b000 || !rounding_ok(funct3)) return 0;
          u.dst    = int_reg(rd);
          u.src[0] = fp_reg(rs1);
        end
        5'b11010: begin
          if (rs2[4:2] != 3'b000 || !rounding_ok(funct3)) return 0;
          u.dst    = fp_reg(rd);
          u.src[0] = int_reg(rs1);
        end
        5'b11100: begin
          if (rs2 != 5'd0) return 0;
          if (funct3 == 3'b000) u.op = OP_FMV_X + OpWidth'(inst[31:25]);
          else if (funct3 != 3'b001) return 0;
          u.dst    = int_reg(rd);
          u.src[0] = fp_reg(rs1);
        end
        5'b11110: begin
          if (rs2 != 5'd0 || funct3 != 3'b000) return 0;
          u.dst    = fp_reg(rd);
          u.src[0] = int_reg(rs1);
        end
        default: return 0;
      endcase
      return 1;
    endfunction

    static function bit decode_vmem(logic [31:0] inst, ref uop_t u);
      logic [1:0] mop;
      logic [4:0] umop;
      logic [2:0] nf;
      logic [2:0] width;
      bit         store;
      mop   = inst[27:26];
      umop  = inst[24:20];
      nf    = inst[31:29];
      width = inst[14:12];
      store = inst[5];
      if (inst[28]) return 0;
      if (mop == 2'b00) begin
        case (umop)
          5'b00000: ;
          5'b01000: begin
            if (!inst[25]) return 0;
            if (!(nf == 3'd0 || nf == 3'd1 || nf == 3'd3 || nf == 3'd7)) return 0;
            if (store && width != 3'b000) return 0;
          end
          5'b01011: if (!inst[25] || nf != 3'd0 || width != 3'b000) return 0;
          5'b10000: if (store) return 0;
          default: return 0;
        endcase
      end
      u.cls     = CLS_VMEM;
      u.op      = {2'b00, store, mop, (mop == 2'b00) ? umop : 5'b00000};
      u.vec.vm  = inst[25];
      u.vec.nf  = nf;
      u.vec.eew = width;
      u.src[0]  = int_reg(inst[19:15]);
      case (mop)
        2'b10:   u.src[1] = int_reg(inst[24:20]);
        2'b01,
        2'b11:   u.src[1] = vec_reg(inst[24:20]);
        default: u.src[1] = '0;
      endcase
      u.src[2] = vec_reg(inst[11:7]);
      if (!store) u.dst = vec_reg(inst[11:7]);
      return 1;
    endfunction

    static function bit decode_valu(logic [31:0] inst, ref uop_t u);
      logic [2:0] funct3;
      logic [5:0] funct6;
      logic [4:0] vs1;
      logic [4:0] vs2;
      logic [6:0] legal;
      bit         vm;
      bit         opi;
      bit         opm;
      bit         opf;
      funct3 = inst[14:12];
      funct6 = inst[31:26];
      vs1    = inst[19:15];
      vs2    = inst[24:20];
      vm     = inst[25];
      legal  = VLegal[funct6];
      opi    = funct3 == 3'b000 || funct3 == 3'b011 || funct3 == 3'b100;
      opm    = funct3 == 3'b010 || funct3 == 3'b110;
      opf    = funct3 == 3'b001 || funct3 == 3'b101;

      // Category table
      case (funct3)
        3'b000: if (!legal[0]) return 0;
        3'b100: if (!legal[1]) return 0;
        3'b011: if (!legal[2]) return 0;
        3'b010: if (!legal[3]) return 0;
        3'b110: if (!legal[4]) return 0;
        3'b001: if (!legal[5]) return 0;
        default: if (!legal[6]) return 0;
      endcase

      // Encodings excluded within the table
      if (opi && (funct6 == 6'b010000 || funct6 == 6'b010010) && vm) return 0;
      if ((opi || funct3 == 3'b101) && funct6 == 6'b010111 && vm && vs2 != 5'd0) return 0;
      if (funct3 == 3'b011 && funct6 == 6'b100111) begin
        if (!vm || !(vs1 == 5'd0 || vs1 == 5'd1 || vs1 == 5'd3 || vs1 == 5'd7)) return 0;
      end
      if (funct3 == 3'b010 && (funct6[5:3] == 3'b011 || funct6 == 6'b010111) && !vm) return 0;
      if (funct3 == 3'b010 && funct6 == 6'b010000) begin
        if (!(vs1 == 5'b00000 || vs1 == 5'b10000 || vs1 == 5'b10001)) return 0;
        if (vs1 == 5'b00000 && !vm) return 0;
      end
      if ((funct3 == 3'b110 || funct3 == 3'b101) && funct6 == 6'b010000 && (!vm || vs2 != 5'd0)) return 0;
      if (funct3 == 3'b010 && funct6 == 6'b010010 && !(vs1 >= 5'b00010 && vs1 <= 5'b00111)) return 0;
      if (funct3 == 3'b010 && funct6 == 6'b010100) begin
        if (!(vs1 == 5'b00001 || vs1 == 5'b00010 || vs1 == 5'b00011 || vs1 == 5'b10000 ||
              vs1 == 5'b10001)) return 0;
        if (vs1 == 5'b10001 && vs2 != 5'd0) return 0;
      end
      if (funct3 == 3'b001 && funct6 == 6'b010000 && (vs1 != 5'd0 || !vm)) return 0;
      if (funct3 == 3'b001 && funct6 == 6'b010010 &&
          (vs1 == 5'b00100 || vs1 == 5'b00101 || vs1 == 5'b01101 || vs1[4:3] == 2'b11)) return 0;
      if (funct3 == 3'b001 && funct6 == 6'b010011 &&
          !(vs1 == 5'b00000 || vs1 == 5'b00100 || vs1 == 5'b00101 || vs1 == 5'b10000)) return 0;

      // Operands
      u.cls    = CLS_VALU;
      u.op     = {1'b0, funct3, funct6};
      u.vec.vm = vm;
      u.dst    = vec_reg(inst[11:7]);
      u.src[1] = vec_reg(vs2);
      u.src[2] = vec_reg(inst[11:7]);
      u.imm    = {27'h0, vs1};
      case (funct3)
        3'b000, 3'b001, 3'b010: u.src[0] = vec_reg(vs1);
        3'b011: begin
          u.src[0] = '0;
          if (funct6 == 6'b001100 || funct6 == 6'b001110 || funct6 == 6'b001111 ||
              funct6 == 6'b100101 || funct6 == 6'b100111 || funct6[5:3] == 3'b101) begin
            u.imm = {27'h0, vs1};
          end else begin
            u.imm = {{27{vs1[4]}}, vs1};
          end
        end
        3'b101:  u.src[0] = fp_reg(vs1);
        default: u.src[0] = int_reg(vs1);
      endcase

      // Scalar destinations
      if (funct3 == 3'b010 && funct6 == 6'b010000) begin
        u.dst    = int_reg(inst[11:7]);
        u.src[2] = '0;
      end
      if (funct3 == 3'b001 && funct6 == 6'b010000) begin
        u.dst    = fp_reg(inst[11:7]);
        u.src[2] = '0;
      end

      // Sources named by the vs1 field
      if ((funct3 == 3'b010 && (funct6 == 6'b010000 || funct6 == 6'b010010 || funct6 == 6'b010100)) ||
          (funct3 == 3'b001 && (funct6 == 6'b010000 || funct6 == 6'b010010 || funct6 == 6'b010011))) begin
        u.src[0] = '0;
      end

      // Moves without a vector source
      if (funct6 == 6'b010111 && vm && (opi || funct3 == 3'b101)) u.src[1] = '0;
      if ((funct3 == 3'b110 || funct3 == 3'b101) && funct6 == 6'b010000) u.src[1] = '0;
      if (funct3 == 3'b010 && funct6 == 6'b010100 && vs1 == 5'b10001) u.src[1] = '0;
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Privilege rules
    // ------------------------------------------------------------------------

    // Static rule of the privileged architecture that makes a legal SYSTEM
    // encoding illegal at a privilege (0 U, 1 S, 3 M), or -1. CSR address
    // bits [9:8] give the lowest privilege that may access it, and bits
    // [11:10] = 3 mark it read-only. csrrw and csrrwi always write, the
    // set and clear forms only with a nonzero rs1 field or uimm.
    static function int privilege_rule(logic [31:0] inst, int unsigned priv);
      logic [11:0] csr;
      if (inst == 32'h3020_0073) return (priv != 3) ? PrivRuleMret : -1;
      if (inst == 32'h1020_0073) return (priv == 0) ? PrivRuleSret : -1;
      if (inst == 32'h1050_0073) return (priv == 0) ? PrivRuleWfi : -1;
      if (inst[6:0] != 7'h73) return -1;
      if (inst[14:12] == 3'b000 && inst[31:25] == 7'b0001001) return (priv == 0) ? PrivRuleSfence : -1;
      if (inst[14:12] == 3'b000 || inst[14:12] == 3'b100) return -1;
      csr = inst[31:20];
      if (priv < int'(csr[9:8])) return PrivRuleCsrLevel;
      if (csr[11:10] == 2'b11 && (inst[13:12] == 2'b01 || inst[19:15] != 5'd0)) return PrivRuleReadOnly;
      return -1;
    endfunction

    // ------------------------------------------------------------------------
    // Decoder output of one instruction (one uop, before the sequencer)
    // ------------------------------------------------------------------------

    static function uop_t decode(logic [31:0] encoding, logic [63:0] pc);
      uop_t        u;
      logic [31:0] inst;
      bit          len32;
      len32 = encoding[1:0] == 2'b11;
      if (!len32) begin
        if (!expand_rvc(encoding[15:0], inst)) return fault_uop(encoding, pc, 0);
      end else begin
        inst = encoding;
      end
      u = blank_uop(pc, len32);
      if (!decode32(inst, u)) return fault_uop(encoding, pc, len32);
      return u;
    endfunction

    // ------------------------------------------------------------------------
    // Sequencer: vector cracking and ROM sequences
    // ------------------------------------------------------------------------

    static function vtype_t vtype_from_csr(logic [63:0] value);
      vtype_t v;
      v.vill  = value[63];
      v.vma   = value[7];
      v.vta   = value[6];
      v.vsew  = value[5:3];
      v.vlmul = value[2:0];
      return v;
    endfunction

    // Known vtype set by vsetvli or vsetivli, with the illegal cases. Every
    // bit above vma is reserved, so a set one gives vill for both.
    static function vtype_t vtype_from_zimm(logic [10:0] zimm);
      vtype_t v;
      v.vill  = 1'b0;
      v.vma   = zimm[7];
      v.vta   = zimm[6];
      v.vsew  = zimm[5:3];
      v.vlmul = zimm[2:0];
      if (zimm[10:8] != 3'b000 || v.vsew > 3'd3 || v.vlmul == 3'b100 ||
          sew_exp(v) - lmul_exp(v) > 3) begin
        v      = '0;
        v.vill = 1'b1;
      end
      return v;
    endfunction

    // State that a CLS_VSET uop sets; a vsetvl leaves it unknown
    static function vstate_t vset_state(uop_t u, vstate_t previous);
      vstate_t state;
      state = previous;
      if (u.op == OP_VSETVLI) begin
        state.unknown = 1'b0;
        state.vtype   = vtype_from_zimm(u.imm[10:0]);
      end else if (u.op == OP_VSETIVLI) begin
        state.unknown = 1'b0;
        state.vtype   = vtype_from_zimm({1'b0, u.imm[9:0]});
      end else begin
        state.unknown = 1'b1;
      end
      return state;
    endfunction

    // ------------------------------------------------------------------------
    // Vector cracking
    // ------------------------------------------------------------------------

    static function int lmul_exp(vtype_t v);
      case (v.vlmul)
        3'b000:  return 0;
        3'b001:  return 1;
        3'b010:  return 2;
        3'b011:  return 3;
        3'b111:  return -1;
        3'b110:  return -2;
        3'b101:  return -3;
        default: return 0;
      endcase
    endfunction

    static function int sew_exp(vtype_t v);
      return int'(v.vsew);
    endfunction

    static function int regs_of(int e);
      return (e > 0) ? (1 << e) : 1;
    endfunction

    static function int log2_of(int value);
      int result;
      result = 0;
      while ((1 << result) < value) result++;
      return result;
    endfunction

    static function bit exp_ok(int e);
      return e >= -3 && e <= 3;
    endfunction

    static function reg_t temp_reg(int index);
      reg_t r;
      r.rclass = RC_VEC;
      r.idx    = RegIdxWidth'(32 + index);
      return r;
    endfunction

    static function reg_t offset_reg(reg_t base, int offset);
      reg_t r;
      r     = base;
      r.idx = RegIdxWidth'(int'(base.idx) + offset);
      return r;
    endfunction

    static function bit is_register(reg_t r);
      return r.rclass != RC_NONE;
    endfunction

    static function uop_t vector_fault(uop_t decoded);
      uop_t u;
      u          = decoded;
      u.cls      = CLS_FAULT;
      u.op       = OP_FAULT_ILLEGAL;
      u.dst      = '0;
      u.src      = '0;
      u.imm      = '0;
      u.tval_sel = TVAL_ZERO;
      return u;
    endfunction

    // Arithmetic group of a CLS_VALU uop by category and funct6
    static function vgroup_e arith_group(uop_t u);
      logic [2:0] cat;
      logic [5:0] f6;
      bit         opi;
      bit         opm;
      bit         opf;
      cat = u.op[8:6];
      f6  = u.op[5:0];
      opi = cat == 3'b000 || cat == 3'b011 || cat == 3'b100;
      opm = cat == 3'b010 || cat == 3'b110;
      opf = cat == 3'b001 || cat == 3'b101;
      if (opm && (f6 == 6'b101001 || f6 == 6'b101011 || f6 == 6'b101101 || f6 == 6'b101111)) return VG_MACC;
      if (opf && f6[5:3] == 3'b101) return VG_MACC;
      if (opm && (f6[5:2] == 4'b1100 || f6[5:2] == 4'b1110)) return VG_WIDEN;
      if (opf && (f6 == 6'b110000 || f6 == 6'b110010 || f6 == 6'b111000)) return VG_WIDEN;
      if (opf && f6 == 6'b010010 && u.imm[4:3] == 2'b01) return VG_WIDEN;
      if (opm && f6[5:2] == 4'b1101) return VG_WIDEN_W;
      if (opf && (f6 == 6'b110100 || f6 == 6'b110110)) return VG_WIDEN_W;
      if ((opm || opf) && f6[5:2] == 4'b1111) return VG_WMACC;
      if (opi && f6[5:2] == 4'b1011) return VG_NARROW;
      if (opf && f6 == 6'b010010 && u.imm[4:3] == 2'b10) return VG_NARROW;
      if (cat == 3'b010 && f6 == 6'b010010) return VG_EXT;
      if (opi && (f6[5:3] == 3'b011 || f6 == 6'b010001 || f6 == 6'b010011)) return VG_CMP;
      if (opf && (f6 == 6'b011000 || f6 == 6'b011001 || f6 == 6'b011011 || f6 == 6'b011100 ||
                  f6 == 6'b011101 || f6 == 6'b011111)) return VG_CMP;
      if (opm && f6[5:3] == 3'b000) return VG_RED;
      if (opf && (f6 == 6'b000001 || f6 == 6'b000011 || f6 == 6'b000101 || f6 == 6'b000111)) return VG_RED;
      if (opi && (f6 == 6'b110000 || f6 == 6'b110001)) return VG_RED;
      if (opf && (f6 == 6'b110001 || f6 == 6'b110011)) return VG_RED;
      if (opm && f6[5:3] == 3'b011) return VG_MASK_LOGIC;
      if (f6 == 6'b010000 && (cat == 3'b010 || cat == 3'b001)) return VG_SCALAR_OUT;
      if (f6 == 6'b010000 && (cat == 3'b110 || cat == 3'b101)) return VG_SCALAR_IN;
      if (opm && f6 == 6'b010100 && u.imm[4:0] >= 5'b00001 && u.imm[4:0] <= 5'b00011) return VG_MSET;
      if (opm && f6 == 6'b010100) return VG_IOTA;
      if (opi && f6 == 6'b001100) return VG_GATHER;
      if (cat == 3'b000 && f6 == 6'b001110) return VG_GATHER16;
      if (opi && f6 == 6'b001110) return VG_SLIDEUP;
      if (opi && f6 == 6'b001111) return VG_SLIDEDOWN;
      if ((opm || opf) && f6 == 6'b001110) return VG_SLIDE1UP;
      if ((opm || opf) && f6 == 6'b001111) return VG_SLIDE1DOWN;
      if (opm && f6 == 6'b010111) return VG_COMPRESS;
      if (cat == 3'b011 && f6 == 6'b100111) return VG_WHOLE_MOVE;
      return VG_PLAIN;
    endfunction

    static function bit is_v0d(uop_t u, vgroup_e group);
      logic [2:0] cat;
      logic [5:0] f6;
      bit         opi;
      cat = u.op[8:6];
      f6  = u.op[5:0];
      opi = cat == 3'b000 || cat == 3'b011 || cat == 3'b100;
      if (group == VG_PLAIN) begin
        return (opi && (f6 == 6'b010000 || f6 == 6'b010010)) ||
               ((opi || cat == 3'b001 || cat == 3'b101) && f6 == 6'b010111);
      end
      if (group == VG_CMP) return opi && (f6 == 6'b010001 || f6 == 6'b010011);
      return 0;
    endfunction

    static function bit is_widening_reduction(uop_t u);
      logic [2:0] cat;
      logic [5:0] f6;
      cat = u.op[8:6];
      f6  = u.op[5:0];
      return (cat == 3'b000 && (f6 == 6'b110000 || f6 == 6'b110001)) ||
             (cat == 3'b001 && (f6 == 6'b110001 || f6 == 6'b110011));
    endfunction

    static function logic [31:0] merge_imm(int g, int q, int k, int width, int layout);
      return {20'h0, 2'(layout), 2'(width), 2'(k), 3'(q), 3'(g)};
    endfunction

    // Pushes one logical uop, split into compute and merge when it reads
    // three registers and v0
    static function void push_logical(ref uop_t uops[$], input uop_t logical, input int p, input bit acc,
                                      input bit merge_vm, input logic [31:0] imm, input bit may_split);
      uop_t compute;
      uop_t merge;
      if (!(may_split && is_register(logical.src[0]) && is_register(logical.src[1]) &&
            is_register(logical.src[2]) && !logical.vec.vm)) begin
        uops.push_back(logical);
        return;
      end
      compute     = logical;
      compute.dst = temp_reg(p);
      if (acc) compute.vec.vm = 1'b1;
      else compute.src[2] = '0;
      merge        = logical;
      merge.cls    = CLS_VALU;
      merge.op     = OpVseqMerge;
      merge.src[0] = temp_reg(p);
      merge.src[1] = logical.src[2];
      merge.src[2] = '0;
      merge.vec.vm = merge_vm;
      merge.imm    = imm;
      merge.mf_store = 1'b0;
      uops.push_back(compute);
      uops.push_back(merge);
    endfunction

    // Temporary with the elements of one operand register where the element
    // is active, and +0 elsewhere
    static function uop_t zero_uop(uop_t decoded, int temporary, reg_t source, int g, int width);
      uop_t z;
      z        = decoded;
      z.cls    = CLS_VALU;
      z.op     = OpVseqZero;
      z.dst    = temp_reg(temporary);
      z.src[0] = source;
      z.src[1] = '0;
      z.src[2] = '0;
      z.vec.vm = 1'b0;
      z.imm    = {22'h0, 2'(width), 5'h0, 3'(g)};
      return z;
    endfunction

    // Masked floating-point multiply-add. Every part zeroes the inactive
    // elements of both sources and the destination into temporaries 32 to
    // 34, computes unmasked from them and merges the result under v0, so no
    // inactive element can raise a flag.
    static function void crack_masked_fp_macc(uop_t u, int parts, int l, int s, int width, ref uop_t uops[$]);
      int log_parts;
      log_parts = log2_of(parts);
      for (int p = 0; p < parts; p++) begin
        int   g;
        reg_t part_dst;
        reg_t source_a;
        uop_t compute;
        uop_t merge;
        g        = p >> (log_parts - ((l > 0) ? l : 0));
        part_dst = offset_reg(u.dst, p);
        source_a = (u.src[0].rclass == RC_VEC) ? offset_reg(u.src[0], g) : u.src[0];
        uops.push_back(zero_uop(u, 0, source_a, g, s));
        uops.push_back(zero_uop(u, 1, offset_reg(u.src[1], g), g, s));
        uops.push_back(zero_uop(u, 2, part_dst, p, width));

        compute        = u;
        compute.dst    = temp_reg(2);
        compute.src[0] = temp_reg(0);
        compute.src[1] = temp_reg(1);
        compute.src[2] = temp_reg(2);
        compute.vec.vm = 1'b1;
        uops.push_back(compute);

        merge          = u;
        merge.cls      = CLS_VALU;
        merge.op       = OpVseqMerge;
        merge.dst      = part_dst;
        merge.src[0]   = temp_reg(2);
        merge.src[1]   = part_dst;
        merge.src[2]   = '0;
        merge.vec.vm   = 1'b0;
        merge.imm      = merge_imm(p, 0, 0, width, 0);
        merge.mf_store = 1'b0;
        uops.push_back(merge);
      end
    endfunction

    // Logical and split uops of one vector instruction under a known vtype
    static function void crack_vector(uop_t u, vtype_t vt, ref uop_t uops[$]);
      vgroup_e group;
      int      l;
      int      s;
      int      w;
      int      d;
      int      a;
      int      b;
      bit      has_d;
      bit      has_a;
      bit      has_b;
      bit      acc;
      bit      mask_dest;
      bit      v0d;
      bit      old_needed;
      int      parts;
      int      log_parts;
      int      width;
      int      layout;
      int      k;
      reg_t    vd;
      reg_t    vs1;
      reg_t    vs2;

      uops.delete();
      l   = lmul_exp(vt);
      s   = sew_exp(vt);
      vd  = u.dst;
      vs1 = u.src[0];
      vs2 = u.src[1];

      // Memory groups
      if (u.cls == CLS_VMEM) begin
        bit store;
        int nf;
        int data_exp;
        int index_exp;
        int data_regs;
        bit indexed;
        bit strided;
        bit mask_group;
        reg_t data;
        store = u.op[7];
        nf    = int'(u.vec.nf) + 1;
        case (u.vec.eew)
          3'b000:  w = 0;
          3'b101:  w = 1;
          3'b110:  w = 2;
          default: w = 3;
        endcase
        data = store ? u.src[2] : u.dst;

        // Whole registers
        if (u.op[6:5] == 2'b00 && u.op[4:0] == 5'b01000) begin
          if (!(nf == 1 || nf == 2 || nf == 4 || nf == 8) || (int'(data.idx) % nf) != 0) begin
            uops.push_back(vector_fault(u));
            return;
          end
          for (int p = 0; p < nf; p++) begin
            uop_t c;
            c        = u;
            c.vec.vm = 1'b1;
            c.src[1] = '0;
            if (store) begin
              c.dst      = '0;
              c.src[2]   = offset_reg(data, p);
              c.mf_store = 1'b1;
            end else begin
              c.dst    = offset_reg(data, p);
              c.src[2] = '0;
            end
            uops.push_back(c);
          end
          return;
        end

        if (vt.vill) begin
          uops.push_back(vector_fault(u));
          return;
        end
        mask_group = u.op[6:5] == 2'b00 && u.op[4:0] == 5'b01011;
        indexed    = u.op[5];
        strided    = u.op[6:5] == 2'b10;
        if (mask_group) begin
          data_exp = 0;
          nf       = 1;
        end else begin
          data_exp = indexed ? l : w - s + l;
        end
        index_exp = w - s + l;
        data_regs = regs_of(data_exp);
        if (!exp_ok(data_exp) || (indexed && !exp_ok(index_exp)) || nf * data_regs > 8 ||
            int'(data.idx) + nf * data_regs > 32 || (int'(data.idx) % data_regs) != 0 ||
            (indexed && (int'(vs2.idx) % regs_of(index_exp)) != 0)) begin
          uops.push_back(vector_fault(u));
          return;
        end
        parts = data_regs;
        if (indexed && regs_of(index_exp) > parts) parts = regs_of(index_exp);
        log_parts  = log2_of(parts);
        old_needed = !vt.vta || (!u.vec.vm && !vt.vma);
        for (int f = 0; f < nf; f++) begin
          for (int p = 0; p < parts; p++) begin
            uop_t c;
            reg_t part_reg;
            bit   partial;
            c        = u;
            part_reg = offset_reg(data, f * data_regs + (p >> (log_parts - ((data_exp > 0) ? data_exp : 0))));
            partial  = data_regs < parts && (p % (parts / data_regs)) != 0;
            if (indexed) begin
              c.src[1] = offset_reg(vs2, p >> (log_parts - ((index_exp > 0) ? index_exp : 0)));
            end
            if (store) begin
              c.dst      = '0;
              c.src[2]   = part_reg;
              c.mf_store = 1'b1;
              uops.push_back(c);
            end else begin
              c.dst    = part_reg;
              c.src[2] = (!mask_group && (partial || old_needed)) ? part_reg : '0;
              k        = log_parts - ((data_exp > 0) ? data_exp : 0);
              push_logical(uops, c, p, 0, 0,
                           merge_imm(p >> k, p % (1 << k), k, indexed ? s : w, 0), 1);
            end
          end
        end
        return;
      end

      // Arithmetic groups
      group = arith_group(u);
      if (group == VG_WHOLE_MOVE) begin
        int count;
        count = int'(u.imm[2:0]) + 1;
        if (!(count == 1 || count == 2 || count == 4 || count == 8) || (int'(vd.idx) % count) != 0 ||
            (int'(vs2.idx) % count) != 0) begin
          uops.push_back(vector_fault(u));
          return;
        end
        for (int p = 0; p < count; p++) begin
          uop_t c;
          c        = u;
          c.dst    = offset_reg(vd, p);
          c.src[0] = '0;
          c.src[1] = offset_reg(vs2, p);
          c.src[2] = '0;
          c.vec.vm = 1'b1;
          uops.push_back(c);
        end
        return;
      end
      if (vt.vill) begin
        uops.push_back(vector_fault(u));
        return;
      end

      acc       = group == VG_MACC || group == VG_WMACC;
      mask_dest = group == VG_CMP || group == VG_MASK_LOGIC || group == VG_MSET;
      v0d       = is_v0d(u, group);
      d         = l;
      a         = l;
      b         = l;
      has_d     = vd.rclass == RC_VEC && !mask_dest;
      has_a     = vs1.rclass == RC_VEC;
      has_b     = vs2.rclass == RC_VEC;
      width     = s;
      layout    = mask_dest ? 1 : 0;
      case (group)
        VG_WIDEN: begin
          d     = l + 1;
          width = s + 1;
        end
        VG_WIDEN_W: begin
          d     = l + 1;
          b     = l + 1;
          width = s + 1;
        end
        VG_WMACC: begin
          d     = l + 1;
          width = s + 1;
        end
        VG_NARROW: b = l + 1;
        VG_EXT: begin
          int ext_k;
          ext_k = (u.imm[2:1] == 2'b01) ? 3 : (u.imm[2:1] == 2'b10) ? 2 : 1;
          if (s < ext_k) begin
            uops.push_back(vector_fault(u));
            return;
          end
          b     = l - ext_k;
          has_a = 0;
        end
        VG_CMP: has_d = 0;
        VG_RED: begin
          has_d = 0;
          has_a = 0;
          if (is_widening_reduction(u)) width = s + 1;
        end
        VG_MASK_LOGIC, VG_SCALAR_OUT, VG_SCALAR_IN, VG_MSET: begin
          has_d = 0;
          has_a = 0;
          has_b = 0;
        end
        VG_IOTA: begin
          has_a = 0;
          has_b = 0;
        end
        VG_GATHER16: a = 1 - s + l;
        VG_GATHER, VG_SLIDEUP, VG_SLIDEDOWN, VG_SLIDE1UP, VG_SLIDE1DOWN, VG_COMPRESS: has_a = 0;
        default: ;
      endcase
      if (group == VG_GATHER) has_a = vs1.rclass == RC_VEC;

      // Illegal exponents and alignment
      if ((has_d && !exp_ok(d)) || (has_a && !exp_ok(a)) || (has_b && !exp_ok(b)) ||
          (has_d && (int'(vd.idx) % regs_of(d)) != 0) ||
          (has_a && (int'(vs1.idx) % regs_of(a)) != 0) ||
          (has_b && (int'(vs2.idx) % regs_of(b)) != 0)) begin
        uops.push_back(vector_fault(u));
        return;
      end

      parts = 1;
      if (has_d && regs_of(d) > parts) parts = regs_of(d);
      if (has_a && regs_of(a) > parts) parts = regs_of(a);
      if (has_b && regs_of(b) > parts) parts = regs_of(b);
      log_parts  = log2_of(parts);
      old_needed = (!mask_dest && !vt.vta) || (!u.vec.vm && !vt.vma && !v0d);

      // Reduction chain
      if (group == VG_RED) begin
        int chain;
        chain = regs_of(l);
        for (int j = 0; j < chain; j++) begin
          uop_t c;
          c        = u;
          c.src[0] = (j == 0) ? vs1 : temp_reg(0);
          c.src[1] = offset_reg(vs2, j);
          c.dst    = (j == chain - 1) ? vd : temp_reg(0);
          c.src[2] = (j == chain - 1 && !vt.vta) ? vd : '0;
          if (j == chain - 1) push_logical(uops, c, 0, 0, 1, merge_imm(0, 0, 0, width, 2), 1);
          else uops.push_back(c);
        end
        return;
      end

      // Permutation chains
      if (group == VG_GATHER || group == VG_GATHER16 || group == VG_SLIDEUP || group == VG_SLIDEDOWN ||
          group == VG_SLIDE1UP || group == VG_SLIDE1DOWN || group == VG_COMPRESS) begin
        int chain;
        chain = regs_of(l);
        k     = log_parts - ((l > 0) ? l : 0);
        for (int p = 0; p < parts; p++) begin
          int   first;
          int   final_j;
          reg_t part_dst;
          uop_t merge;
          bit   partial;
          part_dst = offset_reg(vd, p >> k);
          partial  = regs_of(l) < parts && (p % (parts / regs_of(l))) != 0;
          case (group)
            VG_SLIDEUP: begin
              first   = 0;
              final_j = p;
            end
            VG_SLIDEDOWN, VG_COMPRESS: begin
              first   = p;
              final_j = chain - 1;
            end
            VG_SLIDE1UP: begin
              first   = (p > 0) ? p - 1 : 0;
              final_j = p;
            end
            VG_SLIDE1DOWN: begin
              first   = p;
              final_j = (p + 1 < chain) ? p + 1 : chain - 1;
            end
            default: begin
              first   = 0;
              final_j = chain - 1;
            end
          endcase
          for (int j = first; j <= final_j; j++) begin
            uop_t c;
            c        = u;
            c.dst    = temp_reg(p);
            c.src[1] = offset_reg(vs2, j);
            c.vec.vm = 1'b1;
            if (group == VG_GATHER && vs1.rclass == RC_VEC) c.src[0] = offset_reg(vs1, p);
            if (group == VG_GATHER16) c.src[0] = offset_reg(vs1, p >> (log_parts - ((a > 0) ? a : 0)));
            if (j == first) c.src[2] = (group == VG_SLIDEUP) ? offset_reg(vd, p) : '0;
            else c.src[2] = temp_reg(p);
            uops.push_back(c);
          end
          merge        = u;
          merge.cls    = CLS_VALU;
          merge.op     = OpVseqMerge;
          merge.dst    = part_dst;
          merge.src[0] = temp_reg(p);
          merge.src[1] = (partial || old_needed) ? part_dst : '0;
          merge.src[2] = '0;
          merge.imm    = merge_imm(p >> k, p % (1 << k), k, s, 0);
          uops.push_back(merge);
        end
        return;
      end

      if (acc && (u.op[8:6] == 3'b001 || u.op[8:6] == 3'b101) && !u.vec.vm) begin
        crack_masked_fp_macc(u, parts, l, s, width, uops);
        return;
      end

      // Element groups
      k = log_parts - ((has_d && d > 0) ? d : 0);
      for (int p = 0; p < parts; p++) begin
        uop_t c;
        bit   partial;
        int   dest_regs;
        c         = u;
        dest_regs = has_d ? regs_of(d) : 1;
        partial   = dest_regs < parts && (p % (parts / dest_regs)) != 0;
        if (has_d) c.dst = offset_reg(vd, p >> (log_parts - ((d > 0) ? d : 0)));
        if (has_a) c.src[0] = offset_reg(vs1, p >> (log_parts - ((a > 0) ? a : 0)));
        if (has_b) c.src[1] = offset_reg(vs2, p >> (log_parts - ((b > 0) ? b : 0)));
        if (group == VG_SCALAR_OUT || c.dst.rclass != RC_VEC) c.src[2] = '0;
        else if (acc || partial || old_needed) c.src[2] = c.dst;
        else c.src[2] = '0;
        push_logical(uops, c, p, acc, v0d, merge_imm(p >> k, p % (1 << k), k, width, layout), 1);
      end
    endfunction

    // Expected uops of one instruction at rename, in order, before fusion
    // and stack tracking
    function void expand(input logic [31:0] encoding, input logic [63:0] pc, input vtype_t vtype,
                         ref uop_t uops[$]);
      uop_t u;
      uops.delete();
      u = decode(encoding, pc);

      // Privilege faults
      priv_rule = -1;
      if (priv_checks_on && u.cls == CLS_SYSTEM && u.len32) priv_rule = privilege_rule(encoding, priv);
      if (priv_rule >= 0) begin
        uops.push_back(fault_uop(encoding, pc, 1'b1));
        return;
      end

      // Sequencer ROM
      if (u.cls == CLS_SYSTEM && u.op != OP_FENCE) begin
        uop_t head;
        head           = blank_uop(pc, u.len32);
        head.cls       = CLS_SYSTEM;
        head.crack_idx = CrackWidth'(0);
        head.crack_cnt = CrackWidth'(2);
        head.last      = 1'b0;
        if (u.op == OP_FENCE_I || u.op == OP_SFENCE_VMA) begin
          head.op  = OP_FENCE;
          head.imm = 32'h0000_00FF;
        end else begin
          head.op = OP_DRAIN;
        end
        u.crack_idx = CrackWidth'(1);
        u.crack_cnt = CrackWidth'(2);
        uops.push_back(head);
        uops.push_back(u);
        return;
      end

      if (u.cls == CLS_VALU || u.cls == CLS_VMEM) begin
        crack_vector(u, vtype, uops);
        foreach (uops[i]) begin
          uops[i].crack_idx = CrackWidth'(i % 32);
          uops[i].crack_cnt = (uops.size() <= 31) ? CrackWidth'(uops.size()) : '0;
          uops[i].last      = (i == uops.size() - 1);
        end
        return;
      end
      uops.push_back(u);
    endfunction

    // ------------------------------------------------------------------------
    // Fusion
    // ------------------------------------------------------------------------

    // Pair kind of two adjacent decoded uops with a shared destination, or
    // FUSE_NONE. A lui or auipc pair whose combined immediate does not fit
    // in 32 signed bits is not fused.
    static function fuse_kind_e fusion_kind(uop_t first, uop_t second);
      longint combined;
      if (first.dst.rclass != RC_INT || second.dst != first.dst) return FUSE_NONE;
      combined = longint'($signed(first.imm)) + longint'($signed(second.imm));
      if (first.cls == CLS_ALU && (first.op == OP_LUI || first.op == OP_AUIPC)) begin
        if (second.src[0] != first.dst) return FUSE_NONE;
        if (combined > 64'sh7FFF_FFFF || combined < -64'sh8000_0000) return FUSE_NONE;
        if (second.cls == CLS_ALU && second.op == OP_ADD && second.src[1].rclass == RC_NONE) begin
          return (first.op == OP_LUI) ? FUSE_LUI_ADDI : FUSE_AUIPC_ADDI;
        end
        if (first.op == OP_AUIPC && second.cls == CLS_JUMP && second.op == OP_JALR) return FUSE_AUIPC_JALR;
        if (first.op == OP_AUIPC && second.cls == CLS_LOAD && second.op == OpWidth'(3'b011)) return FUSE_AUIPC_LD;
        return FUSE_NONE;
      end
      if (first.cls == CLS_ALU && first.op == OP_SLL && first.src[1].rclass == RC_NONE) begin
        if (second.cls == CLS_ALU && second.op == OP_SRL && second.src[1].rclass == RC_NONE &&
            second.src[0] == first.dst) return FUSE_SLLI_SRLI;
        if (second.cls == CLS_ALU && second.op == OP_ADD && second.src[1].rclass != RC_NONE &&
            (second.src[0] == first.dst || second.src[1] == first.dst)) return FUSE_SLLI_ADD;
        return FUSE_NONE;
      end
      if (first.cls == CLS_ALU && first.op == OP_ADD && first.src[1].rclass != RC_NONE) begin
        if (second.cls == CLS_LOAD && second.op == OpWidth'(3'b011) && second.src[0] == first.dst) begin
          return FUSE_ADD_LD;
        end
      end
      return FUSE_NONE;
    endfunction

    // Checks a fused uop against the two instructions it stands for
    function string check_fused(logic [31:0] first_encoding, logic [31:0] second_encoding,
                                logic [63:0] pc, uop_t fused);
      uop_t       first;
      uop_t       second;
      fuse_kind_e kind;
      first  = decode(first_encoding, pc);
      second = decode(second_encoding, pc + (first.len32 ? 4 : 2));
      kind   = fusion_kind(first, second);
      if (!fusion_on) return "fused uop while fusion is off";
      if (kind == FUSE_NONE) return "the pair is not fusible";
      if (fused.fuse != kind) return $sformatf("fusion kind %0d, expected %0d", fused.fuse, kind);
      if (fused.dst != first.dst) return "fused destination differs from the shared destination";
      if (fused.len32 != first.len32 || fused.len32_2 != second.len32) return "fused lengths differ";
      if (kind inside {FUSE_LUI_ADDI, FUSE_AUIPC_ADDI, FUSE_AUIPC_JALR, FUSE_AUIPC_LD}) begin
        if (fused.imm != first.imm + second.imm) return "fused immediate is not the sum of both";
      end
      return "";
    endfunction

    // ------------------------------------------------------------------------
    // Stack-pointer tracker
    // ------------------------------------------------------------------------

    static function bit is_sp(reg_t r);
      return r.rclass == RC_INT && r.idx == 6'd2;
    endfunction

    static function bit is_sp_adjust(uop_t u);
      return u.cls == CLS_ALU && u.op == OP_ADD && is_sp(u.dst) && is_sp(u.src[0]) &&
             u.src[1].rclass == RC_NONE;
    endfunction

    static function bit fits_delta(int value);
      return value >= -(1 << (SpDeltaWidth - 1)) && value < (1 << (SpDeltaWidth - 1));
    endfunction

    // Applies the stack tracker to the uops of one instruction. Returns 1
    // and the sync uop when one goes ahead of them; delta is updated.
    function bit track_sp(ref uop_t uops[$], ref int delta, output uop_t sync);
      bit rebased;
      bit touches;
      sync = '0;
      if (!sp_tracker_on || uops.size() == 0) return 0;

      // Absorbed adjustment
      if (uops.size() == 1 && is_sp_adjust(uops[0]) && fits_delta(delta + int'($signed(uops[0].imm)))) begin
        delta         += int'($signed(uops[0].imm));
        uops[0].op     = OP_SP_ADJUST;
        uops[0].dst    = '0;
        uops[0].src[0] = '0;
        return 0;
      end

      // Rebased access or address
      rebased = uops.size() == 1 && is_sp(uops[0].src[0]) && !is_sp(uops[0].dst) &&
                !is_sp(uops[0].src[1]) && !is_sp(uops[0].src[2]) &&
                (uops[0].cls == CLS_LOAD || uops[0].cls == CLS_STORE ||
                 (uops[0].cls == CLS_ALU && uops[0].op == OP_ADD && uops[0].src[1].rclass == RC_NONE));
      if (rebased) begin
        uops[0].imm = uops[0].imm + 32'(delta);
        return 0;
      end

      // Any other read or write of sp
      touches = 0;
      foreach (uops[i]) begin
        if (is_sp(uops[i].dst) || is_sp(uops[i].src[0]) || is_sp(uops[i].src[1]) || is_sp(uops[i].src[2])) begin
          touches = 1;
        end
      end
      if (!touches && !is_sp_adjust(uops[0])) return 0;
      if (delta == 0 && !is_sp_adjust(uops[0])) return 0;
      sync        = blank_uop(64'h0, uops[0].len32);
      sync.offset = uops[0].offset;
      sync.cls    = CLS_ALU;
      sync.op     = OP_SP_SYNC;
      sync.dst    = int_reg(5'd2);
      sync.src[0] = int_reg(5'd2);
      sync.imm    = 32'(delta);
      delta       = 0;

      // An adjustment that overflowed is absorbed after the sync
      if (is_sp_adjust(uops[0]) && uops.size() == 1) begin
        delta          = int'($signed(uops[0].imm));
        uops[0].op     = OP_SP_ADJUST;
        uops[0].dst    = '0;
        uops[0].src[0] = '0;
      end
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Comparison
    // ------------------------------------------------------------------------

    static function string describe(uop_t u);
      return $sformatf("cls %0d op %h dst %h src %h %h %h imm %h off %0d len32 %0d crack %0d/%0d vm %0d last %0d",
                       u.cls, u.op, u.dst, u.src[0], u.src[1], u.src[2], u.imm, $signed(u.offset), u.len32,
                       u.crack_idx, u.crack_cnt, u.vec.vm, u.last);
    endfunction

    static function string compare(uop_t expected, uop_t actual);
      string text;
      text = "";
      if (actual.cls != expected.cls) text = {text, $sformatf(" cls %0d/%0d", actual.cls, expected.cls)};
      if (actual.op != expected.op) text = {text, $sformatf(" op %h/%h", actual.op, expected.op)};
      if (actual.rm != expected.rm) text = {text, $sformatf(" rm %0d/%0d", actual.rm, expected.rm)};
      if (actual.dst != expected.dst) text = {text, $sformatf(" dst %h/%h", actual.dst, expected.dst)};
      for (int i = 0; i < 3; i++) begin
        if (actual.src[i] != expected.src[i]) begin
          text = {text, $sformatf(" src%0d %h/%h", i, actual.src[i], expected.src[i])};
        end
      end
      if (actual.imm != expected.imm) text = {text, $sformatf(" imm %h/%h", actual.imm, expected.imm)};
      if (actual.offset != expected.offset) begin
        text = {text, $sformatf(" offset %0d/%0d", actual.offset, expected.offset)};
      end
      if (actual.offset2 != expected.offset2) text = {text, " offset2"};
      if (actual.len32 != expected.len32) text = {text, " len32"};
      if (actual.len32_2 != expected.len32_2) text = {text, " len32_2"};
      if (actual.fuse != expected.fuse) text = {text, " fuse"};
      if (actual.mf_store != expected.mf_store) text = {text, " mf_store"};
      if (actual.cf != expected.cf) text = {text, $sformatf(" cf %0d/%0d", actual.cf, expected.cf)};
      if (actual.crack_idx != expected.crack_idx || actual.crack_cnt != expected.crack_cnt) begin
        text = {text, $sformatf(" crack %0d of %0d / %0d of %0d", actual.crack_idx, actual.crack_cnt,
                                expected.crack_idx, expected.crack_cnt)};
      end
      if (actual.vec != expected.vec) text = {text, $sformatf(" vec %h/%h", actual.vec, expected.vec)};
      if (actual.last != expected.last) text = {text, " last"};
      if (actual.tval_sel != expected.tval_sel) text = {text, " tval_sel"};
      if (text != "") text = {"field actual/expected:", text};
      return text;
    endfunction

  endclass

endpackage
