// ============================================================================
// flu_uc_merge.sv
// Merge of both delivery paths ahead of the stack tracker
// ============================================================================

module flu_uc_merge
  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // --------------------------------------------------------------------------
  // Path state
  // --------------------------------------------------------------------------
  input  path_mode_e                   mode_i,
  input  logic                         uc_source_i,
  input  ftq_ptr_t                     uc_base_i,
  input  ftq_ptr_t                     legacy_base_i,
  input  logic                         flush_all_i,
  input  logic                         legacy_flush_i,
  input  logic                         seq_hold_i,
  input  logic                         restore_valid_i,
  input  vstate_t                      restore_vstate_i,
  input  logic                         carry_in_i,
  input  logic                         return_valid_i,
  input  vset_tag_t                    return_tag_i,
  input  vtype_t                       return_vtype_i,

  // --------------------------------------------------------------------------
  // Legacy path
  // --------------------------------------------------------------------------
  input  logic [DeliverWidth-1:0]      seq_valid_i,
  input  uq_uop_t                      seq_i               [DeliverWidth],
  output logic                         seq_ready_o,

  // --------------------------------------------------------------------------
  // Uop cache
  // --------------------------------------------------------------------------
  input  logic                         dlv_valid_i,
  input  uc_beat_t                     dlv_i,
  output logic                         dlv_ready_o,

  // --------------------------------------------------------------------------
  // Stack tracker
  // --------------------------------------------------------------------------
  output logic [DeliverWidth-1:0]      out_valid_o,
  output uq_uop_t                      out_o               [DeliverWidth],
  input  logic                         out_ready_i,
  output sp_delta_t                    out_rel_o           [DeliverWidth],
  output logic [DeliverWidth-1:0]      out_abs_o,
  output logic [DeliverWidth-1:0]      out_reset_o,
  output uc_beat_entry_t               out_entry_o         [DeliverWidth],
  output logic [DeliverWidth-1:0]      out_end_o,
  output sp_delta_t                    out_net_o           [UcBeatEntries],
  output logic [UcBeatEntries-1:0]     out_net_abs_o,

  // --------------------------------------------------------------------------
  // Trim stage
  // --------------------------------------------------------------------------
  input  logic                         trim_cut_i,
  input  logic                         trim_carry_clear_i,
  input  vstate_t                      trim_vstate_i,
  input  ftq_ptr_t                     trim_ftq_i,
  output logic                         record_valid_o,
  output uc_record_t                   record_o,

  // --------------------------------------------------------------------------
  // Path choice
  // --------------------------------------------------------------------------
  output vstate_t                      vstate_o,
  output logic                         carry_o,
  output logic                         pass_valid_o,
  output ftq_ptr_t                     pass_next_o,
  output logic                         fail_valid_o,
  output ftq_ptr_t                     fail_ftq_o,
  output logic                         fail_carried_o,
  output logic                         legacy_last_valid_o,
  output ftq_ptr_t                     legacy_last_ftq_o,
  output parcel_t                      legacy_last_end_o,

  // --------------------------------------------------------------------------
  // Fill former
  // --------------------------------------------------------------------------
  output logic                         fill_take_o,
  output vstate_t                      fill_vstate_o,

  // --------------------------------------------------------------------------
  // Sequencer tag life
  // --------------------------------------------------------------------------
  output logic                         tag_use_valid_o,
  output vset_tag_t                    tag_use_tag_o,
  output ftq_ptr_t                     tag_use_ftq_o
);

