// ============================================================================
// flu_decode_priv.sv
// Static privilege rules of system instructions
// ============================================================================

module flu_decode_priv
  import flu_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic  [31:0] inst_i,
    input  logic         rvc_i,
    input  priv_e        priv_i,
    output logic         illegal_o
);

  `include "flu_assert.svh"

  localparam logic [6:0] OpcodeSystem = 7'b1110011;

  localparam logic [31:0] InstSret = 32'h1020_0073;
  localparam logic [31:0] InstMret = 32'h3020_0073;
  localparam logic [31:0] InstWfi = 32'h1050_0073;

  localparam logic [6:0] Funct7SfenceVma = 7'b0001001;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------

  // CSR number bits [11:8]: read-only mark and lowest privilege
  logic       system;
  logic [2:0] funct3;
  logic [4:0] rs1;
  logic [3:0] csr_high;

  assign system   = !rvc_i && (inst_i[6:0] == OpcodeSystem);
  assign funct3   = inst_i[14:12];
  assign rs1      = inst_i[19:15];
  assign csr_high = inst_i[31:28];

  logic below_s;
  logic below_m;

  assign below_s = (priv_i == PRIV_U);
  assign below_m = (priv_i != PRIV_M);

  // --------------------------------------------------------------------------
  // Returns, wfi and sfence.vma
  // --------------------------------------------------------------------------

  logic mret;
  logic sret;
  logic wfi;
  logic sfence_vma;

  assign mret       = system && (inst_i == InstMret);
  assign sret       = system && (inst_i == InstSret);
  assign wfi        = system && (inst_i == InstWfi);
  assign sfence_vma = system && (funct3 == 3'b000) && (inst_i[31:25] == Funct7SfenceVma);

  // --------------------------------------------------------------------------
  // CSR accesses
  // --------------------------------------------------------------------------

  // csrrs and csrrc with rs1 x0, and their immediate forms with a zero
  // immediate, only read
  logic csr_access;
  logic csr_write;
  logic csr_level_high;
  logic csr_read_only;

  assign csr_access = system && (funct3[1:0] != 2'b00);
  assign csr_write = (funct3[1:0] == 2'b01) || (rs1 != 5'd0);
  assign csr_level_high = (csr_high[1:0] > priv_i);
  assign csr_read_only = (csr_high[3:2] == 2'b11);

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  assign illegal_o = (mret && below_m) || ((sret || wfi || sfence_vma) && below_s) ||
      (csr_access && (csr_level_high || (csr_write && csr_read_only)));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(PrivKnown_A, priv_i)
  `FLU_ASSERT(PrivOnlySystem_A, illegal_o |-> system)
  `FLU_ASSERT(PrivMachineReadOnly_A,
              (illegal_o && (priv_i == PRIV_M)) |-> (csr_access && csr_read_only))

endmodule
