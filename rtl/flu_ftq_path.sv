// ============================================================================
// flu_ftq_path.sv
// Delivery path choice, uop-cache requests and path switches
// ============================================================================

module flu_ftq_path
  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  cfg_t                         cfg_i,
  input  context_t                     context_i,

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  input  ftq_ptr_t                     head_i,
  input  ftq_ptr_t                     tail_i,
  input  logic [PredWindows-1:0]       alloc_valid_i,
  input  bp_window_t                   alloc_i             [PredWindows],
  input  logic                         restart_i,
  input  ftq_ptr_t                     restart_tail_i,
  input  vaddr_t                       restart_pc_i,
  input  logic                         restart_suppress_i,
  input  logic                         restart_back_i,
  input  logic                         restart_decode_i,
  input  logic                         restart_step_i,
  input  logic                         cut_i,
  input  ftq_ptr_t                     cut_tail_i,

  // --------------------------------------------------------------------------
  // Entry reads
  // --------------------------------------------------------------------------
  output ftq_ptr_t                     info_ptr_o          [PathInfoPorts],
  input  ftq_info_t                    info_i              [PathInfoPorts],
  input  ftq_ptr_t                     fetch_ptr_i,
  input  ftq_info_t                    fetch_info_i,

  // --------------------------------------------------------------------------
  // Legacy fetch control
  // --------------------------------------------------------------------------
  output logic                         fetch_allow_o,
  output logic                         fetch_withdraw_o,
  output logic                         resume_valid_o,
  output ftq_ptr_t                     resume_ptr_o,
  output logic                         resume_carried_o,
  output logic                         resume_split_o,
  output parcel_t                      resume_parcel_o,
  input  logic                         fetch_sent_i,
  input  logic                         fetch_sent_redirect_i,
  input  logic                         fetch_sent_carried_i,

  // --------------------------------------------------------------------------
  // Uop cache
  // --------------------------------------------------------------------------
  output logic [UcLookupPorts-1:0]     lookup_valid_o,
  output uc_lookup_t                   lookup_o            [UcLookupPorts],
  input  logic [UcLookupPorts-1:0]     lookup_resp_valid_i,
  input  uc_lookup_resp_t              lookup_resp_i       [UcLookupPorts],
  input  ftq_mask_t                    record_live_i,
  output logic [UcReqPorts-1:0]        req_valid_o,
  output uc_req_t                      req_o               [UcReqPorts],
  input  logic [UcReqCountWidth-1:0]   req_take_i,
  output logic                         uc_flush_valid_o,
  output ftq_ptr_t                     uc_flush_from_o,

  // --------------------------------------------------------------------------
  // Merge and trim stage
  // --------------------------------------------------------------------------
  input  vstate_t                      merge_vstate_i,
  input  logic                         merge_carry_i,
  input  logic                         uc_pass_valid_i,
  input  ftq_ptr_t                     uc_pass_next_i,
  input  logic                         uc_fail_valid_i,
  input  ftq_ptr_t                     uc_fail_ftq_i,
  input  logic                         uc_fail_carried_i,
  input  logic                         trim_done_i,
  input  logic                         trim_pass_i,
  input  logic                         trim_split_i,
  input  parcel_t                      trim_split_parcel_i,
  input  logic                         legacy_last_valid_i,
  input  ftq_ptr_t                     legacy_last_ftq_i,
  input  parcel_t                      legacy_last_end_i,
  input  logic                         carry_out_valid_i,
  input  ftq_ptr_t                     carry_out_ftq_i,

  // --------------------------------------------------------------------------
  // Loop buffer
  // --------------------------------------------------------------------------
  input  logic                         lb_hold_i,
  input  logic                         lb_lock_i,
  input  ftq_ptr_t                     lb_lock_ftq_i,
  input  logic                         lb_exit_i,
  input  ftq_ptr_t                     lb_exit_ftq_i,
  input  vstate_t                      lb_exit_vstate_i,

  output path_mode_e                   mode_o,
  output ftq_ptr_t                     uc_next_o,
  output ftq_ptr_t                     uc_base_o,
  output ftq_ptr_t                     legacy_base_o,
  output logic                         trim_active_o,
  output logic                         carry_in_o,
  output logic                         uc_source_o,
  output ftq_ptr_t                     trim_ftq_o,
  output logic                         pair_taken_o,
  output ftq_mask_t                    hint_hit_o,
  output logic                         suppress_valid_o,
  output ftq_ptr_t                     suppress_ftq_o,

  // --------------------------------------------------------------------------
  // Legacy path flush and restore
  // --------------------------------------------------------------------------
  output logic                         legacy_flush_o,
  output logic                         legacy_restore_o,
  output vstate_t                      legacy_vstate_o,
  output logic                         uc_drop_o,
  output logic                         uc_drop_all_o,

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  output logic                         path_switch_o,
  output logic                         uop_cache_miss_o
);

