// ============================================================================
// flu_seq_rom.sv
// Constant uop sequences of serializing system instructions
// ============================================================================

module flu_seq_rom
  import flu_pkg::*;
  import flu_seq_pkg::*;
#(
    parameter int unsigned ReadPorts = SeqWidth
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic     [OpWidth-1:0] op_i,
    input  logic     [        2:0] index_i[ReadPorts],
    output logic     [        2:0] count_o,
    output rom_uop_t               uop_o  [ReadPorts]
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------

  localparam rom_uop_t Drain = '{op: OP_DRAIN, keep: 1'b0, imm: 12'h000};
  localparam rom_uop_t Fence = '{op: OP_FENCE, keep: 1'b0, imm: FenceAllImm};
  localparam rom_uop_t Self = '{op: '0, keep: 1'b1, imm: 12'h000};

  rom_uop_t first;

  always_comb begin
    unique case (op_i)
      OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_CSRRWI, OP_CSRRSI, OP_CSRRCI,
      OP_ECALL, OP_EBREAK, OP_MRET, OP_SRET, OP_WFI: begin
        count_o = 3'd2;
        first   = Drain;
      end
      OP_FENCE_I, OP_SFENCE_VMA: begin
        count_o = 3'd2;
        first   = Fence;
      end
      default: begin
        count_o = 3'd1;
        first   = Self;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  // The instruction itself is always the last uop of its sequence
  for (genvar port = 0; port < ReadPorts; port++) begin : g_port
    always_comb begin
      if ((count_o == 3'd2) && (index_i[port] == 3'd0)) begin
        uop_o[port] = first;
      end else begin
        uop_o[port]    = Self;
        uop_o[port].op = op_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_INIT(RomFitsPorts_A, RomMaxUops <= ReadPorts)
  `FLU_ASSERT(CountKnown_A, !$isunknown(count_o))

endmodule
