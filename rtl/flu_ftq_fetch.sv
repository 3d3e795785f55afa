// ============================================================================
// flu_ftq_fetch.sv
// Fetch and prefetch request registers of the queue
// ============================================================================

module flu_ftq_fetch
  import flu_pkg::*;
  import flu_ftq_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  logic                         translate_i,

  // --------------------------------------------------------------------------
  // Delivery path
  // --------------------------------------------------------------------------
  input  logic                         allow_i,
  input  logic                         withdraw_i,
  input  logic                         resume_i,
  input  ftq_ptr_t                     resume_ptr_i,
  input  logic                         resume_carried_i,
  input  logic                         resume_split_i,
  input  parcel_t                      resume_parcel_i,
  input  logic                         follow_i,
  input  ftq_ptr_t                     follow_ptr_i,
  input  logic                         lock_i,
  input  ftq_ptr_t                     lock_ptr_i,

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  input  ftq_ptr_t                     head_i,
  input  ftq_ptr_t                     tail_i,
  input  logic                         restart_i,
  input  ftq_ptr_t                     restart_tail_i,
  input  ftq_ptr_t                     restart_next_i,
  input  logic [UpdatePorts-1:0]       cut_i,
  input  ftq_ptr_t                     cut_tail_i          [UpdatePorts],
  input  vaddr_t                       restart_pc_i,
  input  logic                         restart_noncanonical_i,
  input  logic                         alloc_i,
  input  vaddr_t                       alloc_pc_i,
  input  logic                         alloc_write_i,
  input  logic [PredWindows-1:0]       alloc_valid_i,
  input  bp_window_t                   alloc_window_i      [PredWindows],
  input  bp_update_t                   update_i            [UpdatePorts],

  // --------------------------------------------------------------------------
  // Entry reads
  // --------------------------------------------------------------------------
  output ftq_ptr_t                     fetch_ptr_o,
  input  vaddr_t                       fetch_pc_i,
  output ftq_ptr_t                     prefetch_ptr_o,
  input  vaddr_t                       prefetch_pc_i,

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  output logic                         fetch_req_valid_o,
  output fetch_req_t                   fetch_req_o,
  input  logic                         fetch_req_ready_i,

  output logic                         prefetch_valid_o,
  output vaddr_t                       prefetch_pc_o,
  input  logic                         prefetch_ready_i,

  output ftq_ptr_t                     unsent_o,
  output ftq_mask_t                    hole_o
);

