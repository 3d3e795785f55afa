// ============================================================================
// flu_uc_trim.sv
// Cycle-4 trim of a restart target delivered by the uop cache
// ============================================================================

module flu_uc_trim
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         flush_all_i,

  // --------------------------------------------------------------------------
  // Stack tracker
  // --------------------------------------------------------------------------
  input  logic [DeliverWidth-1:0]      in_valid_i,
  input  uq_uop_t                      in_i                [DeliverWidth],
  output logic                         in_ready_o,
  input  sp_delta_t                    start_delta_i,
  input  vstate_t                      start_vstate_i,

  // --------------------------------------------------------------------------
  // Uop queue
  // --------------------------------------------------------------------------
  output logic [DeliverWidth-1:0]      out_valid_o,
  output uq_uop_t                      out_o               [DeliverWidth],
  input  logic                         out_ready_i,

  // --------------------------------------------------------------------------
  // Restart target
  // --------------------------------------------------------------------------
  input  logic                         active_i,
  input  ftq_ptr_t                     ftq_i,
  input  logic                         pair_taken_i,
  input  ftq_info_t                    info_i,
  input  logic                         record_valid_i,
  input  uc_record_t                   record_i,
  input  logic                         inval_i,
  input  logic                         drop_i,
  input  logic                         drop_all_i,

  // --------------------------------------------------------------------------
  // Outcome
  // --------------------------------------------------------------------------
  output logic                         cut_o,
  output logic                         carry_clear_o,
  output sp_delta_t                    cut_delta_o,
  output vstate_t                      cut_vstate_o,
  output logic                         done_o,
  output logic                         pass_o,
  output logic                         split_o,
  output parcel_t                      split_parcel_o
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // End check
  // --------------------------------------------------------------------------

  // A line invalidation or an I-cache broadcast after the request cycle may
  // name the target's line after the unit checked its tags. The legacy fetch
  // of the target reads its tags again in that window, so the target fails
  // here and the legacy path delivers it. Once a group of the target has
  // left, its uops were read before the invalidation and the outcome stays,
  // because the legacy path would otherwise deliver them a second time.
  logic stale_q;
  logic started_q;
  logic invalidated;
  logic fire;
  logic any_belongs;

  assign invalidated = !started_q && (stale_q || inval_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q   <= 1'b0;
      started_q <= 1'b0;
    end else begin
      stale_q   <= active_i && (stale_q || inval_i);
      started_q <= active_i && !flush_all_i && (started_q || (fire && any_belongs));
    end
  end

  // The final end must lie on an instruction end at or below the cached end,
  // a taken end must be a control transfer, and no direct jump may end
  // before it, the same rules as a lookup with a final end. The cached end
  // of a carry-out holds the open first half, which ends no uop.
  parcel_t      final_end;
  parcel_mask_t upto;
  parcel_mask_t at_end;
  parcel_mask_t jumps;
  parcel_mask_t first_jump;
  parcel_mask_t prior_ends;
  parcel_t      jump_cut;
  parcel_t      cut_end;
  logic         open_end;
  logic         record_bad;
  logic         end_bad;
  logic         jump_split;
  logic         split;

  assign final_end = info_i.end_parcel;
  assign open_end  = record_i.carry_out && (final_end == record_i.end_parcel);

  always_comb begin
    for (int parcel = 0; parcel < Parcels; parcel++) begin
      upto[parcel]   = (parcel_t'(parcel) <= final_end);
      at_end[parcel] = (parcel_t'(parcel) == final_end);
    end
    jumps      = record_i.jump_mask & upto & ~(info_i.taken ? at_end : '0);
    first_jump = jumps & ~(jumps - 1'b1);
    prior_ends = record_i.iend_mask & (first_jump - 1'b1);
    jump_cut   = '0;
    for (int parcel = 0; parcel < Parcels; parcel++) begin
      if (prior_ends[parcel]) begin
        jump_cut = parcel_t'(parcel);
      end
    end

    // The entry after a target in the last parcel that ends taken is the
    // branch target, and the record describes the carried-in window
    record_bad = invalidated || !record_valid_i || !record_i.hit || pair_taken_i;
    end_bad = record_bad || (final_end > record_i.end_parcel) ||
        (((record_i.iend_mask & at_end) == '0) && !open_end) ||
        (info_i.taken && ((record_i.cf_mask & at_end) == '0)) || (jumps != '0);

    // A direct jump that the prediction passes keeps the cached uops before
    // it, and the legacy path fetches from the jump so that decode redirects.
    // Without one, a final end past the cached end keeps the cached uops, and
    // the legacy path delivers the rest of the entry from the next parcel.
    jump_split = (jumps != '0) && (prior_ends != '0);
    split = !record_bad && (jump_split ||
        ((jumps == '0) && !record_i.carry_out && (final_end > record_i.end_parcel)));
    cut_end = jump_split ? jump_cut : final_end;
  end

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  logic [DeliverWidth-1:0] belongs;
  logic [DeliverWidth-1:0] dropped;
  logic [DeliverWidth-1:0] beyond;
  logic [DeliverWidth-1:0] ends_window;
  logic [DeliverWidth-1:0] keep;
  logic                    wait_final;
  logic                    over;
  logic                    complete;

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      parcel_t last_parcel;
      last_parcel       = uc_inst_end(in_i[slot].uop);
      belongs[slot]     = active_i && in_valid_i[slot] && in_i[slot].from_uop_cache &&
          (in_i[slot].ftq == ftq_i);
      dropped[slot]     = in_valid_i[slot] && in_i[slot].from_uop_cache &&
          (drop_all_i || (drop_i && (in_i[slot].ftq == ftq_i)));
      beyond[slot]      = dropped[slot] ||
          (belongs[slot] && ((end_bad && !split) || (last_parcel > cut_end)));
      ends_window[slot] = belongs[slot] && in_i[slot].uop.last &&
          ((last_parcel == record_i.end_parcel) ||
           (record_i.carry_out && (last_parcel == (record_i.end_parcel - 1'b1))));
      keep[slot]        = in_valid_i[slot] && !beyond[slot];
    end
  end

  assign any_belongs = |belongs;
  assign wait_final  = any_belongs && !info_i.final_end;
  assign over        = |beyond;
  assign complete    = over || (|ends_window);

  assign in_ready_o  = !wait_final && (out_ready_i || (keep == '0));
  assign fire        = (in_valid_i != '0) && in_ready_o && !flush_all_i;

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      out_o[slot] = in_i[slot];
    end
    out_valid_o = wait_final ? '0 : keep;
  end

  // The tracker continues from the delta and vtype after the last kept uop,
  // or from those before the group when none is kept
  always_comb begin
    cut_delta_o  = start_delta_i;
    cut_vstate_o = start_vstate_i;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (keep[slot]) begin
        cut_delta_o  = in_i[slot].sp_delta;
        cut_vstate_o = in_i[slot].vstate;
      end
    end
  end

  // Both paths can end without an outcome, after a decode redirect or a cut
  // of the entry, and the uops that the uop cache delivered are then dropped
  // like those past a cut
  assign cut_o  = fire && ((any_belongs && over) || (|dropped));
  assign done_o = fire && any_belongs && complete;

  // A final end below a cached carry-out lies on an instruction end, so the
  // target leaves no open first half even when no uop is dropped. The clear
  // is registered to keep it off the outcome paths. It still comes in time,
  // because the next entry is requested only after the outcome and reaches
  // the merge three cycles after it at the earliest.
  logic carry_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_clear_q <= 1'b0;
    end else begin
      carry_clear_q <= done_o && record_i.carry_out && !open_end;
    end
  end

  assign carry_clear_o  = carry_clear_q;
  assign pass_o         = !end_bad || split;
  assign split_o        = end_bad && split;
  assign split_parcel_o = jump_split ? jump_cut + 1'b1 : record_i.end_parcel + 1'b1;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(KeepContiguous_A, ((out_valid_o + DeliverWidth'(1)) & out_valid_o) == '0)
  // A held group may only vanish when an invalidation fails its target or
  // its uops are dropped
  `FLU_ASSERT(OutputHeld_A,
              ((out_valid_o != '0) && !out_ready_i && !flush_all_i) |=>
              ((out_valid_o != '0) || invalidated || drop_i || drop_all_i))
  `FLU_ASSERT(NoFailAfterStart_A, (done_o && !pass_o) |-> !started_q)
  `FLU_ASSERT(CutOnlyTarget_A, cut_o |-> (active_i || drop_i || drop_all_i))
  `FLU_COVER(Shortened_C, cut_o && !end_bad)
  `FLU_COVER(TargetFailed_C, done_o && end_bad && !split)
  `FLU_COVER(TargetSplit_C, done_o && split_o)
  `FLU_COVER(WaitFinal_C, wait_final)
  `FLU_COVER(Dropped_C, fire && (|dropped))

  // Fields the trim does not read
  logic unused_inputs;

  assign unused_inputs = ^{info_i, record_i};

endmodule
