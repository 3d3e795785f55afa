// ============================================================================
// flu_uop_cache_fill.sv
// Uop cache fill buffer of one FTQ entry
// ============================================================================

module flu_uop_cache_fill
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          fill_enable_i,
    input  uc_fuse_off_t                  fuse_off_i,
    input  logic                          fill_valid_i,
    input  uc_fill_t                      fill_i,
    input  logic                          bcast_valid_i,
    input  ic_ref_t                       bcast_i,
    input  logic                          clear_all_i,
    output logic                          victim_valid_o,
    output uc_set_t                       victim_set_o,
    output uc_window_id_t                 window_o,
    output logic                          compare_valid_o,
    input  logic                          compare_grant_i,
    output logic                          commit_pending_o,
    output logic                          commit_valid_o,
    output uc_commit_t                    commit_o,
    output uc_row_t       [UcMaxWays-1:0] commit_rows_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  // A complete entry waits in FILL_COMPARE until its compare reads the tag
  // bank of its set, and writes in FILL_COMMIT in the next cycle.
  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_COLLECT,
    FILL_COMPARE,
    FILL_COMMIT
  } fill_state_e;

  // Entry being collected, with the window description of its data rows
  typedef struct packed {
    uc_set_t      set;
    uc_tag_t      tag;
    parcel_mask_t cf_mask;
    parcel_mask_t jump_mask;
    parcel_mask_t iend_mask;
    vtype_t       exit_vtype;
    sp_delta_t    sp_net;
    logic         sp_net_abs;
    ic_ref_t      ic;
    ic_ref_t      carried_ic;
  } fill_entry_t;

  fill_state_e                   state_q;
  fill_state_e                   state_d;
  ftq_ptr_t                      ftq_q;
  uc_total_t                     total_q;
  uc_total_t                     total_d;
  uop_t                          uops_q          [UcWindowUops];
  sp_delta_t                     sp_rel_q        [UcWindowUops];
  logic         [UcWindowUops-1:0] sp_abs_q;
  logic         [UcWindowUops-1:0] sp_reset_q;
  fill_entry_t                   entry_q;
  fill_entry_t                   entry_d;
  logic                          entry_unknown_q;
  uc_total_t                     base;

  // --------------------------------------------------------------------------
  // Chunk checks
  // --------------------------------------------------------------------------

  logic                          take_first;
  logic                          take_next;
  logic                          chunk_bad;
  logic                          chunk_vec;
  ic_ref_t                       own_ic;
  logic                          carried;
  ic_ref_t                       carried_ic;
  logic                          refs_hit;
  logic                          refs_implied;
  parcel_mask_t                  cf_bits;
  parcel_mask_t                  jump_bits;
  parcel_mask_t                  iend_bits;
  logic         [UcTotalWidth:0] total_sum;

  // A first chunk that arrives while a complete entry waits for its compare
  // is not cached, so one commit at most is in flight.
  assign take_first = fill_valid_i && fill_i.first && (state_q != FILL_COMPARE);
  assign take_next  = fill_valid_i && !fill_i.first && (state_q == FILL_COLLECT) &&
      (fill_i.ftq == ftq_q);

  // Window references of the chunk: its own on a first chunk, else latched
  assign own_ic = take_first ? fill_i.ic : entry_q.ic;
  assign carried = take_first ? fill_i.carried : entry_q.tag.carried;
  assign carried_ic = take_first ? fill_i.carried_ic : entry_q.carried_ic;
  assign base = take_first ? '0 : total_q;
  assign total_sum = {1'b0, base} + (UcTotalWidth + 1)'(fill_i.count);

  // The tags keep only the ways of the references, so a window whose line
  // sits in another set than its address gives is not cached
  assign refs_implied = (fill_i.ic.set == uc_line_set(fill_i.window)) &&
      (!fill_i.carried || (fill_i.carried_ic.set == uc_carried_set(fill_i.window)));

  always_comb begin
    chunk_bad = fill_i.fault || fill_i.sp_wide || !fill_enable_i ||
        (total_sum > (UcTotalWidth + 1)'(UcFillUops)) ||
        (fill_i.first && (!fill_i.ic_valid || !refs_implied));
    chunk_vec = 1'b0;
    cf_bits = '0;
    jump_bits = '0;
    iend_bits = '0;
    for (int slot = 0; slot < UcUopsPerWay; slot++) begin
      if (uc_count_t'(slot) < fill_i.count) begin
        if (fill_i.rom[slot] || fill_i.vec_returned[slot] ||
            (fill_i.uops[slot].cls == CLS_FAULT) || uc_is_vsetvl(fill_i.uops[slot]) ||
            uc_fuse_off(fill_i.uops[slot], fuse_off_i)) begin
          chunk_bad = 1'b1;
        end
        if (uc_is_vec(fill_i.uops[slot])) begin
          chunk_vec = 1'b1;
        end
        iend_bits[uc_inst_end(fill_i.uops[slot])] = 1'b1;
        if (fill_i.uops[slot].cf != CF_NONE) begin
          cf_bits[uc_inst_end(fill_i.uops[slot])] = 1'b1;
        end
        if (uc_is_jump(fill_i.uops[slot])) begin
          jump_bits[uc_inst_end(fill_i.uops[slot])] = 1'b1;
        end
      end
    end
    refs_hit = bcast_valid_i && ((own_ic == bcast_i) || (carried && (carried_ic == bcast_i)));
  end

  // --------------------------------------------------------------------------
  // Collection
  // --------------------------------------------------------------------------

  logic bad;
  logic load;
  logic entry_unknown;

  assign load = take_first || take_next;

  always_comb begin
    state_d       = state_q;
    total_d       = total_q;
    entry_d       = entry_q;
    bad           = 1'b0;
    entry_unknown = take_first ? fill_i.entry_vstate.unknown : entry_unknown_q;

    // A commit reads the buffer in its own cycle, so a new entry may start
    // loading in that cycle.
    if (state_q == FILL_COMMIT) begin
      state_d = FILL_IDLE;
    end else if ((state_q == FILL_COMPARE) && compare_grant_i) begin
      state_d = FILL_COMMIT;
    end else if ((state_q == FILL_COLLECT) && fill_valid_i && !load) begin
      state_d = FILL_IDLE;
    end

    if (take_first) begin
      entry_d                     = '0;
      entry_d.set                 = fill_i.window[UcSetWidth-1:0];
      entry_d.tag.addr            = fill_i.window[WindowAddrWidth-1:UcSetWidth];
      entry_d.tag.start           = fill_i.start;
      entry_d.tag.ctx             = fill_i.ctx;
      entry_d.tag.global_page     = fill_i.global_page;
      entry_d.tag.entry_vtype     = fill_i.entry_vstate.vtype;
      entry_d.tag.ic_way          = fill_i.ic.way;
      entry_d.tag.carried         = fill_i.carried;
      entry_d.tag.carried_way     = fill_i.carried_ic.way;
      entry_d.ic                  = fill_i.ic;
      entry_d.carried_ic          = fill_i.carried_ic;
      total_d                     = '0;
    end

    if (load) begin
      bad               = chunk_bad;
      total_d           = uc_total_t'(total_sum);
      entry_d.tag.vec   = entry_d.tag.vec || chunk_vec;
      entry_d.cf_mask   = entry_d.cf_mask | cf_bits;
      entry_d.jump_mask = entry_d.jump_mask | jump_bits;
      entry_d.iend_mask = entry_d.iend_mask | iend_bits;
      state_d           = FILL_COLLECT;
      if (fill_i.last) begin
        entry_d.tag.end_parcel = fill_i.end_parcel;
        entry_d.tag.carry_out = fill_i.carry_out;
        entry_d.sp_net = fill_i.sp_net;
        entry_d.sp_net_abs = fill_i.sp_net_abs;
        entry_d.exit_vtype = entry_d.tag.vec ? fill_i.exit_vstate.vtype : entry_d.tag.entry_vtype;
        entry_d.tag.last_part = (total_d == '0) ? '0 : uc_part_t'((total_d - uc_total_t'(1)) >> 3);
        if (entry_d.tag.vec && (fill_i.exit_vstate.unknown || entry_unknown)) begin
          bad = 1'b1;
        end
        state_d = compare_grant_i ? FILL_COMMIT : FILL_COMPARE;
      end
    end

    // A broadcast of the entry's lines, fence.i or sfence.vma drops it, also
    // while it waits for its compare
    if (refs_hit || clear_all_i) begin
      bad = 1'b1;
    end
    if (bad) begin
      state_d = FILL_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FILL_IDLE;
      total_q <= '0;
    end else begin
      state_q <= state_d;
      total_q <= total_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      entry_q <= entry_d;
      ftq_q   <= fill_i.ftq;
    end
    if (take_first) begin
      entry_unknown_q <= fill_i.entry_vstate.unknown;
    end
    for (int index = 0; index < UcWindowUops; index++) begin
      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        if (load && (uc_count_t'(slot) < fill_i.count) && (index == int'(base) + slot)) begin
          uops_q[index]     <= fill_i.uops[slot];
          sp_rel_q[index]   <= fill_i.sp_rel[slot];
          sp_abs_q[index]   <= fill_i.sp_abs[slot];
          sp_reset_q[index] <= fill_i.sp_reset[slot];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Victim request
  // --------------------------------------------------------------------------

  // The first chunk names the set, so the victims are picked in its cycle
  // and the commit finds them registered.
  assign victim_valid_o = take_first;
  assign victim_set_o   = fill_i.window[UcSetWidth-1:0];

  // Window of the entry that the next commit would write. The end fields
  // are those of the last chunk in its cycle, which the commit compare
  // registers.
  // Only the window fields of the shown entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  fill_entry_t shown;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    shown = load ? entry_d : entry_q;
    window_o.set         = shown.set;
    window_o.addr        = shown.tag.addr;
    window_o.start       = shown.tag.start;
    window_o.ctx         = shown.tag.ctx;
    window_o.global_page = shown.tag.global_page;
    window_o.vec         = shown.tag.vec;
    window_o.entry_vtype = shown.tag.entry_vtype;
    window_o.end_parcel  = shown.tag.end_parcel;
    window_o.carry_out   = shown.tag.carry_out;
  end

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------

  // The compare is asked for from the cycle of the last chunk. A chunk
  // that turns out bad only wastes the read.
  assign compare_valid_o  = (load && fill_i.last) || (state_q == FILL_COMPARE);
  assign commit_pending_o = (state_q == FILL_COMMIT);

  always_comb begin
    uc_desc_t desc;

    commit_valid_o = (state_q == FILL_COMMIT) && !clear_all_i &&
        !(bcast_valid_i && ((entry_q.ic == bcast_i) ||
                            (entry_q.tag.carried && (entry_q.carried_ic == bcast_i))));
    commit_o.set = entry_q.set;
    commit_o.tag = entry_q.tag;
    desc.cf_mask    = entry_q.cf_mask;
    desc.jump_mask  = entry_q.jump_mask;
    desc.iend_mask  = entry_q.iend_mask;
    desc.exit_vtype = entry_q.exit_vtype;
    desc.sp_net     = entry_q.sp_net;
    desc.sp_net_abs = entry_q.sp_net_abs;
    for (int part = 0; part < UcMaxWays; part++) begin
      commit_o.count[part] = '0;
      commit_rows_o[part]  = '0;
      desc.sp_rel          = '0;
      desc.sp_abs          = '0;
      desc.sp_reset        = '0;
      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        if (int'(total_q) > part * UcUopsPerWay + slot) begin
          desc.sp_rel[slot]   = sp_rel_q[part*UcUopsPerWay+slot];
          desc.sp_abs[slot]   = sp_abs_q[part*UcUopsPerWay+slot];
          desc.sp_reset[slot] = sp_reset_q[part*UcUopsPerWay+slot];
        end
      end
      commit_rows_o[part][UcDescLsb+:$bits(uc_desc_t)] = desc;
      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        if (int'(total_q) > part * UcUopsPerWay + slot) begin
          commit_o.count[part] = uc_count_t'(slot + 1);
          commit_rows_o[part][slot*UcSlotBits+:UcUopBits] = uops_q[part*UcUopsPerWay+slot];
          commit_rows_o[part][slot*UcSlotBits+UcUopBits+:ParcelWidth] =
              uc_inst_end(uops_q[part*UcUopsPerWay+slot]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(FillValidKnown_A, fill_valid_i)
  `FLU_ASSERT(RefsImplied_A, (take_first && fill_i.ic_valid) |-> refs_implied)
  `FLU_ASSERT(FillCountInRange_A, fill_valid_i |-> (fill_i.count <= uc_count_t'(UcUopsPerWay)))
  `FLU_ASSERT(CommitWithinLimit_A, commit_valid_o |-> (total_q <= uc_total_t'(UcFillUops)))
  `FLU_ASSERT(
      EmptyEntryPlain_A,
      commit_valid_o && (total_q == '0) |-> (entry_q.cf_mask == '0) && (entry_q.jump_mask == '0) && (entry_q.iend_mask == '0) && (entry_q.sp_net == '0) && !entry_q.sp_net_abs && (entry_q.exit_vtype == entry_q.tag.entry_vtype))
  `FLU_ASSERT(CommitOneCycle_A, (state_q == FILL_COMMIT) |=> (state_q != FILL_COMMIT) || $past
                                (load && fill_i.last))

endmodule