`include "flu_assert.svh"

  localparam logic [FtqIdxWidth:0] One = (FtqIdxWidth + 1)'(1);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  ftq_ptr_t    fetch_q;
  ftq_ptr_t    fetch_d;
  ftq_ptr_t    prefetch_q;
  ftq_ptr_t    prefetch_d;
  logic        fetch_valid_q;
  logic        fetch_valid_d;
  fetch_req_t  fetch_req_q;
  fetch_req_t  fetch_req_d;
  logic        prefetch_valid_q;
  logic        prefetch_valid_d;
  vaddr_t      prefetch_pc_q;
  vaddr_t      prefetch_pc_d;
  logic        carried_q;
  logic        carried_d;
  logic        split_q;
  logic        split_d;
  parcel_t     split_parcel_q;

  logic        fetch_free;
  logic        prefetch_free;
  logic        prefetch_ahead;
  ftq_ptr_t    prefetch_ptr;

  assign fetch_free    = !fetch_valid_q || fetch_req_ready_i;
  assign prefetch_free = !prefetch_valid_q || prefetch_ready_i;

  // A prefetch pointer left behind the fetch pointer restarts from it
  assign prefetch_ahead = (ftq_distance(fetch_q, prefetch_q) <= ftq_distance(fetch_q, tail_i));
  assign prefetch_ptr   = prefetch_ahead ? prefetch_q : fetch_q;

  assign fetch_ptr_o    = fetch_q;
  assign prefetch_ptr_o = prefetch_ptr;

  // --------------------------------------------------------------------------
  // Non-canonical hole
  // --------------------------------------------------------------------------

  // The queue keeps 48 address bits, in which the window after 2^47 - 32
  // reads as the bottom of the upper half under translation, and the window
  // after 2^48 - 32 as address 0 without it. An entry that follows such a
  // window sequentially is marked when it is allocated and fetched as
  // non-canonical.
  function automatic logic enters_hole(window_addr_t window, parcel_t end_parcel, logic taken,
                                       logic translate);
    return !taken && (end_parcel == parcel_t'(Parcels - 1)) &&
        (&window[WindowAddrWidth-2:0]) && (window[WindowAddrWidth-1] == !translate);
  endfunction

  ftq_mask_t                   hole_q;
  ftq_mask_t                   hole_d;
  logic                        hole_next_q;
  logic                        hole_next_d;
  logic      [PredWindows-1:0] alloc_enters;
  logic      [UpdatePorts-1:0] update_enters;

  for (genvar k = 0; k < PredWindows; k++) begin : g_alloc_hole
    assign alloc_enters[k] = enters_hole(alloc_window_i[k].pc[VaWidth-1:WindowLsb],
                                         alloc_window_i[k].end_parcel, alloc_window_i[k].taken,
                                         translate_i);
  end

  for (genvar port = 0; port < UpdatePorts; port++) begin : g_update_hole
    assign update_enters[port] = enters_hole(update_i[port].window.pc[VaWidth-1:WindowLsb],
                                             update_i[port].window.end_parcel,
                                             update_i[port].window.taken, translate_i);
  end

  // Slots past the tail are written in every cycle with room, like the
  // entry fields, and only the tail decides which of them are live
  always_comb begin
    hole_d = hole_q;
    if (alloc_write_i) begin
      hole_d[tail_i.idx] = hole_next_q;
      for (int k = 1; k < PredWindows; k++) begin
        hole_d[ftq_inc(tail_i, (FtqIdxWidth + 1)'(k)).idx] = alloc_enters[k-1];
      end
    end
  end

  // Mark of the entry at the tail
  always_comb begin
    hole_next_d = hole_next_q;
    for (int k = 0; k < PredWindows; k++) begin
      if (alloc_valid_i[k]) begin
        hole_next_d = alloc_enters[k];
      end
    end
    if (|cut_i) begin
      hole_next_d = |(cut_i & update_enters);
    end
    if (restart_i) begin
      hole_next_d = restart_noncanonical_i;
    end
  end

  assign hole_o = hole_q;

  // --------------------------------------------------------------------------
  // Next requests
  // --------------------------------------------------------------------------

  logic        step_valid;
  logic        step_req;
  logic        fetch_live;
  ftq_ptr_t    fetch_inc;
  logic        prefetch_live;
  ftq_ptr_t    prefetch_inc;
  logic        prefetch_step_valid;
  ftq_ptr_t    prefetch_step;
  ftq_ptr_t    step_ftq;
  ftq_ptr_t    step_fetch;
  logic        cut_any;
  logic        cut_keep;
  ftq_ptr_t    cut_fetch;
  logic        cut_prefetch;
  ftq_ptr_t    cut_tail;
  logic        lock_withdraw;

  // Next entry in order without the allocation bypass, which a cut never
  // meets because the queue refuses allocation in its cycle
  always_comb begin
    fetch_live = ftq_before(fetch_q, tail_i, head_i);
    step_req   = fetch_free && allow_i && fetch_live;
    step_valid = fetch_free ? step_req : fetch_valid_q;
    step_ftq   = fetch_free ? fetch_q : fetch_req_q.ftq;
    fetch_inc  = ftq_inc(fetch_q, One);
    step_fetch = step_req ? fetch_inc : fetch_q;
  end

  // Both candidates of the prefetch pointer are stepped in parallel with the
  // compare that picks one
  always_comb begin
    prefetch_live       = ftq_before(prefetch_q, tail_i, head_i);
    prefetch_inc        = ftq_inc(prefetch_q, One);
    prefetch_step_valid = prefetch_valid_q;
    prefetch_step       = prefetch_q;
    prefetch_pc_d       = prefetch_pc_q;
    if (prefetch_free) begin
      if (prefetch_ahead) begin
        prefetch_step_valid = prefetch_live;
        prefetch_step       = prefetch_live ? prefetch_inc : prefetch_q;
      end else begin
        prefetch_step_valid = fetch_live;
        prefetch_step       = fetch_live ? fetch_inc : fetch_q;
      end
      prefetch_pc_d = prefetch_pc_i;

      // An entry past the hole is passed over, because its 48 bits name
      // another page
      prefetch_step_valid = prefetch_step_valid && !hole_q[prefetch_ptr.idx];
    end
  end

  // Each cut's effect on the requests is formed in parallel, and the one-hot
  // cut selects it late. The fetch pointer after a cut is formed for both
  // outcomes of the step, because the path choice's fetch allow arrives
  // after the cuts.
  logic      [UpdatePorts-1:0] cut_keeps;
  logic      [UpdatePorts-1:0] cut_below_fetch;
  logic      [UpdatePorts-1:0] cut_below_fetch_inc;
  logic      [UpdatePorts-1:0] cut_below_prefetch;
  logic      [UpdatePorts-1:0] cut_below_prefetch_inc;
  logic      [UpdatePorts-1:0] cut_drops_prefetch;
  logic      [UpdatePorts-1:0] cut_below_follow;
  logic      [UpdatePorts-1:0] cut_below_resume;
  ftq_ptr_t                    cut_fetches [UpdatePorts];
  ftq_ptr_t                    cut_holds   [UpdatePorts];
  ftq_ptr_t                    cut_steps   [UpdatePorts];
  logic                        cut_follow;
  logic                        cut_resume;

  for (genvar port = 0; port < UpdatePorts; port++) begin : g_cut
    assign cut_keeps[port]              = ftq_before(step_ftq, cut_tail_i[port], head_i);
    assign cut_below_fetch[port]        = ftq_before(cut_tail_i[port], fetch_q, head_i);
    assign cut_below_fetch_inc[port]    = ftq_before(cut_tail_i[port], fetch_inc, head_i);
    assign cut_below_prefetch[port]     = ftq_before(cut_tail_i[port], prefetch_q, head_i);
    assign cut_below_prefetch_inc[port] = ftq_before(cut_tail_i[port], prefetch_inc, head_i);
    assign cut_below_follow[port]       = ftq_before(cut_tail_i[port], follow_ptr_i, head_i);
    assign cut_below_resume[port]       = ftq_before(cut_tail_i[port], resume_ptr_i, head_i);

    assign cut_holds[port]   = cut_below_fetch[port] ? cut_tail_i[port] : fetch_q;
    assign cut_steps[port]   = cut_below_fetch_inc[port] ? cut_tail_i[port] : fetch_inc;
    assign cut_fetches[port] = step_req ? cut_steps[port] : cut_holds[port];

    // Same choice as the prefetch step
    always_comb begin
      if (!prefetch_free) begin
        cut_drops_prefetch[port] = cut_below_prefetch[port];
      end else if (prefetch_ahead) begin
        cut_drops_prefetch[port] = prefetch_live ? cut_below_prefetch_inc[port] :
                                                   cut_below_prefetch[port];
      end else begin
        cut_drops_prefetch[port] = fetch_live ? cut_below_fetch_inc[port] :
                                                cut_below_fetch[port];
      end
    end
  end

  always_comb begin
    cut_fetch = '0;
    cut_tail  = '0;
    for (int port = 0; port < UpdatePorts; port++) begin
      cut_fetch = cut_fetch | ({$bits(ftq_ptr_t){cut_i[port]}} & cut_fetches[port]);
      cut_tail  = cut_tail | ({$bits(ftq_ptr_t){cut_i[port]}} & cut_tail_i[port]);
    end
    cut_any      = |cut_i;
    cut_keep     = |(cut_i & cut_keeps);
    cut_prefetch = |(cut_i & cut_drops_prefetch);
    cut_follow   = |(cut_i & cut_below_follow);
    cut_resume   = |(cut_i & cut_below_resume);
  end

  // A restart request stays, because it is taken in the cycle after its whole
  // flush at the latest, and the first request after that flush must be it
  assign lock_withdraw = lock_i && fetch_valid_q && !fetch_req_ready_i && !fetch_req_q.redirect &&
                         !ftq_before(fetch_req_q.ftq, lock_ptr_i, head_i);

  always_comb begin
    fetch_valid_d = step_valid;
    fetch_req_d   = fetch_req_q;
    fetch_d       = step_fetch;
    if (fetch_free) begin
      fetch_req_d              = '0;
      fetch_req_d.ftq          = fetch_q;
      fetch_req_d.pc           = fetch_pc_i;
      fetch_req_d.noncanonical = hole_q[fetch_q.idx];
      if (carried_q) begin
        fetch_req_d.pc[WindowLsb-1:1] = '1;
        fetch_req_d.carried           = 1'b1;
      end else if (split_q) begin
        fetch_req_d.pc[WindowLsb-1:1] = split_parcel_q;
      end

      // The entry being allocated when fetch caught up
      if (!step_req && allow_i && alloc_i && (fetch_q == tail_i)) begin
        fetch_valid_d            = 1'b1;
        fetch_req_d.pc           = alloc_pc_i;
        fetch_req_d.noncanonical = hole_next_q;
        fetch_d                  = fetch_inc;
      end
    end

    // Restart straight from the target, before the predictor writes the entry
    if (restart_i) begin
      fetch_valid_d            = 1'b1;
      fetch_req_d              = '0;
      fetch_req_d.ftq          = restart_tail_i;
      fetch_req_d.pc           = restart_pc_i;
      fetch_req_d.redirect     = 1'b1;
      fetch_req_d.noncanonical = restart_noncanonical_i;
      fetch_d                  = restart_next_i;

    // While the uop cache delivers, the pointer follows its requests so that
    // it never falls behind the head
    end else if (follow_i) begin
      fetch_valid_d = 1'b0;
      fetch_d       = cut_follow ? cut_tail : follow_ptr_i;

    // The legacy path takes over from an entry that the uop cache left. After
    // a carry-out it starts one entry earlier, at that entry's last parcel.
    end else if (resume_i) begin
      fetch_valid_d = 1'b0;
      fetch_d       = resume_ptr_i;
      if (cut_resume) begin
        fetch_d = cut_tail;
      end else if (resume_carried_i) begin
        fetch_d = ftq_inc(resume_ptr_i, '1);
      end

    // A loop-buffer lock withdraws a held request for an entry that the loop
    // buffer replays. Fetch follows the replay only once the register is
    // empty, and the replay would otherwise free that entry under the request.
    end else if (lock_withdraw) begin
      fetch_valid_d = 1'b0;
      fetch_d       = (cut_any && ftq_before(cut_tail, fetch_req_q.ftq, head_i)) ? cut_tail :
                                                                                  fetch_req_q.ftq;

    // Truncation withdraws requests for dropped entries
    end else if (cut_any) begin
      fetch_valid_d = step_valid && cut_keep;
      fetch_d       = cut_fetch;
    end
  end

  // The carried or split start applies to the first request after the
  // resume, and is dropped when that entry leaves the queue
  always_comb begin
    carried_d = carried_q;
    split_d   = split_q;
    if (fetch_free && fetch_valid_d) begin
      carried_d = 1'b0;
      split_d   = 1'b0;
    end
    if (resume_i) begin
      carried_d = resume_carried_i && !(cut_any && ftq_before(cut_tail, resume_ptr_i, head_i));
      split_d   = resume_split_i && !(cut_any && !ftq_before(resume_ptr_i, cut_tail, head_i));
    end else if (cut_any && !ftq_before(fetch_q, cut_tail, head_i)) begin
      carried_d = 1'b0;
      split_d   = 1'b0;
    end
    if (restart_i || follow_i) begin
      carried_d = 1'b0;
      split_d   = 1'b0;
    end
  end

  always_comb begin
    prefetch_valid_d = prefetch_step_valid;
    prefetch_d       = prefetch_step;
    if (restart_i) begin
      prefetch_valid_d = 1'b0;
      prefetch_d       = restart_next_i;
    end else if (cut_prefetch) begin
      prefetch_valid_d = 1'b0;
      prefetch_d       = cut_tail;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q          <= '0;
      prefetch_q       <= '0;
      fetch_valid_q    <= 1'b0;
      prefetch_valid_q <= 1'b0;
      carried_q        <= 1'b0;
      split_q          <= 1'b0;
      hole_q           <= '0;
      hole_next_q      <= 1'b0;
    end else begin
      carried_q        <= carried_d;
      split_q          <= split_d;
      fetch_q          <= fetch_d;
      prefetch_q       <= prefetch_d;
      fetch_valid_q    <= fetch_valid_d;
      prefetch_valid_q <= prefetch_valid_d;
      hole_q           <= hole_d;
      hole_next_q      <= hole_next_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_req_q   <= fetch_req_d;
    prefetch_pc_q <= prefetch_pc_d;
    if (resume_i) begin
      split_parcel_q <= resume_parcel_i;
    end
  end

  // A withdrawn request is dropped in this cycle, and the resume or the
  // follow that comes with it empties the register
  assign fetch_req_valid_o = fetch_valid_q && !(withdraw_i && !fetch_req_q.redirect);
  assign fetch_req_o       = fetch_req_q;
  assign prefetch_valid_o  = prefetch_valid_q;
  assign prefetch_pc_o     = prefetch_pc_q;
  assign unsent_o          = fetch_valid_q ? fetch_req_q.ftq : fetch_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(FetchReqStable_A,
              (fetch_req_valid_o && !fetch_req_ready_i && !restart_i && !cut_any && !lock_withdraw)
              |=> ((fetch_req_valid_o && $stable(fetch_req_o)) || withdraw_i))
  `FLU_ASSERT(PrefetchStable_A,
              (prefetch_valid_o && !prefetch_ready_i && !restart_i && !cut_any)
              |=> (prefetch_valid_o && $stable(prefetch_pc_o)))
  `FLU_ASSERT(FetchNotPastTail_A,
              ftq_distance(head_i, fetch_q) <= (ftq_distance(head_i, tail_i) + One))
  `FLU_ASSERT(CutWithoutAlloc_A, cut_any |-> !alloc_i)
  `FLU_ASSERT(CutFetch_A,
              cut_any |-> (cut_fetch == (ftq_before(cut_tail, step_fetch, head_i) ? cut_tail :
                                                                                   step_fetch)))
  `FLU_ASSERT(CutPrefetch_A,
              cut_prefetch == (cut_any && ftq_before(cut_tail, prefetch_step, head_i)))
  `FLU_ASSERT(ResumeIdle_A,
              (resume_i || follow_i) |-> (!fetch_valid_q || (withdraw_i && !fetch_req_q.redirect)))
  `FLU_ASSERT(CutOneHot_A, $onehot0(cut_i))
  `FLU_ASSERT(CarriedBeforeRequest_A, (carried_q || split_q) |-> !fetch_req_valid_o)
  `FLU_ASSERT(CarriedOrSplit_A, !(resume_i && resume_carried_i && resume_split_i))
  `FLU_ASSERT(RestartRequest_A,
              restart_i |=> (fetch_req_valid_o && fetch_req_o.redirect))
  `FLU_COVER(HoleFetch_C, fetch_req_valid_o && fetch_req_o.noncanonical && !fetch_req_o.redirect)
  `FLU_ASSERT_KNOWN(FetchValidKnown_A, fetch_req_valid_o)
  `FLU_ASSERT_KNOWN(PrefetchValidKnown_A, prefetch_valid_o)

endmodule
