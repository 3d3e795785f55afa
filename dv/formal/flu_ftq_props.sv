// ============================================================================
// flu_ftq_props.sv
// Fetch order and restart properties of the FTQ
// ============================================================================

module flu_ftq_props
  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;
  import flu_uop_queue_pkg::*;
#(
    // Cycles a pending entry may wait for its fetch request while fetch is ready
    parameter int unsigned FetchBound = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     resolve_valid_i,
    input logic     resolve_ready_o,
    input resolve_t resolve_i,
    input logic     retire_valid_i,
    input logic     retire_ready_o,
    input ftq_ptr_t retire_ftq_i,
    input logic     redirect_valid_i,
    input logic     redirect_ready_o,

    input logic        [PredWindows-1:0] bp_alloc_valid_i,
    input bp_window_t                    bp_alloc_i        [PredWindows],
    input logic                          bp_alloc_ready_o,
    input ftq_ptr_t                      bp_alloc_ftq_o,
    input logic                          bp1_update_valid_i,
    input bp_update_t                    bp1_update_i,
    input logic        [PredWindows-1:0] bp2_update_valid_i,
    input bp_update_t                    bp2_update_i      [PredWindows],
    input logic                          bp_restart_valid_o,
    input bp_restart_t                   bp_restart_o,

    input logic         fetch_req_valid_o,
    input fetch_req_t   fetch_req_o,
    input logic         fetch_req_ready_i,
    input fetch_flush_t fetch_flush_o,
    input logic         flush_all_o,

    input logic          dec_redirect_valid_i,
    input dec_redirect_t dec_redirect_i,

    input ftq_ptr_t  align_info_ptr_i[FetchBufWindows],
    input ftq_info_t align_info_o    [FetchBufWindows],

    input path_mode_e                       path_mode_o,
    input logic                             legacy_flush_o,
    input ftq_mask_t                        hint_hit_o,
    input logic       [     UcReqPorts-1:0] uc_req_valid_o,
    input uc_req_t                          uc_req_o           [UcReqPorts],
    input logic       [UcReqCountWidth-1:0] uc_req_take_i,
    input logic                             uc_fail_valid_i,
    input ftq_ptr_t                         uc_fail_ftq_i,
    input logic                             uc_fail_carried_i,
    input logic                             trim_done_i,
    input logic                             trim_pass_i,
    input logic                             trim_split_i,
    input logic                             legacy_last_valid_i,
    input ftq_ptr_t                         legacy_last_ftq_i,

    input logic                       lb_lock_valid_i,
    input ftq_ptr_t                   lb_lock_ftq_i,
    input logic      [LoopStream-1:0] lb_entry_valid_o,
    input lb_entry_t                  lb_entry_o      [LoopStream],
    input logic      [           1:0] lb_entry_take_i,
    input logic                       lb_exit_valid_i,
    input lb_exit_t                   lb_exit_i,
    input logic                       lb_active_i,
    input logic                       lb_flushed_o,

    // Queue pointers, read for the pointer-order property
    input ftq_ptr_t head_q,
    input ftq_ptr_t retire_q,
    input ftq_ptr_t tail_q
);

  `include "flu_formal.svh"

  localparam int unsigned CountWidth = FtqIdxWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [VaWidth-2:0] parcel_addr_t;

  function automatic count_t distance(ftq_ptr_t from, ftq_ptr_t to);
    return count_t'({to.wrap, to.idx} - {from.wrap, from.idx});
  endfunction

  function automatic ftq_ptr_t advance(ftq_ptr_t ptr, count_t step);
    return ftq_ptr_t'({ptr.wrap, ptr.idx} + step);
  endfunction

  // ptr lies in [low, high) counted from low
  function automatic logic in_span(ftq_ptr_t ptr, ftq_ptr_t low, ftq_ptr_t high);
    return distance(low, ptr) < distance(low, high);
  endfunction

  // --------------------------------------------------------------------------
  // Transfers
  // --------------------------------------------------------------------------

  logic   fetch_take;
  logic   retire_take;
  logic   redirect_take;
  logic   resolve_cut;
  logic   flush_all;
  logic   flush_part;
  count_t alloc_count;
  count_t uc_count;
  count_t loop_count;
  logic   uc_take;
  logic   uc_head_take;
  logic   uc_fail;
  logic   trim_keeps;
  logic   both_paths;
  logic   trim_splits;
  logic   both_fail;
  logic   both_carried;
  logic   loop_take;

  assign fetch_take = fetch_req_valid_o && fetch_req_ready_i;
  assign retire_take = retire_valid_i && retire_ready_o;
  assign redirect_take = redirect_valid_i && redirect_ready_o;
  assign resolve_cut = resolve_valid_i && resolve_ready_o && (resolve_i.kind == RES_MISPREDICT);
  assign flush_all = fetch_flush_o.valid && fetch_flush_o.all;
  assign flush_part = fetch_flush_o.valid && !fetch_flush_o.all;

  // The uop cache delivers on the uop-cache path. After a restart that both
  // paths serve, its single request is the restart entry, which the legacy
  // path also fetches until the trim stage picks one of them. When the trim
  // stage keeps the uop cache, the restart entry counts as delivered by it,
  // and the entry after it too for a target in the last parcel, whose head
  // requests name both. A split leaves the legacy path to deliver again from
  // the entry that the trim stage cut.
  assign both_paths = path_mode_o == PATH_BOTH;
  assign uc_count = count_t'(uc_req_take_i);
  assign uc_take = (uc_req_take_i != '0) && (path_mode_o == PATH_UC);
  assign uc_head_take = (uc_req_take_i != '0) && both_paths;
  assign trim_keeps = trim_done_i && trim_pass_i && !trim_split_i && !uc_fail_valid_i && both_paths;
  assign trim_splits = trim_done_i && trim_pass_i && trim_split_i && !uc_fail_valid_i && both_paths;
  assign loop_count = count_t'(lb_entry_take_i);
  assign loop_take = (lb_entry_take_i != '0);

  always_comb begin
    alloc_count = '0;
    for (int k = 0; k < PredWindows; k++) begin
      if (bp_alloc_valid_i[k] && bp_alloc_ready_o) begin
        alloc_count = alloc_count + count_t'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference pointers
  // --------------------------------------------------------------------------

  // The model keeps the allocation order as the predictor sees it. A whole
  // flush restarts it at the restart pointer, and a partial flush drops the
  // entries from its pointer on. The flush outputs of a cycle apply before
  // the transfers of that cycle, as they do for every unit behind the queue.
  // The delivery pointer names the next entry that a path owes. The legacy
  // path, the uop cache and the loop buffer each move it on by the entries
  // they take. A loop-buffer lock and a uop-cache failure drop the entries
  // delivered from their pointer on, so they move it back there.
  logic         started_q;
  logic         restart_pending_q;
  ftq_ptr_t     tail_model_q;
  ftq_ptr_t     deliver_q;
  ftq_ptr_t     retire_model_q;
  ftq_ptr_t     base_q;
  ftq_ptr_t     restart_entry_q;
  vaddr_t       restart_pc_q;
  parcel_addr_t entry_pc_q        [FtqDepth];

  logic         restart_pending;
  ftq_ptr_t     tail_now;
  ftq_ptr_t     deliver_now;
  ftq_ptr_t     base_now;
  ftq_ptr_t     restart_entry;
  vaddr_t       restart_pc;
  ftq_ptr_t     sent_end;
  ftq_ptr_t     uc_expect;
  ftq_ptr_t     deliver_next;

  // A failure on the uop-cache path, or on both paths for the entry after
  // the restart entry, hands delivery back to the legacy path
  assign both_fail = uc_fail_valid_i && both_paths && (uc_fail_ftq_i != restart_entry_q);
  assign uc_fail   = (uc_fail_valid_i && (path_mode_o == PATH_UC)) || both_fail;

  // A failed carried-in window after a target that holds only an open first
  // half leaves delivery with the legacy path, which fetches that window
  assign both_carried = both_fail && uc_fail_carried_i;

  always_comb begin
    restart_pending = restart_pending_q;
    tail_now        = tail_model_q;
    deliver_now     = deliver_q;
    base_now        = base_q;
    restart_entry   = restart_entry_q;
    restart_pc      = restart_pc_q;
    if (flush_all) begin
      restart_pending = 1'b1;
      tail_now        = bp_restart_o.next_ftq;
      deliver_now     = bp_restart_o.next_ftq;
      base_now        = bp_restart_o.next_ftq;
      restart_entry   = bp_restart_o.next_ftq;
      restart_pc      = bp_restart_o.pc;
    end else if (flush_part) begin
      tail_now = fetch_flush_o.from;
      // Counted from the retire pointer, because a lock in the cycle of a
      // decode restart moves delivery back before that restart's entry
      if (distance(retire_model_q, fetch_flush_o.from) < distance(retire_model_q, deliver_q)) begin
        deliver_now = fetch_flush_o.from;
      end
    end
  end

  // Loop-buffer state as the uop queue keeps it, from the cycle after the
  // lock to the exit. A request left in the fetch register at the lock may
  // still be taken, and its entry is replayed again.
  logic     straddle_head;
  ftq_ptr_t trim_entry;

  assign straddle_head = &restart_pc[WindowLsb-1:1];
  assign trim_entry    = straddle_head ? advance(restart_entry, count_t'(1)) : restart_entry;

  // A legacy request that resumes after a split starts inside its entry
  logic split_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= 1'b0;
    end else if (flush_all || (fetch_take && !fetch_req_o.carried)) begin
      split_q <= trim_splits;
    end else if (trim_splits) begin
      split_q <= 1'b1;
    end
  end

  logic locked_q;
  logic locked_now;
  logic held_q;
  logic held_now;
  logic loop_flushed_q;
  logic fetch_held;
  logic held_next;

  assign locked_now = locked_q && !flush_all;
  assign held_now = held_q && !flush_all;
  assign fetch_held = fetch_req_valid_o && !fetch_take;
  assign held_next = lb_lock_valid_i ? fetch_held : (held_now && !fetch_take);

  // Delivery order of the cycle: legacy request, then uop cache or loop
  assign uc_expect = (fetch_take && !locked_now && !fetch_req_o.carried) ? advance(
      deliver_now, count_t'(1)
  ) : deliver_now;

  always_comb begin
    deliver_next = uc_expect;
    if (uc_take) begin
      deliver_next = advance(uc_expect, uc_count);
    end
    if (loop_take) begin
      deliver_next = advance(uc_expect, loop_count);
    end
    if (uc_fail && !locked_now && !both_carried) begin
      deliver_next = uc_fail_ftq_i;
    end
    if (trim_keeps) begin
      deliver_next = advance(trim_entry, count_t'(1));
    end
    if (trim_splits) begin
      deliver_next = trim_entry;
    end
    if (lb_lock_valid_i) begin
      deliver_next = lb_lock_ftq_i;
    end
  end

  // Oldest entry not retired, counting a retire of this cycle
  ftq_ptr_t unretired;

  assign unretired = retire_take ? advance(retire_ftq_i, count_t'(1)) : retire_model_q;

  // Entries both allocated and delivered end here. An entry split by the
  // trim stage is partly delivered by the uop cache, so its instructions may
  // resolve and redirect, but it retires only once the legacy path has
  // delivered the rest.
  ftq_ptr_t started_end;
  ftq_ptr_t whole_end;

  assign started_end = split_q ? advance(deliver_now, count_t'(1)) : deliver_now;
  assign sent_end = (distance(
      retire_model_q, started_end
  ) < distance(
      retire_model_q, tail_now
  )) ? started_end : tail_now;
  assign whole_end = (distance(
      retire_model_q, deliver_now
  ) < distance(
      retire_model_q, tail_now
  )) ? deliver_now : tail_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q         <= 1'b0;
      restart_pending_q <= 1'b0;
      tail_model_q      <= '0;
      deliver_q         <= '0;
      restart_entry_q   <= '0;
      restart_pc_q      <= '0;
      locked_q          <= 1'b0;
      held_q            <= 1'b0;
      loop_flushed_q    <= 1'b0;
    end else begin
      started_q         <= started_q || redirect_take;
      restart_pending_q <= restart_pending && !fetch_take && !trim_keeps && !trim_splits;
      tail_model_q      <= advance(tail_now, alloc_count);
      deliver_q         <= deliver_next;
      restart_entry_q   <= restart_entry;
      restart_pc_q      <= restart_pc;
      locked_q          <= (locked_now || lb_lock_valid_i) && !lb_exit_valid_i;
      held_q            <= held_next;
      loop_flushed_q    <= !lb_lock_valid_i && locked_now && (loop_flushed_q || lb_flushed_o);
    end
  end

  // Retire pointer, and the restart bases moved past retired entries. The
  // back-end base is the restart entry of the last flush_all_o, because
  // nothing delivered before it is left behind the queue.
  ftq_ptr_t retired_next;
  logic     base_retired;
  ftq_ptr_t back_base_q;
  ftq_ptr_t back_base_now;
  logic     back_base_retired;

  assign retired_next = advance(retire_ftq_i, count_t'(1));
  assign base_retired = distance(retire_model_q, base_now) < distance(retire_model_q, retired_next);
  assign back_base_now = (flush_all && flush_all_o) ? bp_restart_o.next_ftq : back_base_q;
  assign back_base_retired = distance(
      retire_model_q, back_base_now
  ) < distance(
      retire_model_q, retired_next
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_model_q <= '0;
      base_q         <= '0;
      back_base_q    <= '0;
    end else if (retire_take) begin
      retire_model_q <= retired_next;
      base_q         <= base_retired ? retired_next : base_now;
      back_base_q    <= back_base_retired ? retired_next : back_base_now;
    end else begin
      base_q      <= base_now;
      back_base_q <= back_base_now;
    end
  end

  // Window PCs in allocation order; data only, so not reset
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PredWindows; k++) begin
      if (bp_alloc_valid_i[k] && bp_alloc_ready_o) begin
        entry_pc_q[advance(tail_now, count_t'(k)).idx] <= bp_alloc_i[k].pc[VaWidth-1:1];
      end
    end
  end

  parcel_addr_t fetch_entry_pc;

  assign fetch_entry_pc = entry_pc_q[deliver_now.idx];

  // --------------------------------------------------------------------------
  // Input assumptions
  // --------------------------------------------------------------------------

  logic override_in_range;
  logic alloc_contiguous;

  // An override keeps every retired entry, counting a retire of its cycle
  function automatic logic override_ok(ftq_ptr_t ftq, ftq_ptr_t base, ftq_ptr_t tail, logic retire,
                                       ftq_ptr_t retired);
    return in_span(ftq, base, tail) && (!retire || in_span(ftq, retired, tail));
  endfunction

  always_comb begin
    override_in_range = 1'b1;
    if (bp1_update_valid_i && bp1_update_i.overrides && !override_ok(
            bp1_update_i.ftq, base_now, tail_now, retire_take, retire_ftq_i
        )) begin
      override_in_range = 1'b0;
    end
    for (int k = 0; k < PredWindows; k++) begin
      if (bp2_update_valid_i[k] && bp2_update_i[k].overrides && !override_ok(
              bp2_update_i[k].ftq, base_now, tail_now, retire_take, retire_ftq_i
          )) begin
        override_in_range = 1'b0;
      end
    end
    alloc_contiguous = 1'b1;
    for (int k = 1; k < PredWindows; k++) begin
      if (bp_alloc_valid_i[k] && !bp_alloc_valid_i[k-1]) begin
        alloc_contiguous = 1'b0;
      end
    end
  end

  // The queue ignores decode in the cycle of a whole flush or a legacy-path
  // flush and from a loop-buffer lock to the cycle after its exit, because a
  // decode redirect then comes only from an item that is dropped
  logic exit_seen_q;
  logic decode_quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_seen_q <= 1'b0;
    end else begin
      exit_seen_q <= lb_exit_valid_i;
    end
  end

  assign decode_quiet = flush_all || legacy_flush_o || lb_lock_valid_i || lb_active_i || locked_q
                        || exit_seen_q;

  // The back end retires and resolves only entries it has received and never
  // resolves a retired one, and decode redirects only entries it has decoded
  // and not retired, except while the queue ignores decode. The predictor
  // overrides only entries it allocated since its last restart.
  `FLU_REQUIRE(StartFirst_M, (retire_valid_i || resolve_valid_i) -> started_q)
  `FLU_REQUIRE(RetireSent_M, retire_valid_i -> in_span(retire_ftq_i, retire_model_q, whole_end))

  // While both paths serve a restart, the last uop of the restart entry has
  // not passed the trim stage, whose report ends that mode, so neither that
  // entry nor a later one retires
  `FLU_REQUIRE(RetireAfterTrim_M, (retire_valid_i && both_paths) -> in_span(
               retire_ftq_i, retire_model_q, restart_entry))
  `FLU_REQUIRE(ResolveSent_M, (resolve_valid_i && (resolve_i.kind == RES_MISPREDICT)) -> in_span(
               resolve_i.ftq, unretired, sent_end))
  `FLU_REQUIRE(DecodeRedirectSent_M, (dec_redirect_valid_i && !decode_quiet) -> (in_span(
               dec_redirect_i.ftq, unretired, sent_end) && in_span(
               dec_redirect_i.ftq, back_base_now, sent_end)))
  `FLU_REQUIRE(OverrideOwnEntry_M, override_in_range)
  `FLU_REQUIRE(AllocContiguous_M, alloc_contiguous)

  // --------------------------------------------------------------------------
  // Loop-buffer and uop-cache contract
  // --------------------------------------------------------------------------

  logic     loop_take_ok;
  ftq_ptr_t closing_entry;

  assign closing_entry = ftq_ptr_t'({lb_lock_ftq_i.wrap, lb_lock_ftq_i.idx} - count_t'(1));

  always_comb begin
    loop_take_ok = 1'b1;
    for (int k = 0; k < LoopStream; k++) begin
      if ((count_t'(k) < loop_count) && !(lb_entry_valid_o[k] && lb_entry_o[k].final_end)) begin
        loop_take_ok = 1'b0;
      end
    end
  end

  logic closing_sent;
  logic closing_kept;
  logic active_in_replay;
  logic exit_at_base;
  logic fail_delivered;

  assign closing_sent = in_span(closing_entry, back_base_now, sent_end);
  assign closing_kept = in_span(closing_entry, unretired, sent_end);

  assign active_in_replay = flush_all || flush_all_o || (lb_active_i == (locked_q || lb_lock_valid_i));
  assign exit_at_base = locked_now && loop_flushed_q && !loop_take && !lb_exit_i.carry_out
                        && (lb_exit_i.ftq == deliver_now);
  // A failure names an entry that the uop cache was asked for, so an
  // allocated one, at or before the next entry owed. On both paths that is
  // a head request, because the carried-in window fetch moves the next entry
  // owed past them.
  assign fail_delivered = (distance(unretired, uc_fail_ftq_i) <= distance(unretired, uc_expect))
                          && in_span(uc_fail_ftq_i, unretired, tail_now)
                          && (!both_paths || (uc_fail_ftq_i == restart_entry) ||
                              (uc_fail_ftq_i == trim_entry));

  // The loop buffer locks one cycle after it leaves detection, so with no
  // replay active in the cycle before, and never in a cycle of flush_all_o.
  // A decode restart may show in the lock cycle. The lock names the entry
  // after the closing entry of a body that rename has received, so the
  // closing entry is delivered since the last back-end flush, kept by later
  // flushes and not retired. Its uops reached rename through the merge,
  // which holds legacy uops while both paths run, and through the trim
  // stage, whose report ends that mode, so no lock comes while both paths
  // run. The loop buffer is active from the lock to the exit, takes only
  // presented final entries and sends its exit once the paths were flushed,
  // naming the first entry not replayed. A back-end flush ends the replay
  // without an exit.
  logic lb_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_active_q <= 1'b0;
    end else begin
      lb_active_q <= lb_active_i;
    end
  end

  `FLU_REQUIRE(LoopLockIdle_M, lb_lock_valid_i -> (lb_active_i && !lb_active_q && !flush_all_o))
  `FLU_REQUIRE(LoopLockDelivered_M, lb_lock_valid_i -> (closing_sent && closing_kept))
  `FLU_REQUIRE(LoopLockAfterTrim_M, lb_lock_valid_i -> (path_mode_o != PATH_BOTH))
  `FLU_REQUIRE(LoopActive_M, active_in_replay)
  `FLU_REQUIRE(LoopTakePresented_M, loop_take_ok)
  `FLU_REQUIRE(LoopExitAtBase_M, lb_exit_valid_i -> exit_at_base)

  // The uop cache takes only presented requests, a failure outside a replay
  // names an entry that it was asked for, and the trim stage reports on the head request of
  // a restart only after the uop cache has taken it
  logic head_taken_q;
  logic uc_take_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_taken_q <= 1'b0;
    end else begin
      head_taken_q <= (head_taken_q && !flush_all) || uc_head_take;
    end
  end

  always_comb begin
    uc_take_ok = 1'b1;
    for (int k = 0; k < UcReqPorts; k++) begin
      if ((count_t'(k) < uc_count) && !uc_req_valid_o[k]) begin
        uc_take_ok = 1'b0;
      end
    end
  end

  // The I-cache empties its request queue on a whole flush, so it is ready
  // in the cycle after one. The trim stage and the merge stop in a cycle of
  // flush_all_o, the flush that they read.
  logic flush_all_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_all_q <= 1'b0;
    end else begin
      flush_all_q <= flush_all;
    end
  end

  `FLU_REQUIRE(ReadyAfterFlush_M, flush_all_q -> fetch_req_ready_i)

  // The merge reports the last legacy uop of an entry only after fetch has
  // taken a request for that entry since the last flush that clears the
  // legacy path, and never for an entry that a flush dropped, because the
  // uops of a dropped entry never reach it. The report is a register, so it
  // still shows in the cycle of such a flush.
  logic     [FtqDepth-1:0] fetched_q;
  ftq_ptr_t                fetched_ptr_q[FtqDepth];

  // A flush drops the marks of the entries from its pointer on. A restart
  // request may be taken before its entry is allocated, so the mark of the
  // entry at the model's tail is dropped as well. The merge may still hold
  // the last legacy uop of a retired entry, so older marks stay.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= '0;
    end else begin
      if (flush_all_o || legacy_flush_o) begin
        fetched_q <= '0;
      end
      for (int k = 0; k < FtqDepth; k++) begin
        if ((flush_part && in_span(
                fetched_ptr_q[k], fetch_flush_o.from, advance(tail_model_q, count_t'(1))
            )) || (flush_all && in_span(
                fetched_ptr_q[k], bp_restart_o.next_ftq, advance(tail_model_q, count_t'(1))
            ))) begin
          fetched_q[k] <= 1'b0;
        end
      end
      if (fetch_take) begin
        fetched_q[fetch_req_o.ftq.idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_take) begin
      fetched_ptr_q[fetch_req_o.ftq.idx] <= fetch_req_o.ftq;
    end
  end

  ftq_ptr_t last_fetched_ptr;
  logic     last_fetched;

  assign last_fetched_ptr = fetched_ptr_q[legacy_last_ftq_i.idx];
  assign last_fetched = fetched_q[legacy_last_ftq_i.idx] && (last_fetched_ptr == legacy_last_ftq_i);

  `FLU_REQUIRE(LegacyLastFetched_M, legacy_last_valid_i -> last_fetched)
  `FLU_REQUIRE(TrimOutsideFlush_M, trim_done_i -> !flush_all_o)
  `FLU_REQUIRE(UcFailOutsideFlush_M, uc_fail_valid_i -> !flush_all_o)
  `FLU_REQUIRE(UcTakePresented_M, uc_take_ok)
  `FLU_REQUIRE(UcFailDelivered_M, (uc_fail && !locked_now && !lb_lock_valid_i) -> fail_delivered)
  `FLU_REQUIRE(TrimAfterHead_M, (trim_done_i && both_paths) -> head_taken_q)

  // The trim stage passes the uops of its entry only once the entry is
  // allocated and final. An entry turns final with a BP2 update of the
  // live entry, or a decode redirect that names it and that the queue does
  // not ignore, and an allocation clears the flag.
  ftq_mask_t final_seen_q;
  ftq_mask_t final_seen_next;

  always_comb begin
    final_seen_next = final_seen_q;
    for (int k = 0; k < PredWindows; k++) begin
      if (bp2_update_valid_i[k] && in_span(bp2_update_i[k].ftq, retire_model_q, tail_now)) begin
        final_seen_next[bp2_update_i[k].ftq.idx] = 1'b1;
      end
    end
    if (dec_redirect_valid_i && !decode_quiet) begin
      final_seen_next[dec_redirect_i.ftq.idx] = 1'b1;
    end
    for (int k = 0; k < PredWindows; k++) begin
      if (bp_alloc_valid_i[k] && bp_alloc_ready_o) begin
        final_seen_next[advance(tail_now, count_t'(k)).idx] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_seen_q <= '0;
    end else begin
      final_seen_q <= final_seen_next;
    end
  end

  `FLU_REQUIRE(TrimAfterFinal_M, (trim_done_i && both_paths) -> (final_seen_q[trim_entry.idx] &&
               in_span(trim_entry, retire_model_q, tail_now)))

  // --------------------------------------------------------------------------
  // Predictor timing
  // --------------------------------------------------------------------------

  // A group allocated in one cycle is in BP1 in the next and in BP2 in the
  // one after. A restart empties both stages, and a BP2 override drops the
  // group in BP1. BP1 sends only overrides, for an entry of its group, and
  // BP2 sends window k of its group on port k.
  logic     bp1_group_q;
  ftq_ptr_t bp1_base_q;
  count_t   bp1_count_q;
  logic     bp2_group_q;
  ftq_ptr_t bp2_base_q;
  count_t   bp2_count_q;
  logic     bp2_overrides;
  logic     bp1_in_group;
  logic     bp2_in_group;

  always_comb begin
    bp2_overrides = 1'b0;
    bp2_in_group  = 1'b1;
    for (int k = 0; k < PredWindows; k++) begin
      if (bp2_update_valid_i[k] && bp2_update_i[k].overrides) begin
        bp2_overrides = 1'b1;
      end
      if (bp2_update_valid_i[k] && !(bp2_group_q && (count_t'(k) < bp2_count_q)
                                     && (bp2_update_i[k].ftq == advance(
              bp2_base_q, count_t'(k)
          )))) begin
        bp2_in_group = 1'b0;
      end
    end
  end

  assign bp1_in_group = bp1_group_q && bp1_update_i.overrides && in_span(
      bp1_update_i.ftq, bp1_base_q, advance(bp1_base_q, bp1_count_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp1_group_q <= 1'b0;
      bp2_group_q <= 1'b0;
    end else begin
      bp1_group_q <= (alloc_count != '0);
      bp2_group_q <= bp1_group_q && !bp_restart_valid_o && !bp2_overrides;
    end
  end

  always_ff @(posedge clk_i) begin
    bp1_base_q  <= tail_now;
    bp1_count_q <= alloc_count;
    bp2_base_q  <= bp1_base_q;
    bp2_count_q <= bp1_count_q;
  end

  // The predictor allocates at a restart whenever the queue has room
  `FLU_REQUIRE(RestartAllocates_M, (bp_restart_valid_o && bp_alloc_ready_o) -> bp_alloc_valid_i[0])

  `FLU_REQUIRE(Bp1OwnGroup_M, bp1_update_valid_i -> (bp1_in_group && !bp_restart_valid_o))
  `FLU_REQUIRE(Bp2OwnGroup_M, (bp2_update_valid_i != '0) -> (bp2_in_group && !bp_restart_valid_o))

  // --------------------------------------------------------------------------
  // Ordering, none lost or duplicated
  // --------------------------------------------------------------------------

  count_t owed;
  logic owed_allocated;
  logic pc_matches;
  logic window_matches;
  ftq_ptr_t entry_before;

  assign owed = distance(deliver_now, tail_now);
  assign owed_allocated = (owed != '0) && (owed <= count_t'(FtqDepth));
  assign entry_before = ftq_ptr_t'({deliver_now.wrap, deliver_now.idx} - count_t'(1));
  assign window_matches = fetch_req_o.pc[VaWidth-1:WindowLsb] == fetch_entry_pc[VaWidth-2:WindowLsb-1];
  assign pc_matches = split_q ? window_matches : (fetch_req_o.pc[VaWidth-1:1] == fetch_entry_pc);

  // Every request taken names the next entry in allocation order, a restart
  // request exactly when a whole flush asked for one, and an ordinary request
  // only an allocated entry with the PC that the predictor gave it. From a
  // loop-buffer lock to its exit, only the request held at the lock is taken.
  `FLU_PROVE(
      FetchInOrder_P,
      (fetch_take && !locked_now && !fetch_req_o.carried) -> (fetch_req_o.ftq == deliver_now))
  `FLU_PROVE(
      FetchCarriedBefore_P,
      (fetch_take && !locked_now && fetch_req_o.carried) -> (fetch_req_o.ftq == entry_before))
  `FLU_PROVE(FetchStopsInReplay_P, (fetch_take && locked_now) -> held_now)
  `FLU_PROVE(FetchRestartOnce_P, fetch_take -> (fetch_req_o.redirect == restart_pending))
  `FLU_PROVE(FetchRestartPc_P, (fetch_take && restart_pending) -> (fetch_req_o.pc == restart_pc))
  `FLU_PROVE(FetchAllocated_P,
             (fetch_take && !restart_pending && !locked_now && !fetch_req_o.carried) -> owed_allocated)
  `FLU_PROVE(FetchPc_P,
             (fetch_take && !restart_pending && !locked_now && !fetch_req_o.carried) -> pc_matches)

  // The uop cache and the loop buffer take allocated entries in the same
  // order. The head requests of a restart name the restart entry and, for a
  // target in the last parcel, the entry after it.
  count_t uc_owed;
  logic   head_names;

  assign uc_owed = distance(uc_expect, tail_now);
  assign head_names = (uc_req_o[0].ftq == restart_entry) ? (uc_count <= (straddle_head ? 2 : 1)) :
      (straddle_head && (uc_req_o[0].ftq == trim_entry) && (uc_count == count_t'(1)));

  // Legacy fetch holds no request on the uop-cache path. A restart request
  // still held when the trim stage keeps the uop cache would otherwise be
  // taken in the cycle of the legacy-path flush and fetch its entry again.
  `FLU_PROVE(FetchOffUcPath_P, fetch_req_valid_o -> (path_mode_o != PATH_UC))
  `FLU_PROVE(RestartOffUcPath_P,
             (fetch_req_valid_o && fetch_req_o.redirect) -> (path_mode_o != PATH_UC))

  // A restart request is shown only in the cycle of its whole flush or in the
  // cycle after it, so the I-cache never holds older requests when it sees one
  `FLU_PROVE(RedirectWithFlush_P,
             (fetch_req_valid_o && fetch_req_o.redirect) -> (flush_all || flush_all_q))

  `FLU_PROVE(UcInOrder_P, uc_take -> ((uc_req_o[0].ftq == uc_expect) && (uc_count <= uc_owed)))
  `FLU_PROVE(UcHeadIsRestart_P, uc_head_take -> head_names)

  // The output stage rebuilds each uop PC from its entry, so a head request
  // is taken only once the predictor allocates the restart entry, unless a
  // whole flush taken in the same cycle drops it
  `FLU_PROVE(UcHeadAllocated_P,
             uc_head_take -> ((tail_now != restart_entry) || (bp_alloc_valid_i[0] && bp_alloc_ready_o) ||
                              redirect_take || resolve_cut || (dec_redirect_valid_i && !decode_quiet)))
  `FLU_PROVE(
      LoopInOrder_P,
      loop_take -> (locked_now && (lb_entry_o[0].ftq == deliver_now) && (loop_count <= owed)))

  // Allocation continues at the model's tail, so no entry is skipped
  `FLU_PROVE(AllocAtTail_P, bp_alloc_ready_o -> (bp_alloc_ftq_o == tail_now))

  // Retire never passes allocation, and head never passes retire
  `FLU_PROVE(RetireBehindTail_P, (distance(head_q, retire_q) <= distance(head_q, tail_q
             )) && (distance(head_q, tail_q) <= count_t'(FtqDepth)))
  `FLU_PROVE(TailMatchesModel_P, tail_q == tail_now)
  `FLU_PROVE(RetireMatchesModel_P, retire_q == retire_model_q)

  // --------------------------------------------------------------------------
  // Final entries kept
  // --------------------------------------------------------------------------

  // The aligner steers only entries that its read ports return as final, so
  // a partial flush must drop none of them. An entry counts as read final
  // from the first such read until its slot is allocated again. A read in
  // the flush cycle itself counts.
  logic [FtqDepth-1:0] read_final_q;
  logic [FtqDepth-1:0] read_final_now;
  logic [FtqDepth-1:0] alloc_slots;
  logic                drops_read_final;

  always_comb begin
    read_final_now = read_final_q;
    for (int port = 0; port < FetchBufWindows; port++) begin
      if (align_info_o[port].final_end) begin
        read_final_now[align_info_ptr_i[port].idx] = 1'b1;
      end
    end
    alloc_slots = '0;
    for (int k = 0; k < PredWindows; k++) begin
      if (bp_alloc_valid_i[k] && bp_alloc_ready_o) begin
        alloc_slots[advance(tail_now, count_t'(k)).idx] = 1'b1;
      end
    end
    drops_read_final = 1'b0;
    for (int k = 0; k < FtqDepth; k++) begin
      if ((count_t'(k) < distance(
              fetch_flush_o.from, tail_model_q
          )) && read_final_now[advance(
              fetch_flush_o.from, count_t'(k)
          ).idx]) begin
        drops_read_final = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_final_q <= '0;
    end else begin
      read_final_q <= read_final_now & ~alloc_slots;
    end
  end

  `FLU_PROVE(PartialFlushKeepsFinal_P, flush_part -> !drops_read_final)

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------

  // A trap-and-redirect, a mispredict resolution or a decode redirect that
  // the queue does not ignore shows the restart request in the next cycle.
  logic redirect_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_seen_q <= 1'b0;
    end else begin
      redirect_seen_q <= redirect_take || resolve_cut || (dec_redirect_valid_i && !decode_quiet);
    end
  end

  `FLU_PROVE_SVA(
      RestartNextCycle_P,
      !redirect_seen_q || (bp_restart_valid_o && fetch_req_valid_o && fetch_req_o.redirect),
      (redirect_take || resolve_cut || (dec_redirect_valid_i && !decode_quiet)) |=> (bp_restart_valid_o && fetch_req_valid_o && fetch_req_o.redirect))

  // With an entry or a restart waiting and fetch ready, a request is taken
  // within FetchBound cycles. An entry is waited for only while the legacy
  // path has delivered alone for two cycles and the entry has no uop-cache
  // hit mark, because the loop buffer and a switch to the uop cache hold
  // legacy fetch for as long as they need.
  localparam int unsigned WaitWidth = $clog2(FetchBound + 2);

  logic                      path_event;
  logic      [          1:0] legacy_age_q;
  logic                      legacy_alone;
  ftq_mask_t                 hint_seen_q;
  ftq_mask_t                 hint_seen;
  logic                      fetch_waiting;
  logic      [WaitWidth-1:0] wait_q;

  assign path_event = (path_mode_o != PATH_LEGACY) || legacy_flush_o || lb_lock_valid_i
                      || lb_active_i || locked_q || lb_exit_valid_i;
  assign hint_seen = hint_seen_q | hint_hit_o;
  assign legacy_alone = (legacy_age_q == 2'd2) && !path_event && !hint_seen[deliver_now.idx];

  // A switch to the uop cache starts only at an entry with a hit mark, and
  // holds legacy fetch even if a later lookup clears the mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_seen_q <= '0;
    end else begin
      hint_seen_q <= hint_seen & ~alloc_slots;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legacy_age_q <= '0;
    end else if (path_event) begin
      legacy_age_q <= '0;
    end else if (legacy_age_q != 2'd2) begin
      legacy_age_q <= legacy_age_q + 2'd1;
    end
  end

  assign fetch_waiting = (restart_pending || (legacy_alone && owed_allocated)) && fetch_req_ready_i
                         && !fetch_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!fetch_waiting || fetch_flush_o.valid) begin
      wait_q <= '0;
    end else if (wait_q <= WaitWidth'(FetchBound)) begin
      wait_q <= wait_q + WaitWidth'(1);
    end
  end

  `FLU_PROVE_SVA(FetchWithinBound_P, wait_q < WaitWidth'(FetchBound),
                 fetch_waiting [* FetchBound + 1] |-> 0)

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------

  `FLU_REACH(FullQueue_R, distance(head_q, tail_q) == count_t'(FtqDepth))
  `FLU_REACH(RestartTaken_R, fetch_take && restart_pending)
  `FLU_REACH(PartialFlush_R, flush_part && (deliver_now != deliver_q))
  `FLU_REACH(TripleAlloc_R, alloc_count == count_t'(PredWindows))
  `FLU_REACH(LoopExit_R, lb_exit_valid_i)
  `FLU_REACH(FetchAfterExit_R, fetch_take && !locked_now && (legacy_age_q != 2'd2))

  // Uop-cache path, reachable with the uop cache on only
  path_mode_e path_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_mode_q <= PATH_LEGACY;
    end else begin
      path_mode_q <= path_mode_o;
    end
  end

  `FLU_REACH(UcTake_R, uc_take)
  `FLU_REACH(UcFailOnPath_R, uc_fail_valid_i && (path_mode_o == PATH_UC))
  `FLU_REACH(UcSwitchOut_R, (path_mode_q == PATH_UC) && (path_mode_o == PATH_LEGACY))

endmodule
