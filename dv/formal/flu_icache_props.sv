// ============================================================================
// flu_icache_props.sv
// Fetch readiness and stale-line properties of the I-cache
// ============================================================================

module flu_icache_props
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        fetch_req_valid_i,
    input logic        fetch_req_ready_o,
    input fetch_req_t  fetch_req_i,
    input logic        fetch_resp_valid_o,
    input logic        fetch_resp_ready_i,
    input fetch_resp_t fetch_resp_o,

    input fetch_flush_t fetch_flush_i,
    input context_t     context_i,
    input logic         fence_i_i,

    input logic                    axi_ar_valid_o,
    input logic                    axi_ar_ready_i,
    input logic [     PaWidth-1:0] axi_ar_addr_o,
    input logic [ MissIdWidth-1:0] axi_ar_id_o,
    input logic                    axi_r_valid_i,
    input logic                    axi_r_ready_o,
    input logic [AxiDataWidth-1:0] axi_r_data_i,
    input logic [ MissIdWidth-1:0] axi_r_id_i,
    input logic [             1:0] axi_r_resp_i,
    input logic                    axi_r_last_i,

    input logic       inval_valid_i,
    input logic       inval_ready_o,
    input line_addr_t inval_line_i,

    input logic walk_resp_valid_i
);

  `include "flu_formal.svh"

  localparam int unsigned AxiLanes = AxiDataWidth / WindowBits;
  localparam int unsigned LaneWidth = (AxiLanes > 1) ? $clog2(AxiLanes) : 1;

  logic flush_all;

  assign flush_all = fetch_flush_i.valid && fetch_flush_i.all;

  // --------------------------------------------------------------------------
  // Ready after a whole flush
  // --------------------------------------------------------------------------

  // A whole flush empties the request queue, so a restart request that waits
  // in the FTQ is taken no later than the cycle after the flush
  logic flush_all_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_all_q <= 1'b0;
    end else begin
      flush_all_q <= flush_all;
    end
  end

  `FLU_PROVE(ReadyAfterFlush_P, flush_all_q -> fetch_req_ready_o)

  // The FTQ shows a restart request only with its whole flush or in the
  // cycle after it
  `FLU_REQUIRE(RedirectWithFlush_M,
               (fetch_req_valid_i && fetch_req_i.redirect) -> (flush_all || flush_all_q))

  // --------------------------------------------------------------------------
  // Tracked line and event
  // --------------------------------------------------------------------------

  // The properties follow one physical line and one event on it, an accepted
  // invalidation of the line or a fence.i. The proof chooses the line freely
  // in reset and the event freely among those that come, through signals
  // left undriven. The simulator follows the line of the latest accepted
  // invalidation.
  line_addr_t tracked_line;
  line_addr_t candidate;
  logic       pick;
  logic       event_now;
  logic       after_q;
  logic       armed_q;

`ifdef SYNTHESIS
  line_addr_t choose_line;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_line <= choose_line;
    end
  end

  assign candidate = tracked_line;
  assign event_now = pick && !after_q &&
      ((inval_valid_i && inval_ready_o && (inval_line_i == tracked_line)) || fence_i_i);
