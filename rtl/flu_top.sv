// ============================================================================
// flu_top.sv
// Fluela-IFU instruction front end, top level
// ============================================================================

module flu_top
  import flu_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // --------------------------------------------------------------------------
  // Rename
  // --------------------------------------------------------------------------
  output logic [RenameWidth-1:0]      rename_valid_o,
  output rename_uop_t                 rename_uop_o [RenameWidth],
  input  logic                        rename_ready_i,

  // --------------------------------------------------------------------------
  // Resolution, retire, trap and redirect
  // --------------------------------------------------------------------------
  input  logic                        resolve_valid_i,
  output logic                        resolve_ready_o,
  input  resolve_t                    resolve_i,

  input  logic                        retire_valid_i,
  output logic                        retire_ready_o,
  input  ftq_ptr_t                    retire_ftq_i,

  input  logic                        redirect_valid_i,
  output logic                        redirect_ready_o,
  input  redirect_t                   redirect_i,

  // --------------------------------------------------------------------------
  // Page-table walker
  // --------------------------------------------------------------------------
  output logic                        walk_req_valid_o,
  input  logic                        walk_req_ready_i,
  output walk_req_t                   walk_req_o,

  input  logic                        walk_resp_valid_i,
  output logic                        walk_resp_ready_o,
  input  walk_resp_t                  walk_resp_i,

  // --------------------------------------------------------------------------
  // AXI4 read master
  // --------------------------------------------------------------------------
  output logic                        axi_ar_valid_o,
  input  logic                        axi_ar_ready_i,
  output logic [PaWidth-1:0]          axi_ar_addr_o,
  output logic [MissIdWidth-1:0]      axi_ar_id_o,
  output logic [7:0]                  axi_ar_len_o,
  output logic [2:0]                  axi_ar_size_o,
  output logic [1:0]                  axi_ar_burst_o,
  output logic [3:0]                  axi_ar_cache_o,
  output logic [2:0]                  axi_ar_prot_o,

  input  logic                        axi_r_valid_i,
  output logic                        axi_r_ready_o,
  input  logic [AxiDataWidth-1:0]     axi_r_data_i,
  input  logic [MissIdWidth-1:0]      axi_r_id_i,
  input  logic [1:0]                  axi_r_resp_i,
  input  logic                        axi_r_last_i,

  // --------------------------------------------------------------------------
  // Line invalidate
  // --------------------------------------------------------------------------
  input  logic                        inval_valid_i,
  output logic                        inval_ready_o,
  input  line_addr_t                  inval_line_i,

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------
  input  logic                        cfg_valid_i,
  output logic                        cfg_ready_o,
  input  logic                        cfg_write_i,
  input  logic [CfgAddrWidth-1:0]     cfg_addr_i,
  input  logic [CfgDataWidth-1:0]     cfg_wdata_i,
  output logic                        cfg_rvalid_o,
  output logic [CfgDataWidth-1:0]     cfg_rdata_o,

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  output event_t                      events_o
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic rst_sync_n;

  flu_reset_sync u_reset_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Ports not yet driven by a unit
  // --------------------------------------------------------------------------

  assign rename_valid_o = '0;
  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_rename_slot
    assign rename_uop_o[slot] = '0;
  end

  assign resolve_ready_o   = 1'b0;
  assign retire_ready_o    = 1'b0;
  assign redirect_ready_o  = 1'b0;

  assign walk_req_valid_o  = 1'b0;
  assign walk_req_o        = '0;
  assign walk_resp_ready_o = 1'b0;

  assign axi_ar_valid_o    = 1'b0;
  assign axi_ar_addr_o     = '0;
  assign axi_ar_id_o       = '0;
  assign axi_ar_len_o      = 8'd1;
  assign axi_ar_size_o     = 3'd5;
  assign axi_ar_burst_o    = 2'b10;
  assign axi_ar_cache_o    = 4'b0010;
  assign axi_ar_prot_o     = 3'b100;
  assign axi_r_ready_o     = rst_sync_n;

  assign inval_ready_o     = 1'b0;

  assign cfg_ready_o       = 1'b0;
  assign cfg_rvalid_o      = 1'b0;
  assign cfg_rdata_o       = '0;

  assign events_o          = '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(RenameValidContiguous_A,
              ((rename_valid_o + RenameWidth'(1)) & rename_valid_o) == '0)

endmodule
