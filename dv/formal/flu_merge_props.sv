// ============================================================================
// flu_merge_props.sv
// Merge source select, order and failure report timing
// ============================================================================

module flu_merge_props
  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input path_mode_e               mode_i,
    input logic                     uc_source_i,
    input logic                     carry_in_i,
    input ftq_ptr_t                 uc_base_i,
    input logic                     flush_all_i,
    input logic                     legacy_flush_i,
    input logic                     seq_hold_i,
    input logic    [DeliverWidth-1:0] seq_valid_i,
    input uq_uop_t                  seq_i       [DeliverWidth],
    input logic                     seq_ready_o,
    input logic                     dlv_valid_i,
    input uc_beat_t                 dlv_i,
    input logic    [DeliverWidth-1:0] out_valid_o,
    input uq_uop_t                  out_o       [DeliverWidth],
    input logic                     out_ready_i,
    input logic                     fail_valid_o
);

  `include "flu_formal.svh"

  // --------------------------------------------------------------------------
  // Path choice
  // --------------------------------------------------------------------------

  // The path choice registers the source select beside its mode, and hands
  // a carry over only in the first cycle on the uop-cache path after a switch
  // in from the legacy path
  logic mode_legacy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_legacy_q <= 1'b1;
    end else begin
      mode_legacy_q <= (mode_i == PATH_LEGACY);
    end
  end

  `FLU_REQUIRE(UcSourceMatchesMode_M, uc_source_i == (mode_i != PATH_LEGACY))
  `FLU_REQUIRE(CarryInAtSwitch_M, !carry_in_i || ((mode_i == PATH_UC) && mode_legacy_q))

  // A failure reported in the flush cycle of a restart would hand an entry
  // to the legacy path while fetch may still hold the restart request
  `FLU_PROVE(FailOutsideFlush_P, fail_valid_o -> !flush_all_i)

  // --------------------------------------------------------------------------
  // Order
  // --------------------------------------------------------------------------

  // The uop cache sends a beat with contiguous slots whose entries do not go
  // back and name one of the beat's entries
  logic beat_in_order;

  always_comb begin
    beat_in_order = ((dlv_i.valid + DeliverWidth'(1)) & dlv_i.valid) == '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (dlv_i.valid[slot] && (int'(dlv_i.entry[slot]) >= UcBeatEntries)) begin
        beat_in_order = 1'b0;
      end
      if ((slot > 0) && dlv_i.valid[slot] &&
          (dlv_i.entry[slot] < dlv_i.entry[(slot > 0) ? slot - 1 : 0])) begin
        beat_in_order = 1'b0;
      end
    end
  end

  `FLU_REQUIRE(BeatInOrder_M, !dlv_valid_i || beat_in_order)

  // On the legacy path the sequencer group passes whole and unchanged. While
  // both paths run, legacy uops are held. On the uop-cache path a beat
  // leaves as a prefix of its slots, each uop unchanged and named by the
  // entry it belongs to.
  logic legacy_pass;
  logic beat_pass;

  always_comb begin
    legacy_pass = (out_valid_o == seq_valid_i) && (seq_ready_o == out_ready_i);
    beat_pass   = ((out_valid_o + DeliverWidth'(1)) & out_valid_o) == '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (out_o[slot] != seq_i[slot]) begin
        legacy_pass = 1'b0;
      end
      if (out_valid_o[slot] && !(dlv_valid_i && dlv_i.valid[slot] &&
                                 (out_o[slot].uop == dlv_i.uops[slot]) &&
                                 out_o[slot].from_uop_cache &&
                                 (out_o[slot].ftq == ftq_inc(
                                     uc_base_i, (FtqIdxWidth + 1)'(dlv_i.entry[slot])
                                 )))) begin
        beat_pass = 1'b0;
      end
    end
  end

  `FLU_PROVE(MergeLegacyPass_P,
             ((mode_i == PATH_LEGACY) && !legacy_flush_i && !seq_hold_i) -> legacy_pass)
  // The group at the sequencer output leaves in no legacy-flush or hold
  // cycle, and waits in a hold cycle
  `FLU_PROVE(MergeLegacyStopped_P,
             ((mode_i == PATH_LEGACY) && (legacy_flush_i || seq_hold_i)) -> (out_valid_o == '0))
  `FLU_PROVE(MergeLegacyWaits_P, ((mode_i == PATH_LEGACY) && seq_hold_i) -> !seq_ready_o)
  `FLU_PROVE(MergeLegacyHeld_P, (mode_i == PATH_BOTH) -> !seq_ready_o)
  `FLU_PROVE(MergeBeatPass_P, (mode_i != PATH_LEGACY) -> beat_pass)

endmodule
