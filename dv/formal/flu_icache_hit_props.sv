// ============================================================================
// flu_icache_hit_props.sv
// Restart window latency of the I-cache on a hit under fills
// ============================================================================

module flu_icache_hit_props
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         fetch_req_valid_i,
    input logic         fetch_req_ready_o,
    input fetch_req_t   fetch_req_i,
    input logic         fetch_resp_valid_o,
    input fetch_flush_t fetch_flush_i,
    input context_t     context_i,
    input logic         fence_i_i,
    input logic         sfence_valid_i,

    input logic                   axi_ar_valid_o,
    input logic                   axi_ar_ready_i,
    input logic [MissIdWidth-1:0] axi_ar_id_o,
    input logic                   axi_r_valid_i,
    input logic                   axi_r_ready_o,
    input logic [MissIdWidth-1:0] axi_r_id_i,
    input logic [            1:0] axi_r_resp_i,
    input logic                   axi_r_last_i,

    input logic inval_valid_i,
    input logic walk_resp_valid_i,

    // Stage registers
    input logic        f2_valid_q,
    input logic        f2_shadow_q,
    input replay_ptr_t f2_ptr_q,
    input replay_ptr_t tail_q,
    input logic        hit
);

  `include "flu_formal.svh"

  logic flush_any;
  logic flush_all;
  logic restart;
  logic event_now;

  assign flush_any = fetch_flush_i.valid;
  assign flush_all = fetch_flush_i.valid && fetch_flush_i.all;
  assign restart   = fetch_req_valid_i && fetch_req_ready_o && fetch_req_i.redirect && flush_all;
  assign event_now = inval_valid_i || fence_i_i || sfence_valid_i;

  // --------------------------------------------------------------------------
  // Followed restart
  // --------------------------------------------------------------------------

  // The proof picks any restart. It enters F1 in its own cycle a, so its
  // tags are compared in F2 in cycle a + 1 and a hit shows its window in
  // cycle a + 2.
  logic        pick;
  logic        event_q;
  logic        followed_q;
  logic [ 1:0] step_q;
  replay_ptr_t ptr_q;
  logic        hit_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_q    <= 1'b0;
      followed_q <= 1'b0;
      step_q     <= '0;
      hit_seen_q <= 1'b0;
    end else begin
      event_q <= event_now;
      if (restart && pick && !followed_q) begin
        followed_q <= 1'b1;
        step_q     <= 2'd1;
        ptr_q      <= tail_q;
      end else if (followed_q && (step_q != 2'd3)) begin
        step_q <= step_q + 2'd1;
      end
      if (followed_q && (step_q == 2'd1)) begin
        hit_seen_q <= f2_valid_q && !f2_shadow_q && (f2_ptr_q == ptr_q) && hit;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Conditions of the bound
  // --------------------------------------------------------------------------

  // No invalidation, fence.i or sfence.vma from the cycle before the restart
  // to its window, which the interface bound excepts, and no later redirect
  `FLU_REQUIRE(HitNoEventNear_M, !(restart && pick && !followed_q) || (!event_now && !event_q))
  `FLU_REQUIRE(HitQuiet_M, !(followed_q && (step_q != 2'd3)) || (!flush_any && !event_now))

  // A redirect request comes with a whole flush or to an empty queue, so
  // none comes while the followed one is in the pipeline
  `FLU_REQUIRE(HitNoRedirect_M, !(followed_q && (step_q != 2'd3)) ||
               !(fetch_req_valid_i && fetch_req_i.redirect))

  // Beats offered and taken in the restart's F1 cycle, and the R channel
  // held there, for the covers
  logic beat_at_read_q;
  logic stall_at_read_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_at_read_q  <= 1'b0;
      stall_at_read_q <= 1'b0;
    end else if (restart && pick && !followed_q) begin
      beat_at_read_q  <= axi_r_valid_i && axi_r_ready_o;
      stall_at_read_q <= axi_r_valid_i && !axi_r_ready_o;
    end
  end

  // Translation off and no walk, as in the miss runs
  `FLU_REQUIRE(HitNoTranslation_M,
               (context_i.priv == PRIV_M) || (context_i.satp.mode == SATP_BARE))
  `FLU_REQUIRE(HitNoWalk_M, !walk_resp_valid_i)

  // The L2 answers only open bursts, in two beats and without an error
  logic [MissBuffers-1:0] open_q;
  logic [MissBuffers-1:0] beat_two_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q     <= '0;
      beat_two_q <= '0;
    end else begin
      if (axi_r_valid_i && axi_r_ready_o) begin
        beat_two_q[axi_r_id_i] <= !beat_two_q[axi_r_id_i];
        if (axi_r_last_i) begin
          open_q[axi_r_id_i] <= 1'b0;
        end
      end
      if (axi_ar_valid_o && axi_ar_ready_i) begin
        open_q[axi_ar_id_o]     <= 1'b1;
        beat_two_q[axi_ar_id_o] <= 1'b0;
      end
    end
  end

  `FLU_REQUIRE(HitBeatOpen_M, axi_r_valid_i -> open_q[axi_r_id_i])
  `FLU_REQUIRE(HitBeatLast_M, axi_r_valid_i -> (axi_r_last_i == beat_two_q[axi_r_id_i]))
  `FLU_REQUIRE(HitBeatOkay_M, axi_r_valid_i -> (axi_r_resp_i == 2'b00))

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A restart whose tags hit in F2 shows its window in the next cycle,
  // whatever fills of other lines do meanwhile
  `FLU_PROVE(HitWindowInBound_P, !(followed_q && (step_q == 2'd2) && hit_seen_q) ||
             fetch_resp_valid_o)

  `FLU_REACH(HitUnderBeats_R, followed_q && (step_q == 2'd2) && hit_seen_q && fetch_resp_valid_o &&
                              beat_at_read_q)
  `FLU_REACH(HitUnderStall_R, followed_q && (step_q == 2'd2) && hit_seen_q && fetch_resp_valid_o &&
                              stall_at_read_q)

endmodule
