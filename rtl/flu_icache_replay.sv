// ============================================================================
// flu_icache_replay.sv
// Fetch request replay queue and stop state
// ============================================================================

module flu_icache_replay
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // New requests
    input  logic         fetch_req_valid_i,
    output logic         fetch_req_ready_o,
    input  fetch_req_t   fetch_req_i,
    input  vpn_t         new_next_vpn_i,
    input  fetch_flush_t fetch_flush_i,

    // Entry offered to F1
    output logic          rq_pending_o,
    output replay_entry_t issue_entry_o,
    output logic          issue_ok_o,
    output logic          issue_go_o,
    output logic          bypass_o,
    output replay_ptr_t   head_o,
    output replay_ptr_t   issue_o,
    output replay_ptr_t   tail_o,
    output logic          new_half_o,
    input  logic          f1_proceed_i,

    // Outcome in F2 and F3
    input logic         rewind_i,
    input replay_ptr_t  rewind_ptr_i,
    input logic         f2_set_wait_i,
    input replay_ptr_t  f2_ptr_i,
    input replay_wait_e f2_wait_i,
    input miss_id_t     f2_wait_id_i,
    input logic         stop_now_i,
    input ftq_ptr_t     stop_ftq_i,
    input logic         f2_complete_i,
    input logic         f2_next_hit_i,
    input ic_ref_t      f2_next_ref_i,
    input logic         f3_transfer_i,

    // Wake-ups
    input logic                           walk_done_i,
    input vpn_t                           walk_done_vpn_i,
    input fetch_fault_e                   walk_done_fault_i,
    input logic         [MissBuffers-1:0] wake_i,
    input logic         [MissBuffers-1:0] wake_error_i,
    input logic                           miss_release_i,
    input logic                           install_valid_i,
    input miss_id_t                       install_id_i,
    input ic_ref_t                        install_ref_i,

    // Lines held for the restart requests
    output logic    [RestartHolds-1:0] hold_valid_o,
    output ic_ref_t                    hold_o      [RestartHolds]
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  replay_entry_t rq_q         [ReplayDepth];
  replay_entry_t rq_d         [ReplayDepth];
  replay_ptr_t   head_q;
  replay_ptr_t   head_d;
  replay_ptr_t   issue_q;
  replay_ptr_t   issue_d;
  replay_ptr_t   tail_q;
  replay_ptr_t   tail_d;
  replay_ptr_t   count;

  logic          flush_all;
  logic          flush_part;
  logic          stopped_q;
  logic          stopped_d;
  ftq_ptr_t      stop_ftq_q;
  ftq_ptr_t      stop_ftq_d;
  logic          stop_hold;
  logic          stop_flushed;
  logic          new_flushed;
  logic          accept;
  logic          new_keep;
  logic          rq_pending;
  replay_entry_t issue_entry;
  logic          issue_ok;
  logic          bypass;
  logic          half_next_q;
  logic          half_next_d;
  logic          new_half;

  // --------------------------------------------------------------------------
  // Request acceptance
  // --------------------------------------------------------------------------

  assign count = tail_q - head_q;
  assign flush_all = fetch_flush_i.valid && fetch_flush_i.all;
  assign flush_part = fetch_flush_i.valid && !fetch_flush_i.all;

  // A whole flush empties the queue in its own cycle, so a full queue still
  // takes the redirect that comes with it
  assign fetch_req_ready_o = rst_ni && ((count < replay_ptr_t'(ReplayDepth)) || flush_all);
  assign accept = fetch_req_valid_i && fetch_req_ready_o;

  // After a fault window only a redirect restarts fetch. A fault found in
  // this cycle drops the new request in the queue update, off the F1 path.
  assign stop_flushed = is_flushed(stop_ftq_q, fetch_flush_i);
  assign new_flushed = flush_part && !ftq_older(fetch_req_i.ftq, fetch_flush_i.from);
  assign stop_hold = stopped_q && !stop_flushed;
  assign new_keep = accept && !new_flushed && (fetch_req_i.redirect || !stop_hold);

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  assign rq_pending = issue_q != tail_q;
  assign issue_entry = rq_q[issue_q[ReplayIdxWidth-1:0]];
  assign bypass = new_keep && (!rq_pending || flush_all);

  // The arrays are addressed before the flush compares are known. A request
  // that turns out flushed reads them and is dropped at the F2 register.
  assign issue_ok = rq_pending && (issue_entry.wait_kind == WAIT_NONE) && !flush_all;
  assign issue_go_o = issue_ok && !(flush_part && !ftq_older(
      issue_entry.req.ftq, fetch_flush_i.from
  ));

  // Second half of a straddling restart
  assign new_half = half_next_q && !fetch_req_i.redirect;

  assign new_half_o = new_half;
  assign rq_pending_o = rq_pending;
  assign issue_entry_o = issue_entry;
  assign issue_ok_o = issue_ok;
  assign bypass_o = bypass;
  assign head_o = head_q;
  assign issue_o = issue_q;
  assign tail_o = tail_q;

  // --------------------------------------------------------------------------
  // Queue update
  // --------------------------------------------------------------------------

  // Entries are held in FTQ order, so the ones older than the flush point
  // are exactly the first 'kept' of them
  logic        [   ReplayDepth-1:0] held;
  logic        [   ReplayDepth-1:0] survives;
  logic        [ReplayIdxWidth-1:0] slot_offset[ReplayDepth];
  replay_ptr_t                      kept;
  replay_ptr_t                      flush_tail;

  always_comb begin
    kept = '0;
    for (int i = 0; i < ReplayDepth; i++) begin
      slot_offset[i] = ReplayIdxWidth'(i) - head_q[ReplayIdxWidth-1:0];
      held[i] = {1'b0, slot_offset[i]} < count;
      survives[i] = held[i] && ftq_older(rq_q[i].req.ftq, fetch_flush_i.from);
      kept = kept + replay_ptr_t'(survives[i]);
    end
  end

  assign flush_tail = head_q + kept;

  always_comb begin
    rq_d        = rq_q;
    head_d      = head_q;
    issue_d     = issue_q;
    tail_d      = tail_q;
    stopped_d   = stopped_q;
    stop_ftq_d  = stop_ftq_q;
    half_next_d = half_next_q;

    // Completion wake-ups
    for (int i = 0; i < ReplayDepth; i++) begin
      case (rq_q[i].wait_kind)
        WAIT_MISS: begin
          if (wake_i[rq_q[i].wait_id]) begin
            rq_d[i].wait_kind = WAIT_NONE;
            if (wake_error_i[rq_q[i].wait_id]) begin
              rq_d[i].fault = FF_ACCESS_FAULT;
            end
          end
        end
        WAIT_WALK: begin
          if (walk_done_i) begin
            rq_d[i].wait_kind = WAIT_NONE;
            if (rq_q[i].req.pc[VaWidth-1:PageLsb] == walk_done_vpn_i) begin
              rq_d[i].fault = walk_done_fault_i;
            end
          end
        end
        WAIT_BUFFER: begin
          if (miss_release_i) begin
            rq_d[i].wait_kind = WAIT_NONE;
          end
        end
        default: ;
      endcase
    end

    if (f3_transfer_i) begin
      head_d = head_q + 1'b1;
    end

    if (issue_ok) begin
      issue_d = issue_q + 1'b1;
    end

    // New request, written at the free slot at the tail
    if (accept) begin
      rq_d[tail_q[ReplayIdxWidth-1:0]].req          = fetch_req_i;
      rq_d[tail_q[ReplayIdxWidth-1:0]].next_vpn     = new_next_vpn_i;
      rq_d[tail_q[ReplayIdxWidth-1:0]].wait_kind    = WAIT_NONE;
      rq_d[tail_q[ReplayIdxWidth-1:0]].wait_id      = '0;
      rq_d[tail_q[ReplayIdxWidth-1:0]].fault        = FF_NONE;
      rq_d[tail_q[ReplayIdxWidth-1:0]].restart_half = new_half;
    end

    if (rewind_i) begin
      issue_d = rewind_ptr_i;
    end

    if (f2_set_wait_i) begin
      rq_d[f2_ptr_i[ReplayIdxWidth-1:0]].wait_kind = f2_wait_i;
      rq_d[f2_ptr_i[ReplayIdxWidth-1:0]].wait_id   = f2_wait_id_i;
    end

    // A fault window ends the stream; younger requests are dropped
    if (stop_now_i) begin
      tail_d     = f2_ptr_i + 1'b1;
      issue_d    = f2_ptr_i + 1'b1;
      stopped_d  = 1'b1;
      stop_ftq_d = stop_ftq_i;
    end

    if (flush_part) begin
      if (replay_ptr_t'(tail_d - head_q) > kept) begin
        tail_d = flush_tail;
      end
      if (replay_ptr_t'(issue_d - head_q) > kept) begin
        issue_d = flush_tail;
      end
      if (stopped_q && !ftq_older(stop_ftq_q, fetch_flush_i.from)) begin
        stopped_d = 1'b0;
      end
    end

    if (flush_all) begin
      head_d      = tail_q;
      issue_d     = tail_q;
      tail_d      = tail_q;
      stopped_d   = 1'b0;
      half_next_d = 1'b0;
    end

    // A kept request always finds the tail at tail_q: a partial flush that
    // keeps it keeps every older entry, and a redirect comes with a whole
    // flush or to an empty queue
    if (new_keep && (fetch_req_i.redirect || !stop_now_i)) begin
      tail_d = tail_q + 1'b1;
      if (bypass && f1_proceed_i) begin
        issue_d = tail_d;
      end
      if (fetch_req_i.redirect) begin
        stopped_d = 1'b0;
      end
      half_next_d = fetch_req_i.redirect && (fetch_req_i.pc[WindowLsb-1:1] == parcel_t'(Parcels - 1));
    end
  end

  // --------------------------------------------------------------------------
  // Lines held for restarts
  // --------------------------------------------------------------------------

  // A restart request (a redirect or the request after a straddling one)
  // holds the way installed for it while it waits, and a straddling
  // redirect that missed holds the way of its next line, until the request
  // completes in F2. A failed F2 pass with a new wait replaces the holds,
  // and a hold counts only while its entry is in the queue.
  logic    [ReplayDepth-1:0] restart_entry;
  logic    [ReplayDepth-1:0] own_q;
  logic    [ReplayDepth-1:0] own_d;
  ic_ref_t                   own_ref_q     [ReplayDepth];
  ic_ref_t                   own_ref_d     [ReplayDepth];
  logic    [ReplayDepth-1:0] next_q;
  logic    [ReplayDepth-1:0] next_d;
  ic_ref_t                   next_ref_q    [ReplayDepth];
  ic_ref_t                   next_ref_d    [ReplayDepth];

  always_comb begin
    own_d      = own_q;
    own_ref_d  = own_ref_q;
    next_d     = next_q;
    next_ref_d = next_ref_q;

    // Install for a waiting restart
    for (int i = 0; i < ReplayDepth; i++) begin
      restart_entry[i] = rq_q[i].req.redirect || rq_q[i].restart_half;
      if (restart_entry[i] && (rq_q[i].wait_kind == WAIT_MISS) && install_valid_i &&
          (install_id_i == rq_q[i].wait_id)) begin
        own_d[i]     = 1'b1;
        own_ref_d[i] = install_ref_i;
      end
    end

    // A new wait replaces the holds, and a completed read ends them
    if (f2_set_wait_i && (f2_wait_i != WAIT_NONE)) begin
      own_d[f2_ptr_i[ReplayIdxWidth-1:0]]      = 1'b0;
      next_d[f2_ptr_i[ReplayIdxWidth-1:0]]     = f2_next_hit_i && (f2_wait_i != WAIT_WALK);
      next_ref_d[f2_ptr_i[ReplayIdxWidth-1:0]] = f2_next_ref_i;
    end
    if (f2_complete_i) begin
      own_d[f2_ptr_i[ReplayIdxWidth-1:0]]  = 1'b0;
      next_d[f2_ptr_i[ReplayIdxWidth-1:0]] = 1'b0;
    end

    if (accept) begin
      own_d[tail_q[ReplayIdxWidth-1:0]]  = 1'b0;
      next_d[tail_q[ReplayIdxWidth-1:0]] = 1'b0;
    end
  end

  for (genvar i = 0; i < ReplayDepth; i++) begin : g_hold
    assign hold_valid_o[2*i]   = held[i] && own_q[i];
    assign hold_o[2*i]         = own_ref_q[i];
    assign hold_valid_o[2*i+1] = held[i] && next_q[i];
    assign hold_o[2*i+1]       = next_ref_q[i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q  <= '0;
      next_q <= '0;
      for (int i = 0; i < ReplayDepth; i++) begin
        own_ref_q[i]  <= '0;
        next_ref_q[i] <= '0;
      end
    end else begin
      own_q      <= own_d;
      own_ref_q  <= own_ref_d;
      next_q     <= next_d;
      next_ref_q <= next_ref_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      issue_q     <= '0;
      tail_q      <= '0;
      stopped_q   <= 1'b0;
      stop_ftq_q  <= '0;
      half_next_q <= 1'b0;
      for (int i = 0; i < ReplayDepth; i++) begin
        rq_q[i] <= '0;
      end
    end else begin
      head_q      <= head_d;
      issue_q     <= issue_d;
      tail_q      <= tail_d;
      stopped_q   <= stopped_d;
      stop_ftq_q  <= stop_ftq_d;
      half_next_q <= half_next_d;
      rq_q        <= rq_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(CountInRange_A, count <= replay_ptr_t'(ReplayDepth))
  `FLU_ASSUME(RedirectRestarts_A, accept && fetch_req_i.redirect |-> flush_all || (count == '0))
  `FLU_ASSERT(IssueInRange_A, replay_ptr_t'(issue_q - head_q) <= count)
  `FLU_ASSERT(HoldIsRestart_A, ((own_q | next_q) & held & ~restart_entry) == '0)
  `FLU_ASSERT_KNOWN(ReqReadyKnown_A, fetch_req_ready_o)

endmodule