`include "flu_assert.svh"

  localparam logic [FtqIdxWidth:0] One = (FtqIdxWidth + 1)'(1);
  localparam int unsigned PrevPort = UcReqPorts;

  // Copies of the uop-cache pointer plus 0 to UcReqPorts, so that the
  // request reads and the take select start at flops
  localparam int unsigned NextCopies = UcReqPorts + 1;

  // --------------------------------------------------------------------------
  // Hints
  // --------------------------------------------------------------------------

  // One hit mark per entry from the look-ahead lookups. An allocation clears
  // the mark of its slot and wins over a response for the same slot. The
  // carried mark says that the cached entry of a window start begins with a
  // carried-in half, so the entry is requested with start -1.
  ftq_mask_t hint_valid_q;
  ftq_mask_t hint_hit_q;
  ftq_mask_t hint_carried_q;
  ftq_mask_t hint_valid_d;
  ftq_mask_t hint_hit_d;
  ftq_mask_t hint_carried_d;

  always_comb begin
    hint_valid_d   = hint_valid_q;
    hint_hit_d     = hint_hit_q;
    hint_carried_d = hint_carried_q;

    // A hit whose record a broadcast, commit, clear or context change has
    // failed is looked up again
    hint_valid_d = hint_valid_q & ~(hint_hit_q & ~record_live_i);

    for (int port = 0; port < UcLookupPorts; port++) begin
      if (lookup_resp_valid_i[port]) begin
        hint_valid_d[lookup_resp_i[port].ftq.idx]   = 1'b1;
        hint_hit_d[lookup_resp_i[port].ftq.idx]     = lookup_resp_i[port].hit;
        hint_carried_d[lookup_resp_i[port].ftq.idx] = lookup_resp_i[port].carried;
      end
    end
    for (int k = 0; k < PredWindows; k++) begin
      if (alloc_valid_i[k]) begin
        hint_valid_d[ftq_inc(tail_i, (FtqIdxWidth + 1)'(k)).idx] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_valid_q   <= '0;
      hint_hit_q     <= '0;
      hint_carried_q <= '0;
    end else begin
      hint_valid_q   <= hint_valid_d;
      hint_hit_q     <= hint_hit_d;
      hint_carried_q <= hint_carried_d;
    end
  end

  // Lookups of the entries being allocated, with the start of their PC. A
  // back-end flush drops the responses in flight, so the next entry of the
  // active path is looked up again on the last port while it has no mark.
  // On the legacy path the entry after the fetch pointer is also looked up
  // again while its mark is a miss, because the predictor runs ahead of the
  // fills of a short loop and leaves every mark of its windows stale.
  localparam int unsigned RelookupPort = UcLookupPorts - 1;

  logic      relookup;
  ftq_ptr_t  relookup_ptr;
  ftq_info_t relookup_info;

  always_comb begin
    for (int k = 0; k < PredWindows; k++) begin
      lookup_valid_o[k]      = alloc_valid_i[k];
      lookup_o[k].ftq        = ftq_inc(tail_i, (FtqIdxWidth + 1)'(k));
      lookup_o[k].window     = alloc_i[k].pc[VaWidth-1:WindowLsb];
      lookup_o[k].start      = offset_t'({1'b0, alloc_i[k].pc[WindowLsb-1:1]});
      lookup_o[k].end_parcel = alloc_i[k].end_parcel;
      lookup_o[k].taken      = alloc_i[k].taken;
    end
    if (relookup) begin
      lookup_valid_o[RelookupPort]      = 1'b1;
      lookup_o[RelookupPort].ftq        = relookup_ptr;
      lookup_o[RelookupPort].window     = relookup_info.window;
      lookup_o[RelookupPort].start      = relookup_info.start;
      lookup_o[RelookupPort].end_parcel = relookup_info.end_parcel;
      lookup_o[RelookupPort].taken      = relookup_info.taken;
    end

    // A request without a record is looked up on the port of its index in
    // its own cycle, and the uop cache takes that compare as its record. An
    // allocation on the same port goes without a lookup and is looked up
    // again later.
    for (int k = 0; k < UcReqPorts; k++) begin
      if (req_o[k].now) begin
        lookup_valid_o[k]      = 1'b1;
        lookup_o[k].ftq        = req_o[k].ftq;
        lookup_o[k].window     = req_o[k].window;
        lookup_o[k].start      = req_o[k].start;
        lookup_o[k].end_parcel = req_o[k].end_parcel;
        lookup_o[k].taken      = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Path state
  // --------------------------------------------------------------------------

  path_mode_e mode_q;
  path_mode_e mode_d;
  ftq_ptr_t   uc_next_q;
  ftq_ptr_t   uc_ptr_q [NextCopies];
  ftq_ptr_t   uc_ptr_d [NextCopies];
  ftq_ptr_t   uc_done_q;
  ftq_ptr_t   uc_done_d;
  ftq_ptr_t   legacy_base_q;
  ftq_ptr_t   legacy_base_d;
  logic       head_req_q;
  logic       head_req_d;
  logic       head_second_q;
  logic       head_second_d;
  ftq_ptr_t   head_ftq_q;
  logic       head_straddle_q;
  ftq_ptr_t   trim_ftq_q;
  uc_req_t    head_target_q;
  uc_req_t    head_carried_q;
  logic [1:0] head_now_q;
  logic [1:0] head_now_d;
  logic       switch_in_q;
  logic       switch_in_d;
  ftq_ptr_t   switch_ptr_q;
  parcel_t    switch_end_q;
  logic       switch_out_q;
  logic       switch_out_d;
  logic       refused_q;
  logic       refused_d;
  ftq_ptr_t   refused_ptr_q;
  logic       suppress_q;
  ftq_ptr_t   suppress_ptr_q;
  logic       legacy_flush_d;
  logic       legacy_restore_d;
  logic       uc_flush_d;
  ftq_ptr_t   uc_flush_from_d;
  logic       resume_d;
  ftq_ptr_t   resume_ptr_d;
  logic       resume_uc_q;
  logic       resume_uc_d;
  logic       resume_split_d;
  parcel_t    resume_parcel_d;
  logic       switch_event_d;
  logic       next_load;
  logic       pair_cut_q;
  logic       drop_d;
  logic       drop_all_d;

  // An entry may go to the uop cache when its lookup hit and neither the
  // configuration, single-step nor a fusion-suppress refetch forbids it
  ftq_mask_t usable_hits;

  assign usable_hits = hint_valid_q & hint_hit_q & record_live_i &
      {FtqDepth{!cfg_i.uop_cache_off && !context_i.single_step}};

  function automatic logic eligible(ftq_ptr_t ptr, ftq_mask_t hits, logic suppress,
                                    ftq_ptr_t suppress_ptr);
    return hits[ptr.idx] && !(suppress && (ptr == suppress_ptr));
  endfunction

  function automatic offset_t request_start(ftq_mask_t carried, logic [FtqIdxWidth-1:0] idx,
                                            offset_t start);
    return (carried[idx] && (start == '0)) ? UcCarriedStart : start;
  endfunction

  // A restart target in the last parcel goes with the carried-in next
  // window, and the trim stage then cuts that second entry. The trim
  // pointer and both head requests are registered at the restart, because
  // they feed the lookup ports, the entry read of the trim stage and the
  // checks behind it.
  logic     head_straddle;
  ftq_ptr_t trim_ptr;
  logic     restart_straddle;

  assign head_straddle    = head_straddle_q;
  assign trim_ptr         = trim_ftq_q;
  assign restart_straddle = (restart_pc_i[WindowLsb-1:1] == '1);

  // The output stage rebuilds the PC of every uop from its entry, so the
  // head requests wait until the predictor writes the target entry. It does
  // so in the cycle after the restart when three entries are free, and
  // otherwise once a retire has freed them. The room is counted from the
  // head before the restart, so it is never overstated.
  logic head_live_q;
  logic head_room_d;

  assign head_room_d = restart_i ?
      (ftq_distance(head_i, restart_tail_i) <= ftq_count_t'(FtqDepth - PredWindows)) :
      (head_live_q || (alloc_valid_i[0] && (tail_i == head_ftq_q)));

  // --------------------------------------------------------------------------
  // Uop-cache requests
  // --------------------------------------------------------------------------

  // Requests run while the path is on the uop cache with no switch out or
  // flush pending, a state registered from the next-state values
  logic stream_open_q;
  logic stream_open_d;

  // The merge's source select fans out over every slot, so it has a
  // register of its own and leaves the mode decode to the request logic
  logic uc_source_q;
  logic stream_open;

  assign stream_open = stream_open_q && !lb_hold_i;

  for (genvar k = 0; k < UcReqPorts; k++) begin : g_req_ptr
    if (k == 0) begin : g_first
      assign info_ptr_o[k] = (mode_q == PATH_LEGACY) ? ftq_inc(fetch_ptr_i, One) : uc_ptr_q[0];
    end else begin : g_rest
      assign info_ptr_o[k] = uc_ptr_q[k];
    end
  end

  always_comb begin
    logic chain;
    chain = stream_open;
    for (int k = 0; k < UcReqPorts; k++) begin
      chain          = chain && ftq_in_range(uc_ptr_q[k], head_i, tail_i) && info_i[k].final_end &&
                       eligible(uc_ptr_q[k], usable_hits, suppress_q, suppress_ptr_q);
      req_valid_o[k] = chain;
      req_o[k]       = '{
        ftq:        uc_ptr_q[k],
        window:     info_i[k].window,
        start:      request_start(hint_carried_q, uc_ptr_q[k].idx, info_i[k].start),
        end_parcel: info_i[k].end_parcel,
        end_final:  1'b1,
        taken:      info_i[k].taken,
        now:        1'b0
      };
    end

    // The redirect target goes before its entry is final, and the trim
    // stage cuts it to the final end. A request without a record takes the
    // set read of its lookup port, so it is marked only while it is offered.
    if (head_req_q) begin
      req_valid_o    = '0;
      req_valid_o[0] = head_now_q[0];
      req_valid_o[1] = head_now_q[1];
      req_o[0]       = head_second_q ? head_carried_q : head_target_q;
      req_o[1]       = head_carried_q;
      req_o[0].now   = head_now_q[0];
      req_o[1].now   = head_now_q[1];
    end
  end

  // Entry before the legacy fetch pointer, for the switch to the uop cache
  assign info_ptr_o[PrevPort] = ftq_inc(fetch_ptr_i, '1);

  logic     relookup_next;
  logic     relookup_ahead;
  ftq_ptr_t next_ptr;
  ftq_ptr_t ahead_ptr;

  assign next_ptr       = (mode_q == PATH_LEGACY) ? fetch_ptr_i : uc_next_q;
  assign ahead_ptr      = ftq_inc(fetch_ptr_i, One);
  assign relookup_next  = ftq_in_range(next_ptr, head_i, tail_i) && !hint_valid_q[next_ptr.idx];
  assign relookup_ahead = (mode_q == PATH_LEGACY) && ftq_in_range(ahead_ptr, head_i, tail_i) &&
      hint_valid_q[ahead_ptr.idx] &&
      !hint_hit_q[ahead_ptr.idx];
  assign relookup_ptr   = relookup_next ? next_ptr : ahead_ptr;
  assign relookup_info  = (relookup_next && (mode_q == PATH_LEGACY)) ? fetch_info_i : info_i[0];
  assign relookup       = !alloc_valid_i[RelookupPort] && (relookup_next || relookup_ahead) &&
      !cfg_i.uop_cache_off;

  // --------------------------------------------------------------------------
  // Switch decisions
  // --------------------------------------------------------------------------

  logic     restart_both;
  logic     carry_seen_q;
  ftq_ptr_t carry_seen_ftq_q;
  logic     start_switch_in;
  logic     switch_in_done;
  logic     switch_in_abort;
  logic     lb_base_q;
  logic     split_last_q;
  logic     next_miss;
  ftq_ptr_t switch_prev;
  logic     prev_open;
  logic     switch_carried_q;
  logic     switch_open_q;
  logic     carry_in_q;
  logic     prev_last;
  parcel_t  expected_end;

  logic     prev_missed;

  assign prev_open = (info_i[PrevPort].end_parcel == parcel_t'(Parcels - 1)) &&
                     !info_i[PrevPort].taken;

  // A carried X after an X - 1 whose lookup missed is no switch point,
  // because the fill of X - 1 ends only with the carry-out report that the
  // aligner gives with the window of X
  assign prev_missed = hint_valid_q[info_ptr_o[PrevPort].idx] && !hint_hit_q[info_ptr_o[PrevPort].idx];

  // Legacy to uop cache at entry X = the legacy fetch pointer, before X is
  // sent. It completes once the legacy path has delivered the last uop of
  // X - 1. The aligner reports a carry-out of X - 1 only with the window of
  // X, so the carry state at the boundary is taken from the mark of X. An X
  // cached with a carried-in start after an X - 1 that runs untaken to the
  // last parcel expects X - 1 to end with an open first half: the switch
  // completes on the last uop before that parcel and hands the carry to the
  // merge, and is refused when X - 1 delivers a uop ending in the last
  // parcel, and is not a switch point right after the legacy base that a
  // loop-buffer exit set. The resumed legacy path already fetches that X
  // for the carried half, so a switch there only delays the exit's
  // delivery. Any other X expects no carry-out and is refused when one is
  // reported. An X cached with start 0 after such an X - 1 is also refused
  // when X - 1 delivers a uop ending in the parcel before the last, because
  // the carry-out report would come only with the window of X, which is
  // held. Code entered at X's first parcel on another path leaves such a
  // record. After a carried resume the fetch pointer sits one entry before
  // the legacy base, and that entry is not a switch point. Nor is the entry
  // after one that starts in the last parcel or that a split resumed there,
  // because the legacy part of that entry can hold only an open first half
  // and then has no last uop. A predictor override
  // blocks the switch only when it cuts X or rewrites it, because without
  // the L0 BTB the main BTB overrides a younger entry in most cycles.
  assign start_switch_in = (mode_q == PATH_LEGACY) && !switch_in_q && !restart_i &&
      !(cut_i && !ftq_below(ftq_inc(fetch_ptr_i, One), cut_tail_i, head_i)) &&
      !lb_hold_i && !lb_exit_i &&
      !resume_valid_o && !legacy_flush_o &&
      ftq_in_range(fetch_ptr_i, head_i, tail_i) && fetch_info_i.final_end &&
      eligible(fetch_ptr_i, usable_hits, suppress_q, suppress_ptr_q) &&
      (!hint_carried_q[fetch_ptr_i.idx] ||
       (prev_open && !prev_missed && !(lb_base_q && (fetch_ptr_i == ftq_inc(legacy_base_q, One))))) &&
      ftq_in_range(info_ptr_o[PrevPort], head_i, tail_i) && info_i[PrevPort].final_end &&
      (info_i[PrevPort].start != offset_t'(Parcels - 1)) &&
      (fetch_ptr_i != legacy_base_q) && (fetch_ptr_i != ftq_inc(legacy_base_q, '1)) &&
      !(split_last_q && (fetch_ptr_i == ftq_inc(legacy_base_q, One))) &&
      !(refused_q && (refused_ptr_q == fetch_ptr_i));

  // The context register takes the redirect's fields only at the end of the
  // restart cycle, so the choice reads the single-step of the restart itself
  assign restart_both = restart_back_i && !cfg_i.uop_cache_off && !restart_step_i &&
      !restart_suppress_i;

  assign switch_prev     = ftq_inc(switch_ptr_q, '1);
  assign prev_last       = switch_in_q && legacy_last_valid_i && (legacy_last_ftq_i == switch_prev);
  assign expected_end    = switch_carried_q ? (switch_end_q - 1'b1) : switch_end_q;
  assign switch_in_done  = prev_last && (legacy_last_end_i == expected_end);
  assign switch_in_abort = switch_in_q && ((carry_out_valid_i && (carry_out_ftq_i == switch_prev)) ||
                                           (carry_seen_q && (carry_seen_ftq_q == switch_prev)) ||
                                           (switch_carried_q && prev_last &&
                                            (legacy_last_end_i == switch_end_q)) ||
                                           (!switch_carried_q && switch_open_q && prev_last &&
                                            (legacy_last_end_i == (switch_end_q - 1'b1))));

  // Uop cache to legacy at the next entry when its lookup missed. While the
  // uop cache is off, an unmarked next entry counts as a miss too, because
  // its relookup is held off and no mark would come.
  assign next_miss = (mode_q == PATH_UC) && ftq_in_range(uc_next_q, head_i, tail_i) &&
      info_i[0].final_end &&
      (hint_valid_q[uc_next_q.idx] || cfg_i.uop_cache_off) &&
      !eligible(uc_next_q, usable_hits, suppress_q, suppress_ptr_q);

  always_comb begin
    mode_d           = mode_q;
    uc_done_d        = uc_done_q;
    legacy_base_d    = legacy_base_q;
    head_req_d       = head_req_q;
    head_second_d    = head_second_q;
    switch_in_d      = switch_in_q;
    switch_out_d     = switch_out_q;
    refused_d        = refused_q;
    legacy_flush_d   = 1'b0;
    legacy_restore_d = 1'b0;
    uc_flush_d       = 1'b0;
    uc_flush_from_d  = uc_flush_from_o;
    resume_d         = 1'b0;
    resume_ptr_d     = resume_ptr_o;
    resume_uc_d      = 1'b0;
    resume_split_d   = 1'b0;
    resume_parcel_d  = resume_parcel_o;
    switch_event_d   = 1'b0;
    drop_d           = 1'b0;
    drop_all_d       = 1'b0;

    // Requests taken and entries passed. The pointer either follows the
    // take or is loaded from next_value, and its copies are formed below.
    next_load = 1'b0;
    if (head_req_q && (req_take_i != '0)) begin
      if (head_straddle && !head_second_q && (req_take_i == UcReqCountWidth'(1))) begin
        head_second_d = 1'b1;
      end else begin
        head_req_d = 1'b0;
      end
      next_load = 1'b1;
    end
    if (uc_pass_valid_i) begin
      uc_done_d = uc_pass_next_i;
    end

    case (mode_q)
      PATH_LEGACY: begin
        if (start_switch_in) begin
          switch_in_d = 1'b1;
        end
        if (switch_in_abort) begin
          switch_in_d = 1'b0;
          refused_d   = 1'b1;
        end else if (switch_in_done) begin
          // The flush drops an open first half that the aligner may still
          // hold, because the uop cache delivers its instruction
          switch_in_d    = 1'b0;
          mode_d         = PATH_UC;
          next_load      = 1'b1;
          uc_done_d      = switch_ptr_q;
          legacy_flush_d = 1'b1;
          switch_event_d = 1'b1;
        end
      end

      PATH_UC: begin
        if (uc_fail_valid_i) begin
          mode_d           = PATH_LEGACY;
          switch_out_d     = 1'b0;
          legacy_base_d    = uc_fail_ftq_i;
          uc_flush_d       = 1'b1;
          uc_flush_from_d  = uc_fail_ftq_i;
          legacy_flush_d   = 1'b1;
          legacy_restore_d = 1'b1;
          resume_d         = 1'b1;
          resume_ptr_d     = uc_fail_ftq_i;
          resume_uc_d      = 1'b1;
          switch_event_d   = 1'b1;
        end else if (switch_out_q && (uc_done_q == uc_next_q)) begin
          mode_d           = PATH_LEGACY;
          switch_out_d     = 1'b0;
          legacy_base_d    = uc_next_q;
          legacy_flush_d   = 1'b1;
          legacy_restore_d = 1'b1;
          resume_d         = 1'b1;
          resume_ptr_d     = uc_next_q;
          resume_uc_d      = 1'b1;
          switch_event_d   = 1'b1;
        end else if (next_miss && (req_take_i == '0)) begin
          switch_out_d = 1'b1;
        end
      end

      PATH_BOTH: begin
        // The carried-in window failed after a target that holds only an
        // open first half. The legacy path already fetches the target and
        // that window, so it goes on without a flush.
        if (uc_fail_valid_i && (uc_fail_ftq_i != head_ftq_q) && uc_fail_carried_i) begin
          mode_d          = PATH_LEGACY;
          head_req_d      = 1'b0;
          head_second_d   = 1'b0;
          uc_flush_d      = 1'b1;
          uc_flush_from_d = head_ftq_q;

        // The target passed with its uops and the carried-in window failed
        // its check, so the legacy path takes over after the target
        end else if (uc_fail_valid_i && (uc_fail_ftq_i != head_ftq_q)) begin
          mode_d           = PATH_LEGACY;
          head_req_d       = 1'b0;
          head_second_d    = 1'b0;
          legacy_base_d    = uc_fail_ftq_i;
          uc_flush_d       = 1'b1;
          uc_flush_from_d  = uc_fail_ftq_i;
          legacy_flush_d   = 1'b1;
          legacy_restore_d = 1'b1;
          resume_d         = 1'b1;
          resume_ptr_d     = uc_fail_ftq_i;
          resume_uc_d      = 1'b1;
          switch_event_d   = 1'b1;
        // A predictor override of the target cut the carried-in window. A
        // target that passed with a whole instruction keeps its uops, and the
        // legacy path resumes at the new window.
        end else if (pair_cut_q && (uc_done_q == trim_ptr) && !merge_carry_i) begin
          mode_d           = PATH_LEGACY;
          head_req_d       = 1'b0;
          head_second_d    = 1'b0;
          legacy_base_d    = trim_ptr;
          uc_flush_d       = 1'b1;
          uc_flush_from_d  = trim_ptr;
          legacy_flush_d   = 1'b1;
          legacy_restore_d = 1'b1;
          resume_d         = 1'b1;
          resume_ptr_d     = trim_ptr;
          resume_uc_d      = 1'b1;
          switch_event_d   = 1'b1;
          drop_d           = 1'b1;

        // Otherwise the legacy path goes on with the target, and the uops
        // that the uop cache has delivered for it are dropped
        end else if (uc_fail_valid_i || (trim_done_i && !trim_pass_i) || pair_cut_q) begin
          mode_d          = PATH_LEGACY;
          head_req_d      = 1'b0;
          head_second_d   = 1'b0;
          uc_flush_d      = 1'b1;
          uc_flush_from_d = head_ftq_q;
          drop_all_d      = pair_cut_q;
        end else if (trim_done_i && trim_split_i) begin
          mode_d           = PATH_LEGACY;
          head_req_d       = 1'b0;
          head_second_d    = 1'b0;
          legacy_base_d    = trim_ptr;
          legacy_flush_d   = 1'b1;
          legacy_restore_d = 1'b1;
          resume_d         = 1'b1;
          resume_ptr_d     = trim_ptr;
          resume_split_d   = 1'b1;
          resume_parcel_d  = trim_split_parcel_i;
          switch_event_d   = 1'b1;
        end else if (trim_done_i) begin
          mode_d         = PATH_UC;
          head_req_d     = 1'b0;
          head_second_d  = 1'b0;
          next_load      = 1'b1;
          uc_done_d      = ftq_inc(trim_ptr, One);
          legacy_base_d  = ftq_inc(trim_ptr, One);
          legacy_flush_d = 1'b1;
          switch_event_d = 1'b1;
        end
      end

      default: begin
        mode_d = PATH_LEGACY;
      end
    endcase

    // A predictor override drops the entries from its new tail on
    if (cut_i) begin
      if (ftq_before(cut_tail_i, uc_done_d, head_i)) begin
        uc_done_d = cut_tail_i;
      end
      if (switch_in_q && !ftq_before(switch_ptr_q, cut_tail_i, head_i)) begin
        switch_in_d = 1'b0;
      end
    end

    // The loop buffer's lock stops both paths, and its exit restarts the
    // legacy path at the first entry it did not replay
    if (lb_lock_i || lb_exit_i) begin
      mode_d           = PATH_LEGACY;
      head_req_d       = 1'b0;
      head_second_d    = 1'b0;
      legacy_base_d    = lb_exit_i ? lb_exit_ftq_i : lb_lock_ftq_i;
      switch_in_d      = 1'b0;
      switch_out_d     = 1'b0;
      uc_flush_d       = 1'b1;
      uc_flush_from_d  = lb_exit_i ? lb_exit_ftq_i : lb_lock_ftq_i;
      legacy_flush_d   = 1'b1;
      legacy_restore_d = 1'b1;
      resume_d         = lb_exit_i;
      resume_ptr_d     = lb_exit_ftq_i;
      resume_uc_d      = 1'b0;
      resume_split_d   = 1'b0;
      drop_d           = 1'b0;
      drop_all_d       = 1'b0;
    end

    // A back-end restart starts both paths on the target when the uop cache
    // may serve it. A decode redirect leaves older uops in the legacy path,
    // so the legacy path continues alone.
    if (restart_i) begin
      mode_d        = restart_both ? PATH_BOTH : PATH_LEGACY;
      head_req_d    = restart_both;
      head_second_d = 1'b0;
      uc_done_d     = restart_tail_i;
      legacy_base_d = restart_tail_i;
      switch_in_d   = 1'b0;
      switch_out_d  = 1'b0;
      refused_d     = 1'b0;
      uc_flush_d    = 1'b0;
      legacy_flush_d   = 1'b0;
      legacy_restore_d = 1'b0;
      resume_d      = 1'b0;
      resume_uc_d   = 1'b0;
      resume_split_d = 1'b0;
      drop_d        = 1'b0;

      // A decode redirect ends both paths with the target's legacy uops held
      // at the merge, so the uop-cache uops behind the merge are dropped
      drop_all_d    = (mode_q == PATH_BOTH) && !restart_back_i;
    end
  end

  // Pointer copies. The take selects among copies already formed for each
  // count, and a predictor cut is compared against each of them ahead of
  // that select, because the take arrives late in the cycle.
  ftq_ptr_t next_value;
  ftq_ptr_t stream_ptr [NextCopies+UcReqPorts];

  assign next_value = (mode_q == PATH_LEGACY) ? switch_ptr_q : ftq_inc(trim_ptr, One);

  always_comb begin
    logic [NextCopies-1:0] stream_cut;
    logic                  value_cut;

    for (int k = 0; k < NextCopies + UcReqPorts; k++) begin
      stream_ptr[k] = (k < NextCopies) ? uc_ptr_q[(k < NextCopies) ? k : 0] :
                                          ftq_inc(uc_ptr_q[UcReqPorts],
                                                  (FtqIdxWidth + 1)'(k - UcReqPorts));
    end
    for (int take = 0; take < NextCopies; take++) begin
      stream_cut[take] = cut_i && ftq_before(cut_tail_i, stream_ptr[take], head_i);
    end
    value_cut = cut_i && ftq_before(cut_tail_i, next_value, head_i);

    for (int k = 0; k < NextCopies; k++) begin
      if (restart_i) begin
        uc_ptr_d[k] = ftq_inc(restart_tail_i, (FtqIdxWidth + 1)'(k + 1));
      end else if (next_load) begin
        uc_ptr_d[k] = value_cut ? ftq_inc(cut_tail_i, (FtqIdxWidth + 1)'(k)) :
                                  ftq_inc(next_value, (FtqIdxWidth + 1)'(k));
      end else begin
        uc_ptr_d[k] = ftq_inc(cut_tail_i, (FtqIdxWidth + 1)'(k));
        for (int take = 0; take < NextCopies; take++) begin
          if ((req_take_i == UcReqCountWidth'(take)) && !stream_cut[take]) begin
            uc_ptr_d[k] = stream_ptr[take+k];
          end
        end
      end
    end
  end

  assign uc_next_q = uc_ptr_q[0];

  // The newest carry-out of the legacy path, kept because the aligner can
  // report it before the switch for the next entry starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_seen_q     <= 1'b0;
      carry_seen_ftq_q <= '0;
    end else if (restart_i || legacy_flush_o) begin
      carry_seen_q <= 1'b0;
    end else if (carry_out_valid_i) begin
      carry_seen_q     <= 1'b1;
      carry_seen_ftq_q <= carry_out_ftq_i;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic path_switch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q           <= PATH_LEGACY;
      uc_ptr_q         <= '{default: '0};
      stream_open_q    <= 1'b0;
      uc_source_q      <= 1'b0;
      head_now_q       <= '0;
      head_straddle_q  <= 1'b0;
      trim_ftq_q       <= '0;
      uc_done_q        <= '0;
      legacy_base_q    <= '0;
      head_req_q       <= 1'b0;
      head_second_q    <= 1'b0;
      head_ftq_q       <= '0;
      switch_in_q      <= 1'b0;
      switch_ptr_q     <= '0;
      switch_end_q     <= '0;
      switch_carried_q <= 1'b0;
      switch_open_q    <= 1'b0;
      carry_in_q       <= 1'b0;
      switch_out_q     <= 1'b0;
      refused_q        <= 1'b0;
      refused_ptr_q    <= '0;
      suppress_q       <= 1'b0;
      suppress_ptr_q   <= '0;
      legacy_flush_o   <= 1'b0;
      legacy_restore_o <= 1'b0;
      uc_flush_valid_o <= 1'b0;
      uc_flush_from_o  <= '0;
      resume_valid_o   <= 1'b0;
      resume_ptr_o     <= '0;
      resume_uc_q      <= 1'b0;
      resume_split_o   <= 1'b0;
      resume_parcel_o  <= '0;
      path_switch_q    <= 1'b0;
      pair_cut_q       <= 1'b0;
      uc_drop_o        <= 1'b0;
      uc_drop_all_o    <= 1'b0;
    end else begin
      mode_q           <= mode_d;
      uc_ptr_q         <= uc_ptr_d;
      stream_open_q    <= stream_open_d;
      uc_source_q      <= (mode_d != PATH_LEGACY);
      head_now_q       <= head_now_d;
      uc_done_q        <= uc_done_d;
      legacy_base_q    <= legacy_base_d;
      head_req_q       <= head_req_d;
      head_second_q    <= head_second_d && head_req_d;
      switch_in_q      <= switch_in_d;
      switch_out_q     <= switch_out_d;
      refused_q        <= refused_d;
      legacy_flush_o   <= legacy_flush_d;
      legacy_restore_o <= legacy_restore_d;
      uc_flush_valid_o <= uc_flush_d;
      uc_flush_from_o  <= uc_flush_from_d;
      resume_valid_o   <= resume_d;
      resume_ptr_o     <= resume_ptr_d;
      resume_uc_q      <= resume_uc_d;
      resume_split_o   <= resume_split_d;
      resume_parcel_o  <= resume_parcel_d;
      path_switch_q    <= switch_event_d;
      pair_cut_q       <= (mode_q == PATH_BOTH) && head_straddle_q && cut_i &&
                          (cut_tail_i == trim_ptr) && !restart_i && !lb_lock_i && !lb_exit_i;
      uc_drop_o        <= drop_d;
      uc_drop_all_o    <= drop_all_d;
      carry_in_q       <= (mode_q == PATH_LEGACY) && !switch_in_abort && switch_in_done &&
                          switch_carried_q && (mode_d == PATH_UC);
      if (restart_i) begin
        head_ftq_q      <= restart_tail_i;
        head_straddle_q <= restart_straddle;
        trim_ftq_q      <= restart_straddle ? ftq_inc(restart_tail_i, One) : restart_tail_i;
        suppress_q     <= restart_suppress_i;
        suppress_ptr_q <= restart_tail_i;
      end
      if (start_switch_in) begin
        switch_ptr_q <= fetch_ptr_i;
        switch_end_q     <= info_i[PrevPort].end_parcel;
        switch_carried_q <= hint_carried_q[fetch_ptr_i.idx];
        switch_open_q    <= prev_open;
      end
      if (switch_in_abort) begin
        refused_ptr_q <= switch_ptr_q;
      end
    end
  end

  // Next-state request decisions and the head requests of a restart
  always_comb begin
    logic straddle_d;
    straddle_d       = restart_i ? restart_straddle : head_straddle_q;
    stream_open_d    = (mode_d == PATH_UC) && !switch_out_d && !uc_flush_d;
    head_now_d[0]    = (mode_d == PATH_BOTH) && head_req_d && !uc_flush_d && head_room_d;
    head_now_d[1]    = head_now_d[0] && straddle_d && !head_second_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_target_q  <= '0;
      head_carried_q <= '0;
    end else if (restart_i) begin
      head_target_q <= '{
          ftq:        restart_tail_i,
          window:     restart_pc_i[VaWidth-1:WindowLsb],
          start:      offset_t'({1'b0, restart_pc_i[WindowLsb-1:1]}),
          end_parcel: parcel_t'(Parcels - 1),
          end_final:  1'b0,
          taken:      1'b0,
          now:        1'b1
      };
      head_carried_q <= '{
          ftq:        ftq_inc(restart_tail_i, One),
          window:     window_addr_t'(restart_pc_i[VaWidth-1:WindowLsb] + 1'b1),
          start:      UcCarriedStart,
          end_parcel: parcel_t'(Parcels - 1),
          end_final:  1'b0,
          taken:      1'b0,
          now:        1'b1
      };
    end
  end

  // The sequencer takes the vtype after the last entry that the uop cache
  // delivered, or the loop buffer's state at its lock or exit
  logic    lb_restore_q;
  vstate_t lb_vstate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_restore_q <= 1'b0;
    end else begin
      lb_restore_q <= (lb_lock_i || lb_exit_i) && !restart_i;
    end
  end

  // Target entry allocated
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_live_q <= 1'b0;
    end else if (restart_i) begin
      head_live_q <= 1'b0;
    end else if (alloc_valid_i[0] && (tail_i == head_ftq_q)) begin
      head_live_q <= 1'b1;
    end
  end

  // A target in the last parcel that the predictor ends taken at its
  // allocation is followed by the branch target, not by the carried-in
  // window, so the trim stage must not pass the record of that window for
  // the next entry. An override that changes the end later cuts the pair.
  logic pair_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_taken_q <= 1'b0;
    end else if (restart_i) begin
      pair_taken_q <= 1'b0;
    end else if (alloc_valid_i[0] && (tail_i == head_ftq_q) && !head_live_q) begin
      pair_taken_q <= head_straddle_q && alloc_i[0].taken;
    end
  end

  // Legacy base set by a loop-buffer exit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_base_q <= 1'b0;
    end else if (restart_i || lb_lock_i) begin
      lb_base_q <= 1'b0;
    end else if (lb_exit_i) begin
      lb_base_q <= 1'b1;
    end else if (legacy_base_d != legacy_base_q) begin
      lb_base_q <= 1'b0;
    end
  end

  // Legacy base set by a split at the last parcel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_last_q <= 1'b0;
    end else if (restart_i || resume_d || (legacy_base_d != legacy_base_q)) begin
      split_last_q <= resume_split_d && (resume_parcel_d == parcel_t'(Parcels - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (lb_lock_i || lb_exit_i) begin
      lb_vstate_q <= lb_exit_vstate_i;
    end
  end

  assign legacy_vstate_o  = lb_restore_q ? lb_vstate_q : merge_vstate_i;

  // Legacy fetch runs on the legacy path and holds at a pending switch.
  // While both paths run, it also fetches the carried-in window of a target
  // in the last parcel, so that the legacy path has the whole instruction
  // when the uop cache holds only its first half.
  logic pair_fetch;
  logic pair_hold_q;

  assign pair_fetch    = (mode_q == PATH_BOTH) && head_straddle_q && (fetch_ptr_i == trim_ptr);
  assign fetch_allow_o = (((mode_q == PATH_LEGACY) && !switch_in_q && !start_switch_in &&
                           !pair_hold_q) || pair_fetch) && !lb_hold_i;

  // Fetch holds for one cycle when the legacy path goes on after both paths
  // ran and the carried-in window was already sent. The entry after that
  // window was allocated a cycle after the restart, and its mark must arrive
  // before fetch reaches it, or no switch into the uop cache can start there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_hold_q <= 1'b0;
    end else begin
      pair_hold_q <= (mode_q == PATH_BOTH) && (mode_d == PATH_LEGACY) && head_straddle_q &&
                     (fetch_ptr_i != trim_ptr) && !restart_i && !lb_lock_i && !lb_exit_i;
    end
  end

  // A carried-in window request not yet taken when both paths end with a
  // legacy flush is withdrawn in the flush cycle. The I-cache keeps a
  // request taken with the flush, so the entry would be fetched again after
  // the resume, or on the uop-cache path.
  logic pair_withdraw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_withdraw_q <= 1'b0;
    end else begin
      pair_withdraw_q <= (mode_q == PATH_BOTH) && head_straddle_q && legacy_flush_d &&
                         !lb_lock_i && !lb_exit_i;
    end
  end

  assign fetch_withdraw_o = pair_withdraw_q;

  assign mode_o           = mode_q;
  assign uc_next_o        = uc_next_q;
  assign uc_base_o        = uc_done_q;
  assign legacy_base_o    = legacy_base_q;
  assign trim_active_o    = (mode_q == PATH_BOTH);
  assign carry_in_o       = carry_in_q;
  assign uc_source_o      = uc_source_q;
  assign trim_ftq_o       = trim_ptr;
  assign pair_taken_o     = pair_taken_q;
  assign hint_hit_o       = hint_valid_q & hint_hit_q;
  assign suppress_valid_o = suppress_q;
  assign suppress_ftq_o   = suppress_ptr_q;
  assign path_switch_o    = path_switch_q;

  // The legacy path takes over after an entry that the uop cache delivered
  // with a carry-out. Fetch then reads the window of that entry again from
  // its last parcel, so that the aligner forms the straddling instruction.
  assign resume_carried_o = resume_valid_o && resume_uc_q && merge_carry_i;

  // --------------------------------------------------------------------------
  // Uop-cache miss event
  // --------------------------------------------------------------------------

  // Every entry that the legacy path delivers counts once, at its fetch
  // request. A carried resume reads again the last parcel of an entry that
  // the uop cache delivered, so it is not counted. While both paths run, the
  // requests of the target and of the carried-in window wait for the outcome
  // and count only when both paths end with the legacy path going on with
  // their entries. A predictor cut or a decode restart at the carried-in
  // window drops it.
  logic       both_target_q;
  logic       both_pair_q;
  logic       both_target;
  logic       both_pair;
  logic       pair_dropped;
  logic       pair_resume;
  logic       both_keep;
  logic       legacy_count;
  logic [1:0] miss_due;
  logic [1:0] miss_total;
  logic       miss_owed_q;
  logic       uop_cache_miss_q;

  assign pair_dropped = (cut_i && !ftq_before(trim_ptr, cut_tail_i, head_i)) ||
                        (restart_decode_i && !ftq_before(trim_ptr, restart_tail_i, head_i));
  assign both_target  = both_target_q || (fetch_sent_i && fetch_sent_redirect_i);
  assign both_pair    = (both_pair_q || (fetch_sent_i && !fetch_sent_redirect_i && head_straddle_q)) &&
                        !pair_dropped;

  // Same outcomes as the switch decisions of both paths
  assign pair_resume = pair_cut_q && (uc_done_q == trim_ptr) && !merge_carry_i;
  assign both_keep   = (mode_q == PATH_BOTH) && !lb_lock_i && !lb_exit_i &&
      (restart_decode_i ||
       (!restart_i && (uc_fail_valid_i ? ((uc_fail_ftq_i == head_ftq_q) || uc_fail_carried_i) :
                                         (!pair_resume && ((trim_done_i && !trim_pass_i) ||
                                                           pair_cut_q)))));

  assign legacy_count = (mode_q != PATH_BOTH) && fetch_sent_i && !fetch_sent_carried_i;

  always_comb begin
    miss_due = '0;
    if (!cfg_i.uop_cache_off && !context_i.single_step) begin
      miss_due = 2'(legacy_count) + 2'(both_keep && both_target) + 2'(both_keep && both_pair);
    end
  end

  // The event line carries one count a cycle. The second of two counts
  // that fall due together waits for the next cycle without a count.
  assign miss_total = miss_due + 2'(miss_owed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      both_target_q    <= 1'b0;
      both_pair_q      <= 1'b0;
      miss_owed_q      <= 1'b0;
      uop_cache_miss_q <= 1'b0;
    end else begin
      both_target_q    <= (mode_q == PATH_BOTH) && !restart_i && both_target;
      both_pair_q      <= (mode_q == PATH_BOTH) && !restart_i && both_pair;
      miss_owed_q      <= (miss_total > 2'd1);
      uop_cache_miss_q <= (miss_total != '0);
    end
  end

  assign uop_cache_miss_o = uop_cache_miss_q;

  // Fields the path choice does not read
  logic unused_fields;

  assign unused_fields = ^{cfg_i, context_i, fetch_info_i, restart_pc_i[0], relookup_info};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(ReqContiguous_A, ((req_valid_o + UcReqPorts'(1)) & req_valid_o) == '0)
  `FLU_ASSERT(TakeWithinValid_A, int'(req_take_i) <= $countones(req_valid_o))
  `FLU_ASSERT(NoRequestOnLegacy_A, (mode_q == PATH_LEGACY) |-> (req_valid_o == '0))
  `FLU_ASSERT(NoFetchOffLegacy_A,
              fetch_allow_o |-> ((mode_q == PATH_LEGACY) || ((mode_q == PATH_BOTH) && head_straddle_q)))
  `FLU_ASSERT(DonePrecedesNext_A,
              (mode_q == PATH_UC) |-> (ftq_distance(uc_done_q, uc_next_q) <= ftq_count_t'(FtqDepth)))
  `FLU_ASSERT(PassInOrder_A,
              (uc_pass_valid_i && (mode_q == PATH_UC))
              |-> (ftq_distance(uc_done_q, uc_pass_next_i) <= ftq_distance(uc_done_q, uc_next_q)))
  `FLU_ASSERT(SwitchOutDrained_A,
              ((mode_q == PATH_UC) && (mode_d == PATH_LEGACY) && !uc_fail_valid_i && !restart_i &&
               !lb_lock_i && !lb_exit_i)
              |-> (uc_done_q == uc_next_q))
  `FLU_ASSERT_KNOWN(ModeKnown_A, mode_q)
  `FLU_ASSERT(HeadRequestOnBoth_A, head_req_q |-> (mode_q == PATH_BOTH))
  `FLU_ASSERT(WithdrawWithFlush_A, fetch_withdraw_o |-> (legacy_flush_o && (mode_q != PATH_BOTH)))
  `FLU_ASSERT(WithdrawPairOnly_A,
              fetch_withdraw_o |-> ((fetch_ptr_i == trim_ptr) || (fetch_ptr_i == ftq_inc(trim_ptr, One))))
  `FLU_ASSERT(UcSourceMatches_A, uc_source_q == (mode_q != PATH_LEGACY))
  `FLU_ASSERT(DropOffBoth_A, (uc_drop_o || uc_drop_all_o) |-> (mode_q != PATH_BOTH))
  `FLU_ASSERT(StreamOpenMatches_A,
              stream_open_q == ((mode_q == PATH_UC) && !switch_out_q && !uc_flush_valid_o))
  `FLU_ASSERT(MissOwedOnce_A, !(miss_owed_q && (miss_due == 2'd2)))
  `FLU_COVER(SwitchIn_C, switch_in_done && !restart_i)
  `FLU_COVER(SwitchInRefused_C, switch_in_abort)
  `FLU_COVER(SwitchInCarried_C, switch_in_done && switch_carried_q && !switch_in_abort && !restart_i)
  `FLU_COVER(SwitchOut_C, (mode_q == PATH_UC) && (mode_d == PATH_LEGACY) && !restart_i)
  `FLU_COVER(HeadPass_C, (mode_q == PATH_BOTH) && trim_done_i && trim_pass_i)

endmodule
