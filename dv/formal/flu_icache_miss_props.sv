// ============================================================================
// flu_icache_miss_props.sv
// Restart window latency of the I-cache on a miss
// ============================================================================

module flu_icache_miss_props
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         fetch_req_valid_i,
    input logic         fetch_req_ready_o,
    input fetch_req_t   fetch_req_i,
    input logic         fetch_resp_valid_o,
    input logic         fetch_resp_ready_i,
    input fetch_resp_t  fetch_resp_o,
    input fetch_flush_t fetch_flush_i,
    input context_t     context_i,
    input logic         fence_i_i,
    input logic         sfence_valid_i,
    input logic         prefetch_valid_i,

    input logic                    axi_ar_valid_o,
    input logic                    axi_ar_ready_i,
    input logic [     PaWidth-1:0] axi_ar_addr_o,
    input logic [ MissIdWidth-1:0] axi_ar_id_o,
    input logic                    axi_r_valid_i,
    input logic                    axi_r_ready_o,
    input logic [ MissIdWidth-1:0] axi_r_id_i,
    input logic [             1:0] axi_r_resp_i,
    input logic                    axi_r_last_i,

    input logic inval_valid_i,
    input logic walk_resp_valid_i
);

  `include "flu_formal.svh"

  // Cycles from the AR transfer of the line to the window, counted from its
  // second R beat, and from the restart request to that AR transfer
  localparam int unsigned ArBound     = 3;
  localparam int unsigned WindowBound = 4;

  typedef logic [4:0] cycles_t;

  logic flush_any;
  logic flush_all;
  logic accept;
  logic restart;

  assign flush_any = fetch_flush_i.valid;
  assign flush_all = fetch_flush_i.valid && fetch_flush_i.all;
  assign accept    = fetch_req_valid_i && fetch_req_ready_o;
  assign restart   = accept && fetch_req_i.redirect && flush_all;

  // --------------------------------------------------------------------------
  // Restart request and its line
  // --------------------------------------------------------------------------

  // The proof follows the first request after reset, a restart, until its
  // window shows
  logic       begun_q;
  logic       waiting_q;
  line_addr_t line_q;
  cycles_t    since_q;
  logic       ar_seen_q;
  miss_id_t   ar_id_q;
  logic       second_q;
  logic       beat_seen_q;
  cycles_t    since_beat_q;
  logic       ar_now;
  logic       beat_now;

  assign ar_now   = waiting_q && axi_ar_valid_o && axi_ar_ready_i &&
      (axi_ar_addr_o[PaWidth-1:LineLsb] == line_q) && !ar_seen_q;
  assign beat_now = waiting_q && ar_seen_q && axi_r_valid_i && axi_r_ready_o &&
      (axi_r_id_i == ar_id_q) && axi_r_last_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      begun_q      <= 1'b0;
      waiting_q    <= 1'b0;
      ar_seen_q    <= 1'b0;
      beat_seen_q  <= 1'b0;
      since_q      <= '0;
      since_beat_q <= '0;
    end else begin
      if (restart && !begun_q) begin
        begun_q   <= 1'b1;
        waiting_q <= 1'b1;
        line_q    <= fetch_req_i.pc[PaWidth-1:LineLsb];
        since_q   <= cycles_t'(1);
      end else if (waiting_q) begin
        since_q <= (since_q == '1) ? since_q : since_q + 1'b1;
        if (fetch_resp_valid_o) begin
          waiting_q <= 1'b0;
        end
      end
      if (ar_now) begin
        ar_seen_q <= 1'b1;
        ar_id_q   <= axi_ar_id_o;
      end
      if (beat_now) begin
        beat_seen_q  <= 1'b1;
        since_beat_q <= cycles_t'(1);
      end else if (beat_seen_q && (since_beat_q != '1)) begin
        since_beat_q <= since_beat_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Conditions of the bound
  // --------------------------------------------------------------------------

  // The restart is the first request after reset, and nothing else reaches
  // the unit until its window shows
  `FLU_REQUIRE(MissFirstRestart_M, !accept || begun_q || restart)
  `FLU_REQUIRE(MissQuiet_M, !(begun_q && waiting_q) ||
               (!flush_any && !fence_i_i && !sfence_valid_i && !inval_valid_i))
  // An invalidation of any line, a fence.i or an sfence.vma in the restart
  // cycle fails the restart's first read in F2, which is issued again
  `FLU_REQUIRE(MissNoEventAtRestart_M, !(restart && !begun_q) ||
               (!inval_valid_i && !fence_i_i && !sfence_valid_i))
  // A redirect request comes with a whole flush or to an empty queue, so
  // none comes while the restart waits
  `FLU_REQUIRE(MissNoRedirect_M, !(begun_q && waiting_q) ||
               !(fetch_req_valid_i && fetch_req_i.redirect))
  `FLU_REQUIRE(MissNoPrefetch_M, !prefetch_valid_i)
  `FLU_REQUIRE(MissReady_M, !waiting_q || (fetch_resp_ready_i && axi_ar_ready_i))

  // Translation off and no walk, as in the stale-line runs
  `FLU_REQUIRE(MissNoTranslation_M,
               (context_i.priv == PRIV_M) || (context_i.satp.mode == SATP_BARE))
  `FLU_REQUIRE(MissNoWalk_M, !walk_resp_valid_i)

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

  `FLU_REQUIRE(MissBeatOpen_M, axi_r_valid_i -> open_q[axi_r_id_i])
  `FLU_REQUIRE(MissBeatLast_M, axi_r_valid_i -> (axi_r_last_i == beat_two_q[axi_r_id_i]))
  `FLU_REQUIRE(MissBeatOkay_M, axi_r_valid_i -> (axi_r_resp_i == 2'b00))

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A restart that hits shows its window two cycles after it is taken. One
  // that misses sends the read of its line within ArBound cycles and shows
  // its window within WindowBound cycles of the second beat.
  `FLU_PROVE(MissArInBound_P, !(waiting_q && !ar_seen_q) || (since_q <= cycles_t'(ArBound)) ||
             fetch_resp_valid_o)
  `FLU_PROVE(MissWindowInBound_P, !(waiting_q && beat_seen_q) ||
             (since_beat_q <= cycles_t'(WindowBound)) || fetch_resp_valid_o)

  `FLU_REACH(MissWindow_R, waiting_q && beat_seen_q && fetch_resp_valid_o)
  `FLU_REACH(HitWindow_R, waiting_q && !ar_seen_q && fetch_resp_valid_o)

endmodule
