// ============================================================================
// flu_uop_cache.sv
// Decoded uop cache with way banks and delivery
// ============================================================================

module flu_uop_cache
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  cfg_t                                  cfg_i,
    input  context_t                              context_i,
    input  logic            [  UcLookupPorts-1:0] lookup_valid_i,
    input  uc_lookup_t                            lookup_i           [UcLookupPorts],
    output logic            [  UcLookupPorts-1:0] lookup_resp_valid_o,
    output uc_lookup_resp_t                       lookup_resp_o      [UcLookupPorts],
    input  logic            [     UcReqPorts-1:0] req_valid_i,
    input  uc_req_t                               req_i              [   UcReqPorts],
    output logic            [UcReqCountWidth-1:0] req_take_o,
    output logic                                  dlv_valid_o,
    output uc_beat_t                              dlv_o,
    input  logic                                  dlv_ready_i,
    input  logic                                  fill_valid_i,
    input  uc_fill_t                              fill_i,
    input  logic                                  ic_evict_valid_i,
    input  ic_ref_t                               ic_evict_i,
    input  logic                                  ic_flush_all_i,
    input  logic                                  fence_i_i,
    input  logic                                  sfence_valid_i,
    input  logic                                  flush_all_i,
    input  fetch_flush_t                          fetch_flush_i,
    output logic                                  uop_cache_miss_o
);

  `include "flu_assert.svh"

  // Port stub until the delivery pipeline lands
  assign lookup_resp_valid_o = '0;
  assign lookup_resp_o       = '{default: '0};
  assign req_take_o          = '0;
  assign dlv_valid_o         = 1'b0;
  assign dlv_o               = '0;
  assign uop_cache_miss_o    = 1'b0;

endmodule
