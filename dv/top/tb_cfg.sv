// ============================================================================
// tb_cfg.sv
// Configuration register port driver
// ============================================================================

module tb_cfg
  import flu_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  output logic                    valid_o,
  input  logic                    ready_i,
  output logic                    write_o,
  output logic [CfgAddrWidth-1:0] addr_o,
  output logic [CfgDataWidth-1:0] wdata_o,
  input  logic                    rvalid_i,
  input  logic [CfgDataWidth-1:0] rdata_i
);

  int unsigned timeouts;

  initial begin
    valid_o  = 1'b0;
    write_o  = 1'b0;
    addr_o   = '0;
    wdata_o  = '0;
    timeouts = 0;
  end

  // Both tasks give up after 1,000 cycles so that a dead port fails the
  // test instead of hanging it.
  task automatic write(input logic [CfgAddrWidth-1:0] address, input logic [CfgDataWidth-1:0] data,
                       output bit ok);
    int unsigned waited;
    @(posedge clk_i);
    valid_o <= 1'b1;
    write_o <= 1'b1;
    addr_o  <= address;
    wdata_o <= data;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!ready_i && waited < 1000);
    valid_o <= 1'b0;
    write_o <= 1'b0;
    ok = ready_i;
    if (!ok) timeouts++;
  endtask

  task automatic read(input logic [CfgAddrWidth-1:0] address, output logic [CfgDataWidth-1:0] data,
                      output bit ok);
    int unsigned waited;
    @(posedge clk_i);
    valid_o <= 1'b1;
    write_o <= 1'b0;
    addr_o  <= address;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!ready_i && waited < 1000);
    valid_o <= 1'b0;
    ok = ready_i;
    data = '0;
    if (ok) begin
      @(posedge clk_i);
      ok   = rvalid_i;
      data = rdata_i;
    end
    if (!ok) timeouts++;
  endtask

endmodule
