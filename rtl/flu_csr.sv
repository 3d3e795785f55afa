// ============================================================================
// flu_csr.sv
// Configuration registers and status read port
// ============================================================================

module flu_csr
  import flu_pkg::*;
#(
    parameter logic [CfgDataWidth-1:0] IdValue = 32'h464C_5501
) (
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Register port
    // --------------------------------------------------------------------------
    input  logic                    cfg_valid_i,
    output logic                    cfg_ready_o,
    input  logic                    cfg_write_i,
    input  logic [CfgAddrWidth-1:0] cfg_addr_i,
    input  logic [CfgDataWidth-1:0] cfg_wdata_i,
    output logic                    cfg_rvalid_o,
    output logic [CfgDataWidth-1:0] cfg_rdata_o,

    // --------------------------------------------------------------------------
    // Configuration and status
    // --------------------------------------------------------------------------
    output cfg_t cfg_o,
    input  logic status_started_i,
    input  logic status_bp_ready_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Field positions
  // --------------------------------------------------------------------------

  localparam int unsigned DisableL0Btb = 0;
  localparam int unsigned DisableTage = 1;
  localparam int unsigned DisableInd = 2;
  localparam int unsigned DisableRas = 3;
  localparam int unsigned DisableUopCache = 4;
  localparam int unsigned DisableLoopBuffer = 5;
  localparam int unsigned DisableFusion = 6;
  localparam int unsigned DisableSpTracker = 7;
  localparam int unsigned DisablePrefetch = 8;
  localparam int unsigned DisableBits = 9;
  localparam int unsigned FuseBits = 7;

  localparam int unsigned StatusStarted = 0;
  localparam int unsigned StatusBpReady = 1;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic [ DisableBits-1:0] disable_q;
  logic [    FuseBits-1:0] fuse_disable_q;
  logic                    ready_q;
  logic                    rvalid_q;
  logic [CfgDataWidth-1:0] rdata_q;
  logic [CfgDataWidth-1:0] read_value;
  logic                    access;

  assign cfg_ready_o = ready_q;
  assign access      = cfg_valid_i && ready_q;

  always_comb begin
    read_value = '0;
    unique case (cfg_addr_i)
      CFG_DISABLE:      read_value[DisableBits-1:0] = disable_q;
      CFG_FUSE_DISABLE: read_value[FuseBits-1:0] = fuse_disable_q;
      CFG_STATUS: begin
        read_value[StatusStarted] = status_started_i;
        read_value[StatusBpReady] = status_bp_ready_i;
      end
      CFG_ID:           read_value = IdValue;
      default:          read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= 1'b0;
      disable_q      <= '0;
      fuse_disable_q <= '0;
      rvalid_q       <= 1'b0;
      rdata_q        <= '0;
    end else begin
      ready_q  <= 1'b1;
      rvalid_q <= access && !cfg_write_i;
      if (access && !cfg_write_i) begin
        rdata_q <= read_value;
      end

      // Writes to read-only and unused addresses are dropped
      if (access && cfg_write_i) begin
        if (cfg_addr_i == CFG_DISABLE) begin
          disable_q <= cfg_wdata_i[DisableBits-1:0];
        end
        if (cfg_addr_i == CFG_FUSE_DISABLE) begin
          fuse_disable_q <= cfg_wdata_i[FuseBits-1:0];
        end
      end
    end
  end

  assign cfg_rvalid_o = rvalid_q;
  assign cfg_rdata_o  = rdata_q;

  // --------------------------------------------------------------------------
  // Configuration output
  // --------------------------------------------------------------------------

  always_comb begin
    cfg_o                 = '0;
    cfg_o.l0_btb_off      = disable_q[DisableL0Btb];
    cfg_o.tage_off        = disable_q[DisableTage];
    cfg_o.ind_off         = disable_q[DisableInd];
    cfg_o.ras_off         = disable_q[DisableRas];
    cfg_o.uop_cache_off   = disable_q[DisableUopCache];
    cfg_o.loop_buffer_off = disable_q[DisableLoopBuffer];
    cfg_o.fusion_off      = disable_q[DisableFusion];
    cfg_o.sp_tracker_off  = disable_q[DisableSpTracker];
    cfg_o.prefetch_off    = disable_q[DisablePrefetch];
    cfg_o.fuse_pair_off   = fuse_disable_q;
  end

  // Only the low bits of the written word hold fields
  logic unused_wdata;
  assign unused_wdata = ^cfg_wdata_i[CfgDataWidth-1:DisableBits];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(ReadDataOneCycle_A, (access && !cfg_write_i) |=> cfg_rvalid_o)
  `FLU_ASSERT(NoSpuriousReadData_A, cfg_rvalid_o |-> $past(access && !cfg_write_i))
  `FLU_ASSERT_KNOWN(ReadyKnown_A, cfg_ready_o)
  `FLU_ASSERT_KNOWN(RequestKnown_A, cfg_valid_i)

endmodule
