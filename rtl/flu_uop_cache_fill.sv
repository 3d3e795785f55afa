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
    input  logic                          fill_valid_i,
    input  uc_fill_t                      fill_i,
    input  logic                          bcast_valid_i,
    input  ic_ref_t                       bcast_i,
    input  logic                          clear_all_i,
    output logic                          victim_valid_o,
    output uc_set_t                       victim_set_o,
    output uc_window_id_t                 window_o,
    output logic                          commit_pending_o,
    output logic                          commit_valid_o,
    output uc_commit_t                    commit_o,
    output uc_row_t       [UcMaxWays-1:0] commit_rows_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_COLLECT,
    FILL_COMMIT
  } fill_state_e;

  fill_state_e                   state_q;
  fill_state_e                   state_d;
  ftq_ptr_t                      ftq_q;
  uc_total_t                     total_q;
  uc_total_t                     total_d;
  uop_t                          uops_q          [UcWindowUops];
  uc_commit_t                    entry_q;
  uc_commit_t                    entry_d;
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
  parcel_mask_t                  cf_bits;
  parcel_mask_t                  jump_bits;
  parcel_mask_t                  iend_bits;
  logic         [UcTotalWidth:0] total_sum;

  assign take_first = fill_valid_i && fill_i.first;
  assign take_next  = fill_valid_i && !fill_i.first && (state_q == FILL_COLLECT) &&
      (fill_i.ftq == ftq_q);

  // Window references of the chunk: its own on a first chunk, else latched
  assign own_ic = fill_i.first ? fill_i.ic : entry_q.win.ic;
  assign carried = fill_i.first ? fill_i.carried : entry_q.win.carried;
  assign carried_ic = fill_i.first ? fill_i.carried_ic : entry_q.win.carried_ic;
  assign base = fill_i.first ? '0 : total_q;
  assign total_sum = {1'b0, base} + (UcTotalWidth + 1)'(fill_i.count);

  always_comb begin
    chunk_bad = fill_i.fault || !fill_enable_i ||
        (total_sum > (UcTotalWidth + 1)'(UcWindowUops)) ||
        (fill_i.first && !fill_i.ic_valid);
    chunk_vec = 1'b0;
    cf_bits = '0;
    jump_bits = '0;
    iend_bits = '0;
    for (int slot = 0; slot < UcUopsPerWay; slot++) begin
      if (uc_count_t'(slot) < fill_i.count) begin
        if (fill_i.rom[slot] || fill_i.vec_returned[slot] ||
            (fill_i.uops[slot].cls == CLS_FAULT) || uc_is_vsetvl(fill_i.uops[slot])) begin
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
    end else if ((state_q == FILL_COLLECT) && fill_valid_i && !load) begin
      state_d = FILL_IDLE;
    end

    if (take_first) begin
      entry_d                 = '0;
      entry_d.set             = fill_i.window[UcSetWidth-1:0];
      entry_d.win.addr        = fill_i.window[WindowAddrWidth-1:UcSetWidth];
      entry_d.win.start       = fill_i.start;
      entry_d.win.ctx         = fill_i.ctx;
      entry_d.win.global_page = fill_i.global_page;
      entry_d.win.entry_vtype = fill_i.entry_vstate.vtype;
      entry_d.win.ic          = fill_i.ic;
      entry_d.win.carried     = fill_i.carried;
      entry_d.win.carried_ic  = fill_i.carried_ic;
      total_d                 = '0;
    end

    if (load) begin
      bad                   = chunk_bad;
      total_d               = uc_total_t'(total_sum);
      entry_d.win.vec       = entry_d.win.vec || chunk_vec;
      entry_d.win.cf_mask   = entry_d.win.cf_mask | cf_bits;
      entry_d.win.jump_mask = entry_d.win.jump_mask | jump_bits;
      entry_d.win.iend_mask = entry_d.win.iend_mask | iend_bits;
      state_d               = FILL_COLLECT;
      if (fill_i.last) begin
        entry_d.win.end_parcel = fill_i.end_parcel;
        entry_d.win.carry_out = fill_i.carry_out;
        entry_d.win.exit_vtype = entry_d.win.vec ? fill_i.exit_vstate.vtype : entry_d.win.entry_vtype;
        entry_d.win.last_part = (total_d == '0) ? '0 : uc_part_t'((total_d - uc_total_t'(1)) >> 3);
        if (entry_d.win.vec && (fill_i.exit_vstate.unknown || entry_unknown)) begin
          bad = 1'b1;
        end
        state_d = FILL_COMMIT;
      end
    end

    // A broadcast of the entry's lines, fence.i or sfence.vma drops it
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
          uops_q[index] <= fill_i.uops[slot];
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

  // Identity of the entry that the next commit would write
  always_comb begin
    if (take_first) begin
      window_o.set         = fill_i.window[UcSetWidth-1:0];
      window_o.addr        = fill_i.window[WindowAddrWidth-1:UcSetWidth];
      window_o.start       = fill_i.start;
      window_o.ctx         = fill_i.ctx;
      window_o.global_page = fill_i.global_page;
    end else begin
      window_o.set         = entry_q.set;
      window_o.addr        = entry_q.win.addr;
      window_o.start       = entry_q.win.start;
      window_o.ctx         = entry_q.win.ctx;
      window_o.global_page = entry_q.win.global_page;
    end
  end

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------

  assign commit_pending_o = (state_q == FILL_COMMIT);

  always_comb begin
    commit_valid_o = (state_q == FILL_COMMIT) && !clear_all_i &&
        !(bcast_valid_i && ((entry_q.win.ic == bcast_i) ||
                            (entry_q.win.carried && (entry_q.win.carried_ic == bcast_i))));
    commit_o = entry_q;
    for (int part = 0; part < UcMaxWays; part++) begin
      commit_o.count[part] = '0;
      commit_o.ends[part]  = '0;
      commit_rows_o[part]  = '0;
      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        if (int'(total_q) > part * UcUopsPerWay + slot) begin
          commit_o.count[part] = uc_count_t'(slot + 1);
          commit_o.ends[part][slot] = uc_inst_end(uops_q[part*UcUopsPerWay+slot]);
          commit_rows_o[part][slot*UcSlotBits+:UcSlotBits] =
              UcSlotBits'(uops_q[part*UcUopsPerWay+slot]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(FillValidKnown_A, fill_valid_i)
  `FLU_ASSERT(FillCountInRange_A, fill_valid_i |-> (fill_i.count <= uc_count_t'(UcUopsPerWay)))
  `FLU_ASSERT(CommitWithinLimit_A, commit_valid_o |-> (total_q <= uc_total_t'(UcWindowUops)))
  `FLU_ASSERT(CommitOneCycle_A, (state_q == FILL_COMMIT) |=> (state_q != FILL_COMMIT) || $past
                                (load && fill_i.last))

endmodule
