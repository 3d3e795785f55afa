// ============================================================================
// flu_rvc_expand.sv
// RV64C expansion to 32-bit encodings
// ============================================================================

module flu_rvc_expand
  import flu_decode_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [15:0] parcel_i,
    output logic [31:0] inst_o,
    output logic        illegal_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Encoders
  // --------------------------------------------------------------------------

  function automatic logic [31:0] enc_r(logic [6:0] upper, logic [4:0] source2, logic [4:0] source1,
                                        logic [2:0] minor, logic [4:0] dest, logic [6:0] major);
    return {upper, source2, source1, minor, dest, major};
  endfunction

  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] source1, logic [2:0] minor,
                                        logic [4:0] dest, logic [6:0] major);
    return {imm, source1, minor, dest, major};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] source2, logic [4:0] source1,
                                        logic [2:0] minor, logic [6:0] major);
    return {imm[11:5], source2, source1, minor, imm[4:0], major};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] imm, logic [4:0] source2, logic [4:0] source1,
                                        logic [2:0] minor);
    return {imm[12], imm[10:5], source2, source1, minor, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] imm, logic [4:0] dest);
    return {imm[20], imm[10:1], imm[11], imm[19:12], dest, OPC_JAL};
  endfunction

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegLink = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  logic [15:0] p;
  logic [ 2:0] funct3;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;

  logic [11:0] imm_ci;
  logic [ 5:0] shamt;
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  logic [11:0] off_word;
  logic [11:0] off_double;
  logic [11:0] off_lwsp;
  logic [11:0] off_ldsp;
  logic [11:0] off_swsp;
  logic [11:0] off_sdsp;
  logic [20:1] off_jump;
  logic [12:1] off_branch;

  assign p            = parcel_i;
  assign funct3       = p[15:13];
  assign rd           = p[11:7];
  assign rs2          = p[6:2];
  assign rd_short     = {2'b01, p[4:2]};
  assign rs1_short    = {2'b01, p[9:7]};

  assign imm_ci       = {{6{p[12]}}, p[12], p[6:2]};
  assign shamt        = {p[12], p[6:2]};
  assign imm_addi4spn = {2'b00, p[10:7], p[12:11], p[5], p[6], 2'b00};
  assign imm_addi16sp = {{2{p[12]}}, p[12], p[4:3], p[5], p[2], p[6], 4'b0000};
  assign imm_lui      = {{14{p[12]}}, p[12], p[6:2]};
  assign off_word     = {5'b0, p[5], p[12:10], p[6], 2'b00};
  assign off_double   = {4'b0, p[6:5], p[12:10], 3'b000};
  assign off_lwsp     = {4'b0, p[3:2], p[12], p[6:4], 2'b00};
  assign off_ldsp     = {3'b0, p[4:2], p[12], p[6:5], 3'b000};
  assign off_swsp     = {4'b0, p[8:7], p[12:9], 2'b00};
  assign off_sdsp     = {3'b0, p[9:7], p[12:10], 3'b000};
  assign off_jump     = {{10{p[12]}}, p[8], p[10:9], p[6], p[7], p[2], p[11], p[5:3]};
  assign off_branch   = {{5{p[12]}}, p[6:5], p[2], p[11:10], p[4:3]};

  // --------------------------------------------------------------------------
  // Expansion
  // --------------------------------------------------------------------------

  always_comb begin
    inst_o    = '0;
    illegal_o = 1'b0;

    unique case (p[1:0])
      // Quadrant 0
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            inst_o    = enc_i(imm_addi4spn, RegSp, 3'b000, rd_short, OPC_OP_IMM);
            illegal_o = (imm_addi4spn == '0);
          end
          3'b001:  inst_o = enc_i(off_double, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
          3'b010:  inst_o = enc_i(off_word, rs1_short, 3'b010, rd_short, OPC_LOAD);
          3'b011:  inst_o = enc_i(off_double, rs1_short, 3'b011, rd_short, OPC_LOAD);
          3'b101:  inst_o = enc_s(off_double, rd_short, rs1_short, 3'b011, OPC_STORE_FP);
          3'b110:  inst_o = enc_s(off_word, rd_short, rs1_short, 3'b010, OPC_STORE);
          3'b111:  inst_o = enc_s(off_double, rd_short, rs1_short, 3'b011, OPC_STORE);
          default: illegal_o = 1'b1;
        endcase
      end

      // Quadrant 1
      2'b01: begin
        unique case (funct3)
          3'b000:  inst_o = enc_i(imm_ci, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            inst_o    = enc_i(imm_ci, rd, 3'b000, rd, OPC_OP_IMM_32);
            illegal_o = (rd == RegZero);
          end
          3'b010:  inst_o = enc_i(imm_ci, RegZero, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            if (rd == RegSp) begin
              inst_o    = enc_i(imm_addi16sp, RegSp, 3'b000, RegSp, OPC_OP_IMM);
              illegal_o = (imm_addi16sp == '0);
            end else begin
              inst_o    = {imm_lui, rd, OPC_LUI};
              illegal_o = (shamt == '0);
            end
          end
          3'b100: begin
            unique case (p[11:10])
              2'b00: inst_o = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b01: inst_o = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b10: inst_o = enc_i(imm_ci, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
              default: begin
                unique case ({
                  p[12], p[6:5]
                })
                  3'b000:
                  inst_o = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP);
                  3'b001:
                  inst_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b100, rs1_short, OPC_OP);
                  3'b010:
                  inst_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b110, rs1_short, OPC_OP);
                  3'b011:
                  inst_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b111, rs1_short, OPC_OP);
                  3'b100:
                  inst_o = enc_r(7'b0100000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  3'b101:
                  inst_o = enc_r(7'b0000000, rd_short, rs1_short, 3'b000, rs1_short, OPC_OP_32);
                  default: illegal_o = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  inst_o = enc_j(off_jump, RegZero);
          3'b110:  inst_o = enc_b(off_branch, RegZero, rs1_short, 3'b000);
          default: inst_o = enc_b(off_branch, RegZero, rs1_short, 3'b001);
        endcase
      end

      // Quadrant 2
      2'b10: begin
        unique case (funct3)
          3'b000:  inst_o = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001:  inst_o = enc_i(off_ldsp, RegSp, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            inst_o    = enc_i(off_lwsp, RegSp, 3'b010, rd, OPC_LOAD);
            illegal_o = (rd == RegZero);
          end
          3'b011: begin
            inst_o    = enc_i(off_ldsp, RegSp, 3'b011, rd, OPC_LOAD);
            illegal_o = (rd == RegZero);
          end
          3'b100: begin
            if (!p[12]) begin
              if (rs2 == RegZero) begin
                inst_o    = enc_i('0, rd, 3'b000, RegZero, OPC_JALR);
                illegal_o = (rd == RegZero);
              end else begin
                inst_o = enc_r(7'b0000000, rs2, RegZero, 3'b000, rd, OPC_OP);
              end
            end else if (rs2 == RegZero) begin
              if (rd == RegZero) begin
                inst_o = 32'h0010_0073;
              end else begin
                inst_o = enc_i('0, rd, 3'b000, RegLink, OPC_JALR);
              end
            end else begin
              inst_o = enc_r(7'b0000000, rs2, rd, 3'b000, rd, OPC_OP);
            end
          end
          3'b101:  inst_o = enc_s(off_sdsp, rs2, RegSp, 3'b011, OPC_STORE_FP);
          3'b110:  inst_o = enc_s(off_swsp, rs2, RegSp, 3'b010, OPC_STORE);
          default: inst_o = enc_s(off_sdsp, rs2, RegSp, 3'b011, OPC_STORE);
        endcase
      end

      default: illegal_o = 1'b1;
    endcase
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(ExpansionIsFullLength_A, !illegal_o |-> (inst_o[1:0] == 2'b11))
  `FLU_ASSERT(QuadrantThreeNotExpanded_A, (parcel_i[1:0] == 2'b11) |-> illegal_o)

endmodule