`else
  assign pick      = 1'b1;
  assign candidate = (inval_valid_i && inval_ready_o) ? inval_line_i : tracked_line;
  assign event_now = (inval_valid_i && inval_ready_o) || (after_q && fence_i_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_line <= '0;
    end else if (event_now) begin
      tracked_line <= candidate;
    end
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= 1'b0;
      armed_q <= 1'b0;
    end else if (event_now) begin
      after_q <= 1'b1;
      armed_q <= 1'b0;
    end else begin
      armed_q <= armed_q || (after_q && flush_all);
    end
  end

  // --------------------------------------------------------------------------
  // Bursts
  // --------------------------------------------------------------------------

  // By ID: open, second beat due, requested in the event's cycle or later,
  // of the tracked line, first half
  logic [MissBuffers-1:0] open_q;
  logic [MissBuffers-1:0] second_q;
  logic [MissBuffers-1:0] fresh_q;
  logic [MissBuffers-1:0] tracked_q;
  logic [MissBuffers-1:0] half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      second_q <= '0;
      fresh_q  <= '0;
    end else begin
      if (event_now) begin
        fresh_q <= '0;
      end
      if (axi_r_valid_i && axi_r_ready_o) begin
        second_q[axi_r_id_i] <= !second_q[axi_r_id_i];
        if (axi_r_last_i) begin
          open_q[axi_r_id_i] <= 1'b0;
        end
      end
      if (axi_ar_valid_o && axi_ar_ready_i) begin
        open_q[axi_ar_id_o]   <= 1'b1;
        second_q[axi_ar_id_o] <= 1'b0;
        fresh_q[axi_ar_id_o]  <= after_q || event_now;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_ar_valid_o && axi_ar_ready_i) begin
      tracked_q[axi_ar_id_o] <= (axi_ar_addr_o[PaWidth-1:LineLsb] == candidate);
      half_q[axi_ar_id_o]    <= axi_ar_addr_o[WindowLsb];
    end
  end

  // Halves of the line written by a fresh beat
  logic       beat_half;
  logic [1:0] refilled_q;
  logic [1:0] refilled;

  assign beat_half = half_q[axi_r_id_i] ^ second_q[axi_r_id_i];

  always_comb begin
    refilled = refilled_q;
    if (axi_r_valid_i && axi_r_ready_o && tracked_q[axi_r_id_i] && fresh_q[axi_r_id_i] &&
        !axi_r_resp_i[1]) begin
      refilled[beat_half] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refilled_q <= '0;
    end else if (event_now) begin
      refilled_q <= '0;
    end else begin
      refilled_q <= refilled;
    end
  end

  // --------------------------------------------------------------------------
  // No hit on an invalidated fill
  // --------------------------------------------------------------------------

  window_addr_t next_window;
  logic         resp_tracked;
  logic         next_tracked;

  assign next_window  = fetch_resp_o.window + 1'b1;
  assign resp_tracked = fetch_resp_o.window[WindowAddrWidth-1:1] == tracked_line;
  assign next_tracked = next_window[WindowAddrWidth-1:1] == tracked_line;

  // After the event and a later whole flush, a window of the line is
  // returned only once a burst requested after the event has filled it
  logic stale_hit;

  assign stale_hit = armed_q && fetch_resp_valid_o &&
      ((resp_tracked && (fetch_resp_o.fault == FF_NONE) && !refilled[fetch_resp_o.window[0]]) ||
       (fetch_resp_o.next_valid && next_tracked && (fetch_resp_o.next_fault == FF_NONE) &&
        !refilled[next_window[0]]));

  `FLU_PROVE(NoStaleHit_P, !stale_hit)

`ifdef FLU_FORMAL_STALE

  // --------------------------------------------------------------------------
  // L2 data for the tracked line
  // --------------------------------------------------------------------------

  // A burst of the line requested in the event's cycle or later returns the
  // new bytes, and one requested earlier returns other bytes. The new bytes
  // are chosen in reset. A fence.i reaches the I-cache a cycle after its
  // redirect transfers, so a read in the fence.i cycle already follows it.
  logic [WindowBits-1:0] choose_bytes[2];
  logic [WindowBits-1:0] new_bytes   [2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      new_bytes <= choose_bytes;
    end
  end

  logic [ LaneWidth-1:0] beat_lane;
  logic [WindowBits-1:0] beat_bytes;
  logic                  beat_ok;

  assign beat_lane = LaneWidth'({tracked_line, beat_half});
  assign beat_bytes = axi_r_data_i[beat_lane*WindowBits+:WindowBits];
  assign beat_ok    = !tracked_q[axi_r_id_i] ||
      (fresh_q[axi_r_id_i] ? (beat_bytes == new_bytes[beat_half]) :
                             (beat_bytes != new_bytes[beat_half]));

  // The L2 answers only open bursts, in two beats
  `FLU_REQUIRE(BeatOpen_M, axi_r_valid_i -> open_q[axi_r_id_i])
  `FLU_REQUIRE(BeatLast_M, axi_r_valid_i -> (axi_r_last_i == second_q[axi_r_id_i]))
  `FLU_REQUIRE(BeatBytes_M, axi_r_valid_i -> beat_ok)

  // Translation off, so the window address is the physical address and no
  // walk is outstanding
  `FLU_REQUIRE(NoTranslation_M, (context_i.priv == PRIV_M) || (context_i.satp.mode == SATP_BARE))
  `FLU_REQUIRE(NoWalk_M, !walk_resp_valid_i)

  // Every window of the line that fetch returns after the event and a later
  // whole flush holds the new bytes
  `FLU_PROVE(
      NoStaleWindow_P,
      (armed_q && fetch_resp_valid_o && resp_tracked && (fetch_resp_o.fault == FF_NONE)) -> (fetch_resp_o.data == new_bytes[fetch_resp_o.window[0]]))
  `FLU_PROVE(
      NoStaleNextParcel_P,
      (armed_q && fetch_resp_valid_o && fetch_resp_o.next_valid && next_tracked && (fetch_resp_o.next_fault == FF_NONE)) -> (fetch_resp_o.next_parcel == new_bytes[next_window[0]][15:0]))

  `FLU_REACH(StaleChecked_R, armed_q && fetch_resp_valid_o && resp_tracked)
  `FLU_REACH(TrackedBeat_R, axi_r_valid_i && tracked_q[axi_r_id_i] && fresh_q[axi_r_id_i])

`endif

endmodule
