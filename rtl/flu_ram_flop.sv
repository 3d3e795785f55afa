// ============================================================================
// flu_ram_flop.sv
// Flop array, one write port and several read ports
// ============================================================================

// Reads are combinational. A write is seen by reads in the following cycle.
// The contents are not reset; users keep their own reset valid bits.
module flu_ram_flop #(
  parameter int unsigned Depth     = 64,
  parameter int unsigned Width     = 32,
  parameter int unsigned ReadPorts = 1,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i,
  input  logic [AddrWidth-1:0] raddr_i [ReadPorts],
  output logic [Width-1:0]     rdata_o [ReadPorts]
);

`include "flu_assert.svh"

  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  for (genvar port = 0; port < ReadPorts; port++) begin : g_read
    assign rdata_o[port] = mem_q[raddr_i[port]];
  end

  `FLU_ASSERT(WriteAddrKnown_A, we_i |-> !$isunknown(waddr_i))
  `FLU_ASSERT(WriteAddrInRange_A, we_i |-> (int'(waddr_i) < int'(Depth)))

endmodule
