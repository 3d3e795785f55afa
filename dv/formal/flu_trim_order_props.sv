// ============================================================================
// flu_trim_order_props.sv
// Trim stage uop order, cuts and splits
// ============================================================================

module flu_trim_order_props
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_all_i,

    input logic       [DeliverWidth-1:0] in_valid_i,
    input uq_uop_t                       in_i           [DeliverWidth],
    input logic                          in_ready_o,
    input logic       [DeliverWidth-1:0] out_valid_o,
    input uq_uop_t                       out_o          [DeliverWidth],
    input logic                          out_ready_i,
    input logic                          active_i,
    input ftq_ptr_t                      ftq_i,
    input ftq_info_t                     info_i,
    input logic                          record_valid_i,
    input uc_record_t                    record_i,
    input logic                          pair_taken_i,
    input logic                          drop_i,
    input logic                          drop_all_i,
    input logic                          cut_o,
    input logic                          done_o,
    input logic                          pass_o,
    input logic                          split_o,
    input parcel_t                       split_parcel_o
);

  `include "flu_formal.svh"

  // --------------------------------------------------------------------------
  // Slots of the target
  // --------------------------------------------------------------------------

  logic    [DeliverWidth-1:0] target;
  parcel_t                    inst_end [DeliverWidth];
  logic                       in_fire;
  logic    [DeliverWidth-1:0] kept;
  logic    [DeliverWidth-1:0] dropped;
  logic    [DeliverWidth-1:0] named;

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      inst_end[slot] = uc_inst_end(in_i[slot].uop);
      target[slot]   = active_i && in_valid_i[slot] && in_i[slot].from_uop_cache &&
          (in_i[slot].ftq == ftq_i);
      named[slot]    = in_valid_i[slot] && in_i[slot].from_uop_cache &&
          (drop_all_i || (drop_i && (in_i[slot].ftq == ftq_i)));
    end
  end

  assign in_fire = (in_valid_i != '0) && in_ready_o && !flush_all_i;
  assign kept    = in_fire ? (in_valid_i & out_valid_o) : '0;
  assign dropped = in_fire ? (in_valid_i & ~out_valid_o) : '0;

  // --------------------------------------------------------------------------
  // Episode of one target
  // --------------------------------------------------------------------------

  // An episode runs while active_i stays high with no whole flush. The
  // registers keep the target's inputs and the ends of its uops so far. A
  // back-end restart that starts both paths again keeps active_i high, so
  // the next episode begins in the cycle of its whole flush.
  logic       going_q;
  ftq_info_t  info_q;
  logic       record_valid_q;
  uc_record_t record_q;
  logic       taken_q;
  parcel_t    last_end_q;
  logic       kept_q;
  parcel_t    kept_end_q;
  logic       dropped_q;
  logic       pair_taken_q;
  logic       done_q;
  logic       going;

  assign going = active_i && going_q && !flush_all_i;

  logic    taken_now;
  parcel_t last_end_now;
  logic    kept_now;
  parcel_t kept_end_now;

  always_comb begin
    taken_now    = 1'b0;
    last_end_now = last_end_q;
    kept_now     = 1'b0;
    kept_end_now = kept_end_q;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (in_fire && target[slot]) begin
        taken_now    = 1'b1;
        last_end_now = inst_end[slot];
      end
      if (kept[slot] && target[slot]) begin
        kept_now     = 1'b1;
        kept_end_now = inst_end[slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_all_i || !active_i) begin
      going_q        <= 1'b0;
      taken_q        <= 1'b0;
      last_end_q     <= '0;
      kept_q         <= 1'b0;
      kept_end_q     <= '0;
      dropped_q      <= 1'b0;
      record_valid_q <= 1'b0;
    end else begin
      going_q        <= 1'b1;
      taken_q        <= taken_q || taken_now;
      last_end_q     <= taken_now ? last_end_now : last_end_q;
      kept_q         <= kept_q || kept_now;
      kept_end_q     <= kept_now ? kept_end_now : kept_end_q;
      dropped_q      <= dropped_q || ((dropped & target) != '0);
      record_valid_q <= record_valid_i;
    end
    done_q       <= rst_ni && done_o && !flush_all_i;
    info_q       <= info_i;
    record_q     <= record_i;
    pair_taken_q <= pair_taken_i;
  end

  // --------------------------------------------------------------------------
  // Input rules
  // --------------------------------------------------------------------------

  logic target_last;
  logic named_last;
  logic target_ordered;
  logic target_in_record;

  always_comb begin
    target_last      = 1'b1;
    named_last       = 1'b1;
    target_ordered   = 1'b1;
    target_in_record = 1'b1;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      for (int later = slot + 1; later < DeliverWidth; later++) begin
        if (named[slot] && in_valid_i[later] && !named[later]) begin
          named_last = 1'b0;
        end
        if (target[slot] && in_valid_i[later] && !target[later]) begin
          target_last = 1'b0;
        end
        if (target[slot] && target[later] && (inst_end[later] < inst_end[slot])) begin
          target_ordered = 1'b0;
        end
      end
      if (going && taken_q && target[slot] && (inst_end[slot] < last_end_q)) begin
        target_ordered = 1'b0;
      end
      if (record_valid_i && record_i.hit && target[slot] &&
          (inst_end[slot] > record_i.end_parcel)) begin
        target_in_record = 1'b0;
      end
    end
  end

  `FLU_REQUIRE(InContiguous_M, ((in_valid_i + DeliverWidth'(1)) & in_valid_i) == '0)
  // The path choice drops uop-cache uops only after both paths ended. A
  // group holds one source, and the uop cache delivers the trim entry after
  // the target, so the named uops end the group.
  `FLU_REQUIRE(DropOffTarget_M, !(drop_i || drop_all_i) || !active_i)
  `FLU_REQUIRE(DropLast_M, flush_all_i || named_last)
  // Both paths run, so the merge holds legacy uops and the uop cache
  // delivers the target and at most the entry before it. In the cycle of
  // the restart's whole flush the tracker may still show a group of the
  // path before it, which the flush drops.
  `FLU_REQUIRE(TargetLast_M, flush_all_i || target_last)
  `FLU_REQUIRE(TargetInParcelOrder_M, flush_all_i || target_ordered)
  `FLU_REQUIRE(TargetInRecord_M, flush_all_i || target_in_record)
  // The path choice leaves the mode of both paths one cycle after a report,
  // unless a restart in the cycle of the report starts both paths again
  `FLU_REQUIRE(ActiveEndsAfterDone_M, !done_q || !active_i || flush_all_i)
  `FLU_REQUIRE(TargetInfoStable_M, !going || !info_q.final_end || (info_i == info_q))
  `FLU_REQUIRE(TargetRecordStable_M,
               !going || !record_valid_q || (record_valid_i && (record_i == record_q)))
  // The path choice sets the flag at the target's allocation, before the
  // uop cache delivers any uop of the target
  `FLU_REQUIRE(PairTakenStable_M, !going || !taken_q || (pair_taken_i == pair_taken_q))

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic out_same;
  logic fail_none_kept;
  logic after_drop_none_kept;
  logic split_order;
  logic shorten_order;

  always_comb begin
    out_same             = 1'b1;
    fail_none_kept       = !kept_q;
    after_drop_none_kept = 1'b1;
    split_order          = !kept_q || (kept_end_q < split_parcel_o);
    shorten_order        = !kept_q || (kept_end_q <= info_i.end_parcel);
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (out_valid_o[slot] && (out_o[slot] != in_i[slot])) begin
        out_same = 1'b0;
      end
      if (kept[slot] && target[slot]) begin
        fail_none_kept       = 1'b0;
        after_drop_none_kept = 1'b0;
        if (inst_end[slot] >= split_parcel_o) begin
          split_order = 1'b0;
        end
        if (inst_end[slot] > info_i.end_parcel) begin
          shorten_order = 1'b0;
        end
      end
      if (dropped[slot]) begin
        if (inst_end[slot] < split_parcel_o) begin
          split_order = 1'b0;
        end
        if (inst_end[slot] <= info_i.end_parcel) begin
          shorten_order = 1'b0;
        end
      end
    end
  end

  // The output is the input's first slots, unchanged. The queue takes
  // nothing in a whole-flush cycle.
  `FLU_PROVE(TrimOutSame_P, out_same)
  `FLU_PROVE(TrimOutPrefix_P, flush_all_i || (((out_valid_o & ~in_valid_i) == '0) &&
             (((out_valid_o + DeliverWidth'(1)) & out_valid_o) == '0)))

  // A group leaves exactly when it is taken, so no uop leaves twice
  `FLU_PROVE(TrimTransfer_P, flush_all_i ||
             (((out_valid_o != '0) && out_ready_i) == (in_fire && (out_valid_o != '0))))

  // Only uops of the target are dropped, with a reported cut and outcome,
  // and after both paths ended exactly the uop-cache uops that a drop names,
  // with a cut
  `FLU_PROVE(TrimDropTarget_P, ((dropped & ~target & ~named) == '0) &&
             ((dropped == '0) || (cut_o && (done_o || (named != '0)))))
  `FLU_PROVE(TrimDropNamed_P, !in_fire || ((named & ~dropped) == '0))

  // A failed target was dropped whole, so the legacy path delivers it once
  `FLU_PROVE(TrimFailWhole_P, !(done_o && !pass_o) || fail_none_kept)

  // No uop of the target leaves after one of its uops was dropped
  `FLU_PROVE(TrimKeptBeforeDrop_P, !(going && dropped_q) || after_drop_none_kept)

  // A split keeps the uops before its parcel and drops the rest, which the
  // legacy path delivers from that parcel
  `FLU_PROVE(TrimSplitOrder_P, !(done_o && split_o) || split_order)

  // A shortened pass keeps the uops up to the final end and drops only
  // uops past it
  `FLU_PROVE(TrimShortenOrder_P, !(done_o && pass_o && !split_o) || shorten_order)

  `FLU_REACH(SplitAfterKept_R, done_o && split_o && kept_q)
  `FLU_REACH(CutAfterKept_R, done_o && pass_o && !split_o && cut_o && kept_q)
  `FLU_REACH(FailWhole_R, done_o && !pass_o && ((dropped & target) != '0))

endmodule
