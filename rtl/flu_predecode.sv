// ============================================================================
// flu_predecode.sv
// Instruction boundaries of one fetched window
// ============================================================================

module flu_predecode
  import flu_pkg::*;
  import flu_decode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // I-cache
    input  logic         fetch_resp_valid_i,
    input  fetch_resp_t  fetch_resp_i,
    output logic         fetch_resp_ready_o,
    input  fetch_flush_t fetch_flush_i,

    // Aligner
    output logic       win_valid_o,
    output pd_window_t win_o,
    input  logic       win_ready_i
);

  `include "flu_assert.svh"

  // The cache way travels to the uop-cache fill, which does not take
  // windows from the legacy path yet.
  logic unused_response;

  assign unused_response = ^{fetch_resp_i.ic, fetch_resp_i.next_ic, fetch_resp_i.redirect};

  // --------------------------------------------------------------------------
  // Parcel lengths
  // --------------------------------------------------------------------------

  localparam int unsigned Levels = $clog2(Parcels);

  logic [Parcels-1:0][15:0] parcels;
  logic [Parcels-1:0]       is32;

  assign parcels = fetch_resp_i.data;

  for (genvar i = 0; i < Parcels; i++) begin : g_length
    assign is32[i] = (parcels[i][1:0] == 2'b11);
  end

  // --------------------------------------------------------------------------
  // Boundary prefix
  // --------------------------------------------------------------------------

  // Each parcel maps the state before it (0 for an instruction start, 1 for
  // a second half) to the state after it, and a parcel ahead of the entry
  // start forces a start. The maps are composed as a parallel prefix, so the
  // 16 boundaries resolve in four levels instead of a 16-parcel ripple.
  logic [Parcels-1:0] ahead_of_start;

  assign ahead_of_start = (Parcels'(1) << fetch_resp_i.start) - 1'b1;

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    logic [Parcels-1:0][1:0] map;

    for (genvar i = 0; i < Parcels; i++) begin : g_parcel
      if (level == 0) begin : g_leaf
        assign map[i] = ahead_of_start[i] ? 2'b00 : {1'b0, is32[i]};
      end else if (i >= ((1 << level) >> 1)) begin : g_compose
        logic [1:0] later;
        logic [1:0] earlier;
        assign later     = g_level[level-1].map[i];
        assign earlier   = g_level[level-1].map[i-((1<<level)>>1)];
        assign map[i][0] = later[earlier[0]];
        assign map[i][1] = later[earlier[1]];
      end else begin : g_pass
        assign map[i] = g_level[level-1].map[i];
      end
    end
  end

  logic [Parcels-1:0] mask_start;
  logic [Parcels-1:0] mask_carry;

  always_comb begin
    mask_start[0] = (fetch_resp_i.start == '0);
    mask_carry[0] = 1'b0;
    for (int i = 1; i < Parcels; i++) begin
      mask_start[i] = !ahead_of_start[i] && !g_level[Levels].map[i-1][0];
      mask_carry[i] = !g_level[Levels].map[i-1][1];
    end
  end

  // --------------------------------------------------------------------------
  // Window
  // --------------------------------------------------------------------------

  logic flushed;
  logic survives;

  assign survives = ftq_older(fetch_resp_i.ftq, fetch_flush_i.from);
  assign flushed = fetch_flush_i.valid && (fetch_flush_i.all || !survives);

  assign fetch_resp_ready_o = win_ready_i;
  assign win_valid_o = fetch_resp_valid_i && !flushed;

  assign win_o.ftq = fetch_resp_i.ftq;
  assign win_o.window = fetch_resp_i.window;
  assign win_o.start = fetch_resp_i.start;
  assign win_o.parcels = parcels;
  assign win_o.is32 = is32;
  assign win_o.mask_start = mask_start;
  assign win_o.mask_carry = mask_carry;
  assign win_o.fault = fetch_resp_i.fault;
  assign win_o.next_valid = fetch_resp_i.next_valid;
  assign win_o.next_parcel = fetch_resp_i.next_parcel;
  assign win_o.next_fault = fetch_resp_i.next_fault;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(StartIsBoundary_A, win_valid_o |-> win_o.mask_start[win_o.start])
  `FLU_ASSERT(NothingBeforeStart_A,
              win_valid_o |-> ((win_o.mask_start & ((Parcels'(1) << win_o.start) - 1'b1)) == '0))
  `FLU_ASSERT(NoAdjacentLongStarts_A,
              win_valid_o |-> ((win_o.mask_start & win_o.is32 & (win_o.mask_start >> 1)) == '0))
  `FLU_ASSERT(NextParcelOnlyAtEnd_A,
              win_valid_o && win_o.next_valid |-> (win_o.start == parcel_t'(Parcels - 1)))
  `FLU_ASSERT_KNOWN(RespValidKnown_A, fetch_resp_valid_i)

endmodule
