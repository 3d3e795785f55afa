// ============================================================================
// flu_ram_sp.sv
// Single-port RAM wrapper, macro tiles or flops
// ============================================================================

// Read data appears in the cycle after a read request and holds until the
// next read. A write returns no data. Arrays of more than 4,096 bits map to
// ASAP7 fakeram tiles; the shape must then be one the table below supports.
module flu_ram_sp #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

`include "flu_assert.svh"

  localparam int unsigned Bits = Depth * Width;
  localparam bit UseMacro = (Bits > 4096);
  localparam bit Tile64x256  = UseMacro && (Depth == 64)  && (Width % 256 == 0);
  localparam bit Tile256x256 = UseMacro && (Depth == 256) && (Width % 256 == 0);
  localparam bit Tile256x64  = UseMacro && (Depth == 256) && (Width % 64 == 0) && !Tile256x256;
  localparam bit Tile512x8   = UseMacro && (Depth == 512) && (Width % 8 == 0);
  localparam bit Tile2048x39 = UseMacro && (Depth == 2048) && (Width % 39 == 0);

  // --------------------------------------------------------------------------
  // Macro tiles
  // --------------------------------------------------------------------------

  if (Tile64x256) begin : g_64x256
    for (genvar column = 0; column < Width / 256; column++) begin : g_column
      fakeram7_64x256 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wdata_i[column*256+:256]),
        .rd_out  (rdata_o[column*256+:256])
      );
    end
  end else if (Tile256x256) begin : g_256x256
    for (genvar column = 0; column < Width / 256; column++) begin : g_column
      fakeram7_256x256 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wdata_i[column*256+:256]),
        .rd_out  (rdata_o[column*256+:256])
      );
    end
  end else if (Tile256x64) begin : g_256x64
    for (genvar column = 0; column < Width / 64; column++) begin : g_column
      fakeram_256x64 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wdata_i[column*64+:64]),
        .rd_out  (rdata_o[column*64+:64])
      );
    end
  end else if (Tile512x8) begin : g_512x8
    for (genvar column = 0; column < Width / 8; column++) begin : g_column
      fakeram_512x8 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wdata_i[column*8+:8]),
        .rd_out  (rdata_o[column*8+:8])
      );
    end
  end else if (Tile2048x39) begin : g_2048x39
    for (genvar column = 0; column < Width / 39; column++) begin : g_column
      fakeram7_2048x39 u_macro (
        .clk     (clk_i),
        .ce_in   (req_i),
        .we_in   (we_i),
        .addr_in (addr_i),
        .wd_in   (wdata_i[column*39+:39]),
        .rd_out  (rdata_o[column*39+:39])
      );
    end

  // --------------------------------------------------------------------------
  // Flops
  // --------------------------------------------------------------------------

  end else if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q   [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_unsupported
    `FLU_ASSERT_INIT(ShapeSupported_A, 1'b0)
    assign rdata_o = '0;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(ReqKnown_A, req_i)
  `FLU_ASSERT(AddrKnown_A, req_i |-> !$isunknown(addr_i))
  `FLU_ASSERT(AddrInRange_A, req_i |-> (int'(addr_i) < int'(Depth)))

endmodule