`include "flu_assert.svh"

  localparam offset_t     CarriedStart = '1;
  localparam int unsigned VsetTags     = 1 << VsetTagWidth;

  // The sequencer leaves reset with a known vtype and vill set
  localparam vstate_t ResetVstate = '{unknown: 1'b0, tag: '0, vtype: '{vill: 1'b1, default: '0}};

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  vstate_t  vstate_q;
  vstate_t  vstate_d;
  logic     carry_q;
  logic     carry_d;
  logic     cont_q;
  logic     cont_d;
  vstate_t  cont_vstate_q;
  vstate_t  cont_vstate_d;

  // --------------------------------------------------------------------------
  // Legacy groups
  // --------------------------------------------------------------------------

  logic seq_any;

  assign seq_any = |seq_valid_i;

  // --------------------------------------------------------------------------
  // Uop-cache beats
  // --------------------------------------------------------------------------

  vstate_t                    after        [DeliverWidth];
  vstate_t                    entry_vstate [UcBeatEntries];
  logic    [UcBeatEntries-1:0] record_fail;
  logic    [UcBeatEntries-1:0] record_pass;
  logic    [DeliverWidth-1:0] beat_keep;
  logic                       beat_failed;
  uc_beat_entry_t             fail_entry;
  logic                       fail_carried;
  logic    [UcBeatEntryWidth:0] pass_count;

  // vtype after each slot, from the setters in the beat
  always_comb begin
    vstate_t running;
    running = vstate_q;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (dlv_i.valid[slot] && uc_sets_vtype(dlv_i.uops[slot])) begin
        running.unknown = 1'b0;
        running.vtype   = uc_vtype_of(dlv_i.uops[slot]);
      end
      after[slot] = running;
    end
  end

  // vtype at the start of each entry of the beat. Only a vector window
  // changes the vtype, and one that passes its check leaves the exit vtype of
  // its record, so the checks wait for the records and not for the uops.
  always_comb begin
    entry_vstate[0] = cont_q ? cont_vstate_q : vstate_q;
    for (int entry = 1; entry < UcBeatEntries; entry++) begin
      entry_vstate[entry] = entry_vstate[entry-1];
      if (dlv_i.records[entry-1].vec) begin
        entry_vstate[entry].unknown = 1'b0;
        entry_vstate[entry].vtype   = dlv_i.records[entry-1].exit_vtype;
      end
    end
  end

  // A restart target in parcel 15 is requested without a final end, and the
  // trim stage checks only the window after it. The target fails here when
  // its record ends with a direct jump, so that the legacy path delivers the
  // jump and decode redirects. A target ended taken goes there anyway.
  logic [UcBeatEntries-1:0] pair_jump;

  always_comb begin
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      pair_jump[entry] = (mode_i == PATH_BOTH) &&
          (dlv_i.records[entry].ftq != trim_ftq_i) &&
          dlv_i.records[entry].jump_mask[Parcels-1];
    end
  end

  // Delivery check of each entry in the beat: the tag check, and in the beat
  // where the entry starts, the tracked vtype of a vector window and the
  // carry state left by the entry before it. Every beat of an entry carries
  // its record, so the check is made before its first uop leaves.
  always_comb begin
    logic carry_in;
    logic earlier_fail;
    carry_in     = carry_q;
    earlier_fail = 1'b0;
    fail_entry   = '0;
    fail_carried = 1'b0;
    pass_count   = '0;
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      logic vtype_bad;
      logic start_bad;
      vtype_bad = dlv_i.records[entry].vec &&
          (entry_vstate[entry].unknown ||
           (entry_vstate[entry].vtype != dlv_i.records[entry].entry_vtype));
      start_bad = carry_in ? (dlv_i.records[entry].start != CarriedStart) :
                             (dlv_i.records[entry].start == CarriedStart);
      record_fail[entry] = dlv_i.entry_valid[entry] && !earlier_fail &&
          (!dlv_i.records[entry].hit || pair_jump[entry] ||
           (((entry != 0) || !cont_q) && (vtype_bad || start_bad)));
      record_pass[entry] = dlv_i.record_valid[entry] && !earlier_fail && !record_fail[entry];
      if (record_fail[entry]) begin
        fail_entry   = uc_beat_entry_t'(entry);
        fail_carried = carry_in;
      end
      if (record_pass[entry]) begin
        pass_count = pass_count + 1'b1;
      end
      earlier_fail = earlier_fail || record_fail[entry];
      carry_in     = dlv_i.records[entry].carry_out;
    end
  end

  assign beat_failed = |record_fail;

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      beat_keep[slot] = dlv_i.valid[slot] && (!beat_failed || (dlv_i.entry[slot] < fail_entry));
    end
  end

  // --------------------------------------------------------------------------
  // Source select
  // --------------------------------------------------------------------------

  logic     uc_source;
  logic     beat_fire;
  logic     seq_fire;
  ftq_ptr_t entry_ftq [UcBeatEntries];

  assign uc_source = uc_source_i;

  // FTQ pointers of the beat entries, ahead of the slot select
  always_comb begin
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      entry_ftq[entry] = ftq_inc(uc_base_i, (FtqIdxWidth + 1)'(entry));
    end
  end

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      out_o[slot]                = '0;
      out_o[slot].uop            = dlv_i.uops[slot];
      out_o[slot].ftq            = (dlv_i.entry[slot] == '0) ? entry_ftq[0] :
                                   (dlv_i.entry[slot] == uc_beat_entry_t'(1)) ? entry_ftq[1] :
                                                                                entry_ftq[2];
      out_o[slot].vstate         = after[slot];
      out_o[slot].from_uop_cache = 1'b1;
      if (!uc_source) begin
        out_o[slot] = seq_i[slot];
      end
    end
    if (uc_source) begin
      out_valid_o = dlv_valid_i ? beat_keep : '0;
    end else begin
      out_valid_o = (legacy_flush_i || seq_hold_i) ? '0 : seq_valid_i;
    end
  end

  // Relative stack deltas of the beat, which the tracker reads for a
  // uop-cache group only. They bypass the source select and the checks.
  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      out_rel_o[slot]   = dlv_i.sp_rel[slot];
      out_entry_o[slot] = dlv_i.entry[slot];
    end
    for (int entry = 0; entry < UcBeatEntries; entry++) begin
      out_net_o[entry]     = dlv_i.records[entry].sp_net;
      out_net_abs_o[entry] = dlv_i.records[entry].sp_net_abs;
    end
  end

  assign out_abs_o   = dlv_i.sp_abs;
  assign out_reset_o = dlv_i.sp_reset;
  assign out_end_o   = dlv_i.entry_end;

  // A beat without a kept uop needs no room in the tracker. Uop-cache beats
  // are dropped on the legacy path, and legacy uops are dropped on the uop
  // cache path and held while both paths run.
  assign dlv_ready_o = !uc_source || out_ready_i || (beat_keep == '0);
  assign seq_ready_o = uc_source ? (mode_i == PATH_UC) : (out_ready_i && !seq_hold_i);

  assign beat_fire = uc_source && dlv_valid_i && dlv_ready_o && !flush_all_i;
  // A legacy flush drops the group at the sequencer output in its own
  // cycle, because both paths can end after the target's legacy uops reached
  // it. The group waits for a cycle while the trim stage drops uop-cache
  // uops, whose cut also clears the tracker.
  assign seq_fire  = !uc_source && seq_any && out_ready_i && !flush_all_i && !legacy_flush_i &&
                     !seq_hold_i;

  // --------------------------------------------------------------------------
  // Kept returns
  // --------------------------------------------------------------------------

  // The returns are kept here as in the sequencer, so that a restored unknown
  // state resolves at once. A legacy vsetvl clears the return of its tag as
  // it leaves the sequencer, which is before any uop that carries its tag
  // reaches the back end, so no restore can name the tag in between.
  logic   [VsetTags-1:0] kept_valid_q;
  logic   [VsetTags-1:0] kept_valid_d;
  vtype_t                kept_q      [VsetTags];

  always_comb begin
    kept_valid_d = kept_valid_q;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (seq_valid_i[slot] && seq_ready_o && !flush_all_i && uc_is_vsetvl(seq_i[slot].uop)) begin
        kept_valid_d[seq_i[slot].vstate.tag] = 1'b0;
      end
    end
    if (return_valid_i) begin
      kept_valid_d[return_tag_i] = 1'b1;
    end
  end

  // Read only under a set valid bit
  always_ff @(posedge clk_i) begin
    if (return_valid_i) begin
      kept_q[return_tag_i] <= return_vtype_i;
    end
  end

  // --------------------------------------------------------------------------
  // Tracked vtype and carry
  // --------------------------------------------------------------------------

  uc_beat_entry_t youngest;

  function automatic vstate_t resolve(vstate_t state, logic return_valid, vset_tag_t return_tag,
                                      vtype_t return_vtype);
    vstate_t resolved;
    resolved = state;
    if (return_valid && state.unknown && (state.tag == return_tag)) begin
      resolved.unknown = 1'b0;
      resolved.vtype   = return_vtype;
    end
    return resolved;
  endfunction

  // A restored or cut state whose return is kept
  function automatic vstate_t resolve_kept(vstate_t state, logic [VsetTags-1:0] kept_valid,
                                           vtype_t kept[VsetTags]);
    vstate_t resolved;
    resolved = state;
    if (state.unknown && kept_valid[state.tag]) begin
      resolved.unknown = 1'b0;
      resolved.vtype   = kept[state.tag];
    end
    return resolved;
  endfunction

  always_comb begin
    youngest      = '0;
    vstate_d      = vstate_q;
    carry_d       = carry_q;
    cont_d        = cont_q;
    cont_vstate_d = cont_vstate_q;

    if (beat_fire) begin
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (beat_keep[slot]) begin
          vstate_d = after[slot];
        end
      end
      for (int entry = 0; entry < UcBeatEntries; entry++) begin
        if (record_pass[entry]) begin
          carry_d = dlv_i.records[entry].carry_out;
        end
      end

      // The youngest entry of the beat continues when it has no record. The
      // entry is matched against each index, because the select has a code
      // past the last entry.
      cont_d = 1'b0;
      if (!beat_failed) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (dlv_i.valid[slot]) begin
            youngest = dlv_i.entry[slot];
          end
        end
        for (int entry = 0; entry < UcBeatEntries; entry++) begin
          if ((dlv_i.valid != '0) && (youngest == uc_beat_entry_t'(entry))) begin
            cont_d        = !dlv_i.record_valid[entry];
            cont_vstate_d = entry_vstate[entry];
          end
        end
      end
    end

    // A restart target whose final end came to lie before the open first
    // half of its record leaves no carry-out
    if (trim_carry_clear_i) begin
      carry_d = 1'b0;
    end

    // A switch into the uop cache after a legacy entry with an open first
    // half hands its carry over, so the next entry passes its start check
    if (carry_in_i) begin
      carry_d = 1'b1;
    end

    if (seq_fire) begin
      carry_d = 1'b0;
      cont_d  = 1'b0;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (seq_valid_i[slot]) begin
          vstate_d = seq_i[slot].vstate;
        end
      end
    end

    // A return resolves the tracked state as in the sequencer. It is applied
    // to each source ahead of the select, and the trim cut selects last,
    // because its vtype comes from the end check of the trim stage.
    if (restore_valid_i) begin
      vstate_d = resolve_kept(restore_vstate_i, kept_valid_q, kept_q);
    end
    vstate_d = resolve(vstate_d, return_valid_i, return_tag_i, return_vtype_i);
    if (trim_cut_i) begin
      carry_d = 1'b0;
      cont_d  = 1'b0;
      if (!restore_valid_i) begin
        vstate_d = resolve(resolve_kept(trim_vstate_i, kept_valid_q, kept_q), return_valid_i,
                           return_tag_i, return_vtype_i);
      end
    end
    if (flush_all_i) begin
      carry_d = 1'b0;
      cont_d  = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Tag use of a uop-cache beat
  // --------------------------------------------------------------------------

  // A kept uop that carries an unknown vtype makes its FTQ entry part of the
  // tag's life in the sequencer. The unknown uops are a prefix of the beat,
  // so the youngest of them names the entry to wait for.
  logic      tag_use_d;
  ftq_ptr_t  tag_use_ftq_d;
  logic      tag_use_q;
  vset_tag_t tag_use_tag_q;
  ftq_ptr_t  tag_use_ftq_q;

  always_comb begin
    tag_use_d     = 1'b0;
    tag_use_ftq_d = entry_ftq[0];
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (beat_keep[slot] && after[slot].unknown) begin
        tag_use_d     = beat_fire;
        tag_use_ftq_d = out_o[slot].ftq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_use_q     <= 1'b0;
      tag_use_tag_q <= '0;
      tag_use_ftq_q <= '0;
    end else begin
      tag_use_q <= tag_use_d;
      if (tag_use_d) begin
        tag_use_tag_q <= vstate_q.tag;
        tag_use_ftq_q <= tag_use_ftq_d;
      end
    end
  end

  assign tag_use_valid_o = tag_use_q;
  assign tag_use_tag_o   = tag_use_tag_q;
  assign tag_use_ftq_o   = tag_use_ftq_q;

  // --------------------------------------------------------------------------
  // Newest legacy uop, for the switch to the uop cache
  // --------------------------------------------------------------------------

  // A fault uop never completes a switch, because no uop may follow it
  // before the back end redirects. The switch then waits for the restart.

  logic     legacy_last_q;
  ftq_ptr_t legacy_ftq_q;
  parcel_t  legacy_end_q;

  // --------------------------------------------------------------------------
  // Record of the restart target, for the trim stage
  // --------------------------------------------------------------------------

  logic       record_valid_q;
  uc_record_t record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vstate_q       <= ResetVstate;
      kept_valid_q   <= '0;
      carry_q        <= 1'b0;
      cont_q         <= 1'b0;
      cont_vstate_q  <= '0;
      legacy_last_q  <= 1'b0;
      legacy_ftq_q   <= '0;
      legacy_end_q   <= '0;
      record_valid_q <= 1'b0;
      record_q       <= '0;
    end else begin
      vstate_q      <= vstate_d;
      kept_valid_q  <= kept_valid_d;
      carry_q       <= carry_d;
      cont_q        <= cont_d;
      cont_vstate_q <= cont_vstate_d;
      if (flush_all_i || legacy_flush_i) begin
        legacy_last_q <= 1'b0;
      end else if (seq_fire) begin
        for (int slot = 0; slot < DeliverWidth; slot++) begin
          if (seq_valid_i[slot]) begin
            legacy_last_q <= seq_i[slot].uop.last && (seq_i[slot].uop.cls != CLS_FAULT);
            legacy_ftq_q  <= seq_i[slot].ftq;
            legacy_end_q  <= uc_inst_end(seq_i[slot].uop);
          end
        end
      end
      if (flush_all_i || (mode_i != PATH_BOTH)) begin
        record_valid_q <= 1'b0;
      end else if (beat_fire) begin
        for (int entry = 0; entry < UcBeatEntries; entry++) begin
          if (dlv_i.entry_valid[entry] && (dlv_i.records[entry].ftq == trim_ftq_i)) begin
            record_valid_q <= 1'b1;
            record_q       <= dlv_i.records[entry];
          end
        end
      end
    end
  end

  assign vstate_o            = vstate_q;
  assign carry_o             = carry_q;
  assign pass_valid_o        = beat_fire && (pass_count != '0);
  assign pass_next_o         = ftq_inc(uc_base_i, (FtqIdxWidth + 1)'(pass_count));
  assign fail_valid_o        = beat_fire && beat_failed;
  assign fail_ftq_o          = ftq_inc(uc_base_i, (FtqIdxWidth + 1)'(fail_entry));
  assign fail_carried_o      = fail_carried;
  assign legacy_last_valid_o = legacy_last_q;
  assign legacy_last_ftq_o   = legacy_ftq_q;
  assign legacy_last_end_o   = legacy_end_q;
  assign record_valid_o      = record_valid_q;
  assign record_o            = record_q;
  assign fill_take_o         = seq_fire;
  assign fill_vstate_o       = vstate_q;

  // Beat and record fields the merge does not read
  logic unused_fields;

  assign unused_fields = ^{dlv_i, legacy_base_i};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(OutContiguous_A, ((out_valid_o + DeliverWidth'(1)) & out_valid_o) == '0)
  `FLU_ASSERT(OneSourceFires_A, !(beat_fire && seq_fire))
  `FLU_ASSERT(RecordsInOrder_A,
              (beat_fire && dlv_i.record_valid[0]) |-> (dlv_i.records[0].ftq == uc_base_i))
  `FLU_ASSERT(RecordWithEntry_A, dlv_valid_i |-> ((dlv_i.record_valid & ~dlv_i.entry_valid) == '0))
  `FLU_ASSERT(RecordContiguous_A,
              dlv_valid_i |-> (((dlv_i.record_valid + UcBeatEntries'(1)) & dlv_i.record_valid) == '0))
  `FLU_ASSERT(OneFailure_A, $onehot0(record_fail))
  for (genvar slot = 0; slot < DeliverWidth; slot++) begin : g_entry_check
    `FLU_ASSERT(EntryInBeat_A,
                (dlv_valid_i && dlv_i.valid[slot]) |-> (dlv_i.entry[slot] < uc_beat_entry_t'(UcBeatEntries)))
  end
  `FLU_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)
  `FLU_COVER(BeatFailed_C, beat_fire && beat_failed)
  `FLU_COVER(SplitEntryChecked_C,
             beat_fire && (dlv_i.entry_valid != dlv_i.record_valid) && !beat_failed)
  `FLU_COVER(ThreeRecords_C, beat_fire && (pass_count == 3))
  `FLU_COVER(LegacyDropped_C, (mode_i == PATH_UC) && seq_any)

endmodule
