// ============================================================================
// flu_icache_f3.sv
// F3 window register and its invalidation checks
// ============================================================================

module flu_icache_f3
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Window from F2
    input logic        f2_valid_i,
    input logic        f2_complete_i,
    input replay_ptr_t f2_ptr_i,
    input fetch_resp_t f2_resp_i,
    input logic        f2_has_line_i,
    input line_addr_t  f2_line_i,
    input line_addr_t  f2_next_line_i,

    // Output
    output logic        fetch_resp_valid_o,
    input  logic        fetch_resp_ready_i,
    output fetch_resp_t fetch_resp_o,

    // Flushes and ways cleared
    input fetch_flush_t fetch_flush_i,
    input logic         fence_i_i,
    input logic         fence_i_q_i,
    input logic         evict_valid_i,
    input ic_ref_t      evict_i,
    input logic         inval_lookup_i,
    input line_addr_t   inval_line_i,
    input logic         repair_valid_i,
    input ic_ref_t      repair_ref_i,

    // Ways that the window holds, left out of the victim choice
    output logic    [1:0] held_valid_o,
    output ic_ref_t       held_o      [2],

    // State seen by F2 and the replay queue
    output logic        f3_valid_o,
    output replay_ptr_t f3_ptr_o,
    output logic        f3_kill_o,
    output logic        f3_free_o,
    output logic        f3_transfer_o
);

  `include "flu_assert.svh"

  logic        f3_valid_q;
  replay_ptr_t f3_ptr_q;
  fetch_resp_t f3_resp_q;
  logic        f3_line_q;
  line_addr_t  f3_pline_q;
  line_addr_t  f3_next_line_q;
  logic        f3_load;
  logic        f3_kill;
  logic        f3_flushed;
  logic        f3_transfer;
  logic        f3_next_clear;

  assign f3_flushed = f3_valid_q && is_flushed(f3_resp_q.ftq, fetch_flush_i);

  // --------------------------------------------------------------------------
  // Invalidation checks
  // --------------------------------------------------------------------------

  // A window leaves only if its way was not invalidated since the read,
  // counting the event of this cycle. The way still holds the window's
  // line, so an invalidation is matched by line, not through the tag read.
  // A repair is matched whenever it may be made, which reads some windows
  // again but keeps the tag read off this path. The victim choice leaves
  // out the ways held here, so a fill never takes them.
  logic f3_event_now;
  logic f3_next_event_now;

  assign f3_event_now = (inval_lookup_i && (inval_line_i == f3_pline_q)) ||
                        (repair_valid_i && !inval_lookup_i && (repair_ref_i == f3_resp_q.ic));
  assign f3_next_event_now = (inval_lookup_i && (inval_line_i == f3_next_line_q)) ||
                             (repair_valid_i && !inval_lookup_i &&
                              (repair_ref_i == f3_resp_q.next_ic));

  assign f3_kill = f3_valid_q && !f3_flushed &&
                   (fence_i_i || fence_i_q_i ||
                    (f3_line_q && evict_valid_i && (evict_i == f3_resp_q.ic)) ||
                    (f3_line_q && f3_event_now));

  assign f3_next_clear = f3_resp_q.next_valid && (f3_resp_q.next_fault == FF_NONE) &&
                         ((evict_valid_i && (evict_i == f3_resp_q.next_ic)) || f3_next_event_now);

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  assign fetch_resp_valid_o = f3_valid_q && !f3_kill && !f3_flushed;
  assign f3_transfer = fetch_resp_valid_o && fetch_resp_ready_i;

  always_comb begin
    fetch_resp_o = f3_resp_q;
    if (f3_next_clear) begin
      fetch_resp_o.next_valid = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Window register
  // --------------------------------------------------------------------------

  // A window younger than F3 is flushed whenever F3 is, and F2 is not live
  // while F3 is killed, so only the output handshake frees F3 for it
  assign f3_free_o = !f3_valid_q || fetch_resp_ready_i;

  // The window is loaded whenever F3 can take it; f3_valid_q alone says
  // whether F2 completed
  assign f3_load   = f2_valid_i && f3_free_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q     <= 1'b0;
      f3_ptr_q       <= '0;
      f3_resp_q      <= '0;
      f3_line_q      <= 1'b0;
      f3_pline_q     <= '0;
      f3_next_line_q <= '0;
    end else begin
      if (f2_complete_i) begin
        f3_valid_q <= 1'b1;
      end else if (f3_transfer || f3_kill || f3_flushed) begin
        f3_valid_q <= 1'b0;
      end
      if (f3_load) begin
        f3_ptr_q       <= f2_ptr_i;
        f3_resp_q      <= f2_resp_i;
        f3_line_q      <= f2_has_line_i;
        f3_pline_q     <= f2_line_i;
        f3_next_line_q <= f2_next_line_i;
      end else if (f3_next_clear) begin
        f3_resp_q.next_valid <= 1'b0;
      end
    end
  end

  assign held_valid_o[0] = f3_valid_q && f3_line_q;
  assign held_o[0] = f3_resp_q.ic;
  assign held_valid_o[1] = f3_valid_q && f3_line_q && f3_resp_q.next_valid &&
                           (f3_resp_q.next_fault == FF_NONE);
  assign held_o[1] = f3_resp_q.next_ic;

  assign f3_valid_o = f3_valid_q;
  assign f3_ptr_o = f3_ptr_q;
  assign f3_kill_o = f3_kill;
  assign f3_transfer_o = f3_transfer;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(RespStable_A,
              fetch_resp_valid_o && !fetch_resp_ready_i |=> !f3_valid_q || (f3_resp_q.data == $past
              (f3_resp_q.data)))
  `FLU_ASSERT(WindowKnown_A, fetch_resp_valid_o && (fetch_resp_o.fault == FF_NONE) |-> !$isunknown
                             (fetch_resp_o.data))
  `FLU_ASSERT_KNOWN(RespValidKnown_A, fetch_resp_valid_o)
  `FLU_COVER(StraddleNext_C, fetch_resp_valid_o && fetch_resp_o.next_valid)

endmodule
