// ============================================================================
// flu_uc_fill_port.sv
// Uop-cache fill chunks formed from the legacy path
// ============================================================================

module flu_uc_fill_port
  import flu_pkg::*;
  import flu_ftq_pkg::*;
  import flu_uop_cache_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  context_t                     context_i,
  input  logic                         flush_all_i,

  // --------------------------------------------------------------------------
  // Windows in flight
  // --------------------------------------------------------------------------
  input  logic [PredWindows-1:0]       alloc_valid_i,
  input  ftq_ptr_t                     alloc_ftq_i,
  input  logic                         fetch_resp_fire_i,
  input  fetch_resp_t                  fetch_resp_i,
  input  logic                         carry_out_valid_i,
  input  ftq_ptr_t                     carry_out_ftq_i,
  input  ftq_mask_t                    hint_hit_i,
  input  logic                         suppress_valid_i,
  input  ftq_ptr_t                     suppress_ftq_i,

  // --------------------------------------------------------------------------
  // Inclusion
  // --------------------------------------------------------------------------
  input  logic                         ic_evict_valid_i,
  input  ic_ref_t                      ic_evict_i,
  input  logic                         ic_flush_all_i,
  input  logic                         fence_i_i,
  input  logic                         sfence_valid_i,

  // --------------------------------------------------------------------------
  // Legacy uops at the merge
  // --------------------------------------------------------------------------
  input  logic                         take_i,
  input  logic [DeliverWidth-1:0]      valid_i,
  input  uq_uop_t                      uops_i              [DeliverWidth],
  input  logic [DeliverWidth-1:0]      sp_i,
  input  vstate_t                      vstate_i,

  // --------------------------------------------------------------------------
  // Entry read and fill port
  // --------------------------------------------------------------------------
  output ftq_ptr_t                     info_ptr_o          [2],
  input  ftq_info_t                    info_i              [2],
  output logic                         fill_valid_o,
  output uc_fill_t                     fill_o
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Per-entry window references
  // --------------------------------------------------------------------------

  // The I-cache (set, way) of each entry's window is kept from its fetch
  // response and marked when a broadcast names it, so that a window read
  // before an eviction never commits (P10). The aligner's carry-out report
  // and a fetch from the last parcel are kept for the carried entries.
  localparam parcel_t LastParcel = parcel_t'(Parcels - 1);

  // Slots allocated in the previous cycle. Their kept state belongs to the
  // slot's last occupant and is dropped, because the uops of a carried-in
  // entry can arrive before its own fetch response. No fetch response of a
  // new occupant comes before the cycle after its allocation, and one in
  // that cycle wins over the drop.
  ftq_mask_t alloc_mask_q;
  ftq_mask_t alloc_mask;

  always_comb begin
    alloc_mask = '0;
    for (int k = 0; k < PredWindows; k++) begin
      if (alloc_valid_i[k]) begin
        alloc_mask[ftq_inc(alloc_ftq_i, (FtqIdxWidth + 1)'(k)).idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_mask_q <= '0;
    end else begin
      alloc_mask_q <= alloc_mask;
    end
  end

  function automatic logic ref_hit(ic_ref_t ic);
    return (ic_evict_valid_i && (ic == ic_evict_i)) || ic_flush_all_i || fence_i_i || sfence_valid_i;
  endfunction

  ic_ref_t   ic_q [FtqDepth];
  ftq_mask_t ic_ok_q;
  ftq_mask_t ic_ok_d;
  ftq_mask_t carry_q;
  ftq_mask_t carry_d;
  ftq_mask_t last_start_q;
  ftq_mask_t last_start_d;

  always_comb begin
    ic_ok_d      = ic_ok_q & ~alloc_mask_q;
    carry_d      = carry_q & ~alloc_mask_q;
    last_start_d = last_start_q & ~alloc_mask_q;
    for (int entry = 0; entry < FtqDepth; entry++) begin
      if (ref_hit(ic_q[entry])) begin
        ic_ok_d[entry] = 1'b0;
      end
    end
    if (fetch_resp_fire_i) begin
      ic_ok_d[fetch_resp_i.ftq.idx]      = (fetch_resp_i.fault == FF_NONE) && !ref_hit(fetch_resp_i.ic);
      carry_d[fetch_resp_i.ftq.idx]      = 1'b0;
      last_start_d[fetch_resp_i.ftq.idx] = (fetch_resp_i.start == LastParcel);
    end
    if (carry_out_valid_i) begin
      carry_d[carry_out_ftq_i.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ic_ok_q      <= '0;
      carry_q      <= '0;
      last_start_q <= '0;
    end else begin
      ic_ok_q      <= ic_ok_d;
      carry_q      <= carry_d;
      last_start_q <= last_start_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_resp_fire_i) begin
      ic_q[fetch_resp_i.ftq.idx] <= fetch_resp_i.ic;
    end
  end

  // A redirect to the last parcel reads the first parcel of the next line
  // with the window. That read must come from the line that the next entry
  // is fetched from, and no broadcast may name it in between. Each fetch
  // response sets or clears the read of its own entry.
  ic_ref_t   next_ic_q [FtqDepth];
  ftq_mask_t next_valid_q;
  ftq_mask_t next_valid_d;
  ftq_mask_t next_ok_q;
  ftq_mask_t next_ok_d;

  always_comb begin
    next_valid_d = next_valid_q & ~alloc_mask_q;
    next_ok_d    = next_ok_q & ~alloc_mask_q;
    for (int entry = 0; entry < FtqDepth; entry++) begin
      if (ref_hit(next_ic_q[entry])) begin
        next_ok_d[entry] = 1'b0;
      end
    end
    if (fetch_resp_fire_i) begin
      next_valid_d[fetch_resp_i.ftq.idx] = fetch_resp_i.next_valid;
      next_ok_d[fetch_resp_i.ftq.idx]    = fetch_resp_i.next_valid &&
          (fetch_resp_i.next_fault == FF_NONE) && !ref_hit(fetch_resp_i.next_ic);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= '0;
      next_ok_q    <= '0;
    end else begin
      next_valid_q <= next_valid_d;
      next_ok_q    <= next_ok_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_resp_fire_i && fetch_resp_i.next_valid) begin
      next_ic_q[fetch_resp_i.ftq.idx] <= fetch_resp_i.next_ic;
    end
  end

  // --------------------------------------------------------------------------
  // Stack deltas of the group
  // --------------------------------------------------------------------------

  // Each uop is classified as the stack tracker classifies it in this group,
  // and its delta before and after it is summed from the first uop of its
  // entry in the group, or from the last reset point before it, when it is
  // absolute. The sums are formed in the take cycle from the sequencer's
  // registers and added to the entry's running delta in the next cycle.
  // They are formed modulo 2^14. Up to the first delta of an entry that
  // does not fit 12 bits, every sum lies within 14 bits, and that delta
  // marks the entry, so later values carry no meaning.
  localparam int unsigned RelWidth = SpDeltaWidth + 2;

  typedef logic signed [RelWidth-1:0] rel_t;

  logic [DeliverWidth-1:0] stack_reset;
  logic [DeliverWidth-1:0] stack_abs_in;
  logic [DeliverWidth-1:0] stack_abs_out;
  rel_t                    stack_in        [DeliverWidth];
  rel_t                    stack_in_carry  [DeliverWidth];
  rel_t                    stack_out       [DeliverWidth];
  rel_t                    stack_out_carry [DeliverWidth];

  flu_uc_fill_stack u_stack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .uops_i       (uops_i),
      .sp_i         (sp_i),
      .reset_o      (stack_reset),
      .abs_in_o     (stack_abs_in),
      .abs_out_o    (stack_abs_out),
      .in_o         (stack_in),
      .in_carry_o   (stack_in_carry),
      .out_o        (stack_out),
      .out_carry_o  (stack_out_carry)
  );

  // --------------------------------------------------------------------------
  // Group register
  // --------------------------------------------------------------------------

  logic    [DeliverWidth-1:0] group_valid_q;
  uq_uop_t                    group_q       [DeliverWidth];
  vstate_t                    group_vstate_q;
  uc_ctx_t                    group_ctx_q;
  logic    [DeliverWidth-1:0] group_reset_q;
  logic    [DeliverWidth-1:0] group_abs_in_q;
  logic    [DeliverWidth-1:0] group_abs_out_q;
  rel_t                       group_in_q    [DeliverWidth];
  rel_t                       group_in_carry_q  [DeliverWidth];
  rel_t                       group_out_q   [DeliverWidth];
  rel_t                       group_out_carry_q [DeliverWidth];

  // Entry boundaries of the group, found in the take cycle so that the
  // entry reads and the checks of the next cycle start from registers
  typedef logic [$clog2(DeliverWidth+1)-1:0] slot_count_t;

  slot_count_t take_second;
  logic        take_second_valid;
  ftq_ptr_t    take_ftq [2];
  slot_count_t group_second_q;
  logic        group_second_valid_q;
  ftq_ptr_t    group_ftq_q      [2];
  ftq_ptr_t    group_previous_q [2];

  always_comb begin
    take_second = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (valid_i[slot] && (uops_i[slot].ftq == uops_i[0].ftq) &&
          (take_second == slot_count_t'(slot))) begin
        take_second = slot_count_t'(slot + 1);
      end
    end
    take_second_valid = 1'b0;
    take_ftq[0]       = uops_i[0].ftq;
    take_ftq[1]       = uops_i[0].ftq;
    for (int slot = 1; slot < DeliverWidth; slot++) begin
      if (take_second == slot_count_t'(slot)) begin
        take_second_valid = valid_i[slot];
        take_ftq[1]       = uops_i[slot].ftq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q        <= '0;
      group_second_valid_q <= 1'b0;
    end else begin
      group_valid_q        <= (take_i && !flush_all_i) ? valid_i : '0;
      group_second_valid_q <= take_i && !flush_all_i && take_second_valid;
    end
  end

  // The chunks take the context of the take cycle, under which the group
  // was decoded. In the next cycle a flush may already bring a new one.
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      group_q         <= uops_i;
      group_vstate_q  <= vstate_i;
      group_ctx_q     <= uc_ctx_of(context_i);
      group_reset_q   <= stack_reset;
      group_abs_in_q  <= stack_abs_in;
      group_abs_out_q <= stack_abs_out;
      group_in_q        <= stack_in;
      group_in_carry_q  <= stack_in_carry;
      group_out_q       <= stack_out;
      group_out_carry_q <= stack_out_carry;
      group_second_q  <= take_second;
      for (int part = 0; part < 2; part++) begin
        group_ftq_q[part]      <= take_ftq[part];
        group_previous_q[part] <= ftq_inc(take_ftq[part], '1);
      end
    end
  end

  // Vector uops under a returned vtype. A vtype that turns known inside an
  // entry without a vsetvli or vsetivli came back from the back end. An
  // entry that starts under a returned vtype is cached, because every hit
  // compares its entry vtype with the known tracked vtype.
  logic [DeliverWidth-1:0] returned;

  always_comb begin
    logic     under_return;
    logic     prior_unknown;
    ftq_ptr_t prior_ftq;
    under_return  = 1'b0;
    prior_unknown = group_vstate_q.unknown;
    prior_ftq     = group_q[0].ftq;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (group_q[slot].ftq != prior_ftq) begin
        under_return = 1'b0;
      end
      if (uc_sets_vtype(group_q[slot].uop)) begin
        under_return = 1'b0;
      end else if (prior_unknown && !group_q[slot].vstate.unknown) begin
        under_return = 1'b1;
      end
      returned[slot] = under_return && uc_is_vec(group_q[slot].uop);
      prior_unknown  = group_q[slot].vstate.unknown;
      prior_ftq      = group_q[slot].ftq;
    end
  end

  // A relative delta is cached only when it fits the delta width
  function automatic logic fits_delta(logic [RelWidth-SpDeltaWidth:0] upper);
    return (upper == '0) || (upper == '1);
  endfunction

  // --------------------------------------------------------------------------
  // Chunks of the group
  // --------------------------------------------------------------------------

  // A group gives a chunk for the entry in slot 0 and one for the entry that
  // starts after it, which wait in a small queue because the fill port takes
  // one chunk per cycle. An entry that holds only the first half of a
  // straddling instruction has no uops, and its chunk is formed ahead of the
  // carried-in entry after it. An entry that starts third in a group, or
  // whose chunk finds the queue full, is not filled on this pass.
  localparam int unsigned Chunks     = 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);

  typedef logic [QueueWidth-1:0] queue_index_t;

  // Queue index plus a step of at most the depth, modulo the depth
  function automatic queue_index_t queue_add(queue_index_t index, int unsigned step);
    int unsigned sum;
    sum = int'(index) + step;
    return queue_index_t'((sum >= QueueDepth) ? (sum - QueueDepth) : sum);
  endfunction

  ftq_ptr_t                entry_ftq   [Chunks];
  slot_count_t             entry_first [Chunks];
  logic [Chunks-1:0]       entry_valid;
  logic [Chunks-1:0]       entry_push;
  uc_fill_t                chunk       [Chunks];
  logic [Chunks-1:0]       chunk_last;

  logic     open_q;
  ftq_ptr_t open_ftq_q;

  // Stack delta after the last uop sent of the open entry
  rel_t run_delta_q;
  logic run_abs_q;
  logic run_wide_q;
  rel_t chunk_delta [Chunks];
  logic [Chunks-1:0] chunk_abs;
  logic [Chunks-1:0] chunk_wide;
  logic     previous_valid_q;
  ftq_ptr_t previous_ftq_q;

  // Entry boundaries of the group
  always_comb begin
    entry_ftq[0]   = group_ftq_q[0];
    entry_first[0] = '0;
    entry_valid[0] = group_valid_q[0];
    entry_first[1] = group_second_q;
    entry_valid[1] = group_second_valid_q;
    entry_ftq[1]   = group_ftq_q[1];
  end

  assign info_ptr_o[0] = entry_ftq[0];
  assign info_ptr_o[1] = entry_ftq[1];

  // The entry in slot 0 starts here unless the uop before it belonged to it.
  // The second entry always starts in the group, after the first one.
  logic [Chunks-1:0] chunk_first;
  vstate_t           chunk_entry_vstate [Chunks];

  always_comb begin
    chunk_first[0]        = !previous_valid_q || (previous_ftq_q != entry_ftq[0]);
    chunk_first[1]        = 1'b1;
    chunk_entry_vstate[0] = group_vstate_q;
    chunk_entry_vstate[1] = group_vstate_q;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (group_valid_q[slot] && (slot_count_t'(slot) < entry_first[1])) begin
        chunk_entry_vstate[1] = group_q[slot].vstate;
      end
    end
  end

  // Chunk of one entry, its uops moved to slot 0, and the chunk of the
  // empty entry before it
  uc_fill_t          empty_chunk [Chunks];
  logic [Chunks-1:0] empty_valid;

  for (genvar part = 0; part < Chunks; part++) begin : g_chunk
    ftq_ptr_t previous;
    logic     carried;
    logic     carried_ok;
    logic     carry_out;

    assign previous  = group_previous_q[part];
    assign carried   = chunk_first[part] && (group_q[entry_first[part][$clog2(DeliverWidth)-1:0]].uop.offset < 0);
    assign carry_out = carry_q[entry_ftq[part].idx] && (info_i[part].end_parcel == LastParcel);

    // The carried half was read with the entry before, from its own line or
    // with a redirect from the next line
    assign carried_ok = ic_ok_q[previous.idx] && (!next_valid_q[previous.idx] ||
        (next_ok_q[previous.idx] && (next_ic_q[previous.idx] == ic_q[entry_ftq[part].idx])));

    always_comb begin
      logic    run;
      logic    skip;
      parcel_t last_parcel;
      vstate_t exit_vstate;
      rel_t    base_delta;
      logic    base_abs;
      logic    wide;
      rel_t    after_delta;
      logic    after_abs;
      rel_t    delta_before;
      delta_before     = '0;
      base_delta       = chunk_first[part] ? '0 : run_delta_q;
      base_abs         = !chunk_first[part] && run_abs_q;
      wide             = !chunk_first[part] && run_wide_q;
      after_delta      = base_delta;
      after_abs        = base_abs;
      run              = 1'b1;
      last_parcel      = '0;
      exit_vstate      = group_vstate_q;
      chunk[part]      = '0;
      chunk_last[part] = 1'b0;
      for (int slot = 0; slot < UcUopsPerWay; slot++) begin
        int unsigned source;
        source = int'(entry_first[part]) + slot;
        if (source < DeliverWidth) begin
          run = run && group_valid_q[source] && (group_q[source].ftq == entry_ftq[part]);
          if (run) begin
            chunk[part].uops[slot] = group_q[source].uop;
            chunk[part].rom[slot]  = group_q[source].from_rom;
            chunk[part].vec_returned[slot] = returned[source];
            chunk[part].count      = chunk[part].count + 1'b1;
            delta_before = (group_abs_in_q[source] ? '0 : base_delta) + group_in_q[source] +
                           group_in_carry_q[source];
            after_delta  = (group_abs_out_q[source] ? '0 : base_delta) + group_out_q[source] +
                           group_out_carry_q[source];
            after_abs    = base_abs || group_abs_out_q[source];
            chunk[part].sp_rel[slot]   = sp_delta_t'(delta_before);
            chunk[part].sp_abs[slot]   = base_abs || group_abs_in_q[source];
            chunk[part].sp_reset[slot] = group_reset_q[source];
            if (!fits_delta(delta_before[RelWidth-1:SpDeltaWidth-1]) ||
                !fits_delta(after_delta[RelWidth-1:SpDeltaWidth-1])) begin
              wide = 1'b1;
            end
            last_parcel            = uc_inst_end(group_q[source].uop);
            chunk_last[part]       = group_q[source].uop.last &&
                ((last_parcel == info_i[part].end_parcel) ||
                 (carry_out && (last_parcel == (LastParcel - 1'b1))));
            exit_vstate            = group_q[source].vstate;
          end
        end
      end

      // Entries never cached: a fusion-suppress refetch, a window without a
      // kept I-cache way and an entry whose legacy part starts after its
      // start, because the uop cache delivered the part before. An entry whose lookup hit is not filled again,
      // because its commit would replace the cached ways while the next pass
      // over the window is checked, which fails that check and repeats on
      // every pass.
      skip = !ic_ok_q[entry_ftq[part].idx] || hint_hit_i[entry_ftq[part].idx] ||
          (carried && !carried_ok) || (suppress_valid_i && (suppress_ftq_i == entry_ftq[part])) ||
          (chunk_first[part] && !carried && (chunk[part].uops[0].offset != info_i[part].start));

      chunk[part].ftq          = entry_ftq[part];
      chunk[part].first        = chunk_first[part];
      chunk[part].entry_vstate = chunk_entry_vstate[part];
      chunk[part].last         = chunk_last[part];
      chunk[part].fault        = skip;
      chunk[part].window       = info_i[part].window;
      chunk[part].start        = carried ? UcCarriedStart : info_i[part].start;
      chunk[part].ctx          = group_ctx_q;
      chunk[part].global_page  = 1'b0;
      chunk[part].ic_valid     = ic_ok_q[entry_ftq[part].idx];
      chunk[part].ic           = ic_q[entry_ftq[part].idx];
      chunk[part].carried      = carried;
      chunk[part].carried_ic   = carried ? ic_q[previous.idx] : '0;
      chunk[part].end_parcel   = info_i[part].end_parcel;
      chunk[part].carry_out    = carry_out && (last_parcel == (LastParcel - 1'b1));
      chunk[part].exit_vstate  = exit_vstate;
      chunk[part].sp_wide      = wide;
      chunk[part].sp_net       = sp_delta_t'(after_delta);
      chunk[part].sp_net_abs   = after_abs;
      chunk_delta[part]        = after_delta;
      chunk_abs[part]          = after_abs;
      chunk_wide[part]         = wide;
    end

    // The empty entry starts in the last parcel of the window before
    always_comb begin
      empty_valid[part]              = entry_valid[part] && carried && last_start_q[previous.idx] &&
          carry_q[previous.idx];
      empty_chunk[part]              = '0;
      empty_chunk[part].ftq          = previous;
      empty_chunk[part].first        = 1'b1;
      empty_chunk[part].last         = 1'b1;
      empty_chunk[part].fault        = !ic_ok_q[previous.idx] || hint_hit_i[previous.idx] ||
          (suppress_valid_i && (suppress_ftq_i == previous));
      empty_chunk[part].window       = info_i[part].window - 1'b1;
      empty_chunk[part].start        = offset_t'(LastParcel);
      empty_chunk[part].ctx          = group_ctx_q;
      empty_chunk[part].ic_valid     = ic_ok_q[previous.idx];
      empty_chunk[part].ic           = ic_q[previous.idx];
      empty_chunk[part].entry_vstate = chunk_entry_vstate[part];
      empty_chunk[part].end_parcel   = LastParcel;
      empty_chunk[part].carry_out    = 1'b1;
      empty_chunk[part].exit_vstate  = chunk_entry_vstate[part];
    end
  end

  // --------------------------------------------------------------------------
  // Chunk queue
  // --------------------------------------------------------------------------

  // The uops and the other fields of a chunk are kept in two arrays, each
  // within the flop-array size of synthesis
  typedef uop_t [UcUopsPerWay-1:0] chunk_uops_t;

  typedef struct packed {
    ftq_ptr_t                ftq;
    logic                    first;
    logic                    last;
    uc_count_t               count;
    logic [UcUopsPerWay-1:0] rom;
    logic [UcUopsPerWay-1:0] vec_returned;
    sp_delta_t [UcUopsPerWay-1:0] sp_rel;
    logic [UcUopsPerWay-1:0] sp_abs;
    logic [UcUopsPerWay-1:0] sp_reset;
    logic                    sp_wide;
    logic                    fault;
    window_addr_t            window;
    offset_t                 start;
    uc_ctx_t                 ctx;
    logic                    global_page;
    logic                    ic_valid;
    ic_ref_t                 ic;
    logic                    carried;
    ic_ref_t                 carried_ic;
    vstate_t                 entry_vstate;
    parcel_t                 end_parcel;
    logic                    carry_out;
    vstate_t                 exit_vstate;
    sp_delta_t               sp_net;
    logic                    sp_net_abs;
  } chunk_head_t;

  // The uops go to their own array
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chunk_head_t head_of(uc_fill_t fill);
    chunk_head_t head;
    head.ftq          = fill.ftq;
    head.first        = fill.first;
    head.last         = fill.last;
    head.count        = fill.count;
    head.rom          = fill.rom;
    head.vec_returned = fill.vec_returned;
    head.sp_rel       = fill.sp_rel;
    head.sp_abs       = fill.sp_abs;
    head.sp_reset     = fill.sp_reset;
    head.sp_wide      = fill.sp_wide;
    head.sp_net       = fill.sp_net;
    head.sp_net_abs   = fill.sp_net_abs;
    head.fault        = fill.fault;
    head.window       = fill.window;
    head.start        = fill.start;
    head.ctx          = fill.ctx;
    head.global_page  = fill.global_page;
    head.ic_valid     = fill.ic_valid;
    head.ic           = fill.ic;
    head.carried      = fill.carried;
    head.carried_ic   = fill.carried_ic;
    head.entry_vstate = fill.entry_vstate;
    head.end_parcel   = fill.end_parcel;
    head.carry_out    = fill.carry_out;
    head.exit_vstate  = fill.exit_vstate;
    return head;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic uc_fill_t fill_of(chunk_head_t head, chunk_uops_t uops);
    uc_fill_t fill;
    fill.ftq          = head.ftq;
    fill.first        = head.first;
    fill.last         = head.last;
    fill.count        = head.count;
    fill.uops         = uops;
    fill.rom          = head.rom;
    fill.vec_returned = head.vec_returned;
    fill.sp_rel       = head.sp_rel;
    fill.sp_abs       = head.sp_abs;
    fill.sp_reset     = head.sp_reset;
    fill.sp_wide      = head.sp_wide;
    fill.sp_net       = head.sp_net;
    fill.sp_net_abs   = head.sp_net_abs;
    fill.fault        = head.fault;
    fill.window       = head.window;
    fill.start        = head.start;
    fill.ctx          = head.ctx;
    fill.global_page  = head.global_page;
    fill.ic_valid     = head.ic_valid;
    fill.ic           = head.ic;
    fill.carried      = head.carried;
    fill.carried_ic   = head.carried_ic;
    fill.entry_vstate = head.entry_vstate;
    fill.end_parcel   = head.end_parcel;
    fill.carry_out    = head.carry_out;
    fill.exit_vstate  = head.exit_vstate;
    return fill;
  endfunction

  chunk_head_t             queue_q     [QueueDepth];
  chunk_head_t             head_q;
  chunk_head_t             head_d;
  chunk_uops_t             queue_uops_q [QueueDepth];
  logic [QueueDepth-1:0]   queue_bad_q;
  queue_index_t            read_q;
  logic [QueueWidth:0]     count_q;
  logic [QueueWidth:0]     count_d;
  logic                    pop;
  logic [QueueWidth:0]     room;
  logic                    send_empty;

  assign pop  = (count_q != '0) && !send_empty;
  assign room = (QueueWidth + 1)'(QueueDepth) - count_q + (QueueWidth + 1)'(pop);

  // A continuation goes only behind chunks of its own entry that were sent
  always_comb begin
    entry_push[0] = entry_valid[0] && (chunk_first[0] || (open_q && (open_ftq_q == entry_ftq[0])));
    entry_push[1] = entry_valid[1];
    if (room == '0) begin
      entry_push = '0;
    end else if (room == (QueueWidth + 1)'(1)) begin
      entry_push[1] = 1'b0;
    end
  end

  // Broadcasts, fence.i and sfence.vma reach the chunks that wait, because
  // the cache checks a chunk's references only in the cycle it arrives. A
  // chunk written in the cycle of a broadcast is compared with the
  // registered broadcast in the next cycle, to keep the compare off the
  // chunk select.
  logic    bcast_valid_q;
  ic_ref_t bcast_q;
  logic    clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_valid_q <= 1'b0;
      bcast_q       <= '0;
      clear_q       <= 1'b0;
    end else begin
      bcast_valid_q <= ic_evict_valid_i;
      bcast_q       <= ic_evict_i;
      clear_q       <= ic_flush_all_i || fence_i_i || sfence_valid_i;
    end
  end

  function automatic logic late_hit(ic_ref_t own_ic, logic carried, ic_ref_t carried_ic);
    return clear_q || (bcast_valid_q && ((own_ic == bcast_q) || (carried && (carried_ic == bcast_q))));
  endfunction

  function automatic logic chunk_hit(ic_ref_t own_ic, logic carried, ic_ref_t carried_ic);
    return ref_hit(own_ic) || (carried && ref_hit(carried_ic)) || late_hit(own_ic, carried, carried_ic);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= '0;
      count_q     <= '0;
      queue_bad_q <= '0;
    end else begin
      queue_index_t write;
      write = queue_add(read_q, int'(count_q));
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (chunk_hit(queue_q[entry].ic, queue_q[entry].carried, queue_q[entry].carried_ic)) begin
          queue_bad_q[entry] <= 1'b1;
        end
      end
      for (int part = 0; part < Chunks; part++) begin
        if (entry_push[part]) begin
          queue_bad_q[write] <= 1'b0;
          write = queue_add(write, 1);
        end
      end
      count_q <= count_d;
      if (pop) begin
        read_q <= queue_add(read_q, 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    queue_index_t write;
    write = queue_add(read_q, int'(count_q));
    for (int part = 0; part < Chunks; part++) begin
      if (entry_push[part]) begin
        queue_q[write]      <= head_of(chunk[part]);
        queue_uops_q[write] <= chunk[part].uops;
        write = queue_add(write, 1);
      end
    end
  end

  assign count_d = count_q - (QueueWidth + 1)'(pop) + (QueueWidth + 1)'(entry_push[0]) +
      (QueueWidth + 1)'(entry_push[1]);

  // --------------------------------------------------------------------------
  // Empty entry
  // --------------------------------------------------------------------------

  // The chunk of an entry without uops waits in its own register, taken
  // with the carried-in chunk after it, and leaves ahead of the first chunk
  // of an entry, so that it never comes between the chunks of one entry.
  // A second one that comes while one waits is not filled.
  logic     empty_take;
  logic     empty_pending_q;
  logic     empty_bad_q;
  uc_fill_t empty_q;

  assign empty_take = (entry_push[0] && empty_valid[0]) || (entry_push[1] && empty_valid[1]);
  assign send_empty = empty_pending_q && ((count_q == '0) || head_q.first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_pending_q <= 1'b0;
      empty_bad_q     <= 1'b0;
    end else begin
      if (send_empty) begin
        empty_pending_q <= 1'b0;
      end
      if (empty_pending_q && chunk_hit(empty_q.ic, 1'b0, '0)) begin
        empty_bad_q <= 1'b1;
      end
      if (empty_take && (!empty_pending_q || send_empty)) begin
        empty_pending_q <= 1'b1;
        empty_bad_q     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (empty_take && (!empty_pending_q || send_empty)) begin
      empty_q <= (entry_push[0] && empty_valid[0]) ? empty_chunk[0] : empty_chunk[1];
    end
  end

  // Copy of the queue's head entry. The fields that the uop cache's commit
  // reads first (window, set and flags) then leave from a register rather
  // than through the read pointer's select. It is loaded with the entry at
  // the next read position, or with the chunk written there in this cycle.
  always_comb begin
    queue_index_t next_read;
    queue_index_t write;
    next_read = pop ? queue_add(read_q, 1) : read_q;
    head_d    = queue_q[next_read];
    write     = queue_add(read_q, int'(count_q));
    for (int part = 0; part < Chunks; part++) begin
      if (entry_push[part]) begin
        if (write == next_read) begin
          head_d = head_of(chunk[part]);
        end
        write = queue_add(write, 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
  end

  // Output, with the registered broadcast for a chunk that leaves in the
  // cycle after it was written
  always_comb begin
    fill_valid_o = pop || send_empty;
    fill_o       = fill_of(head_q, queue_uops_q[read_q]);
    if (queue_bad_q[read_q] || late_hit(head_q.ic, head_q.carried, head_q.carried_ic)) begin
      fill_o.fault = 1'b1;
    end
    if (send_empty) begin
      fill_o = empty_q;
      if (empty_bad_q || late_hit(empty_q.ic, 1'b0, '0)) begin
        fill_o.fault = 1'b1;
      end
    end
  end

  // Entry left open by the last chunk sent, and the newest uop seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q           <= 1'b0;
      open_ftq_q       <= '0;
      previous_valid_q <= 1'b0;
      previous_ftq_q   <= '0;
      run_delta_q      <= '0;
      run_abs_q        <= 1'b0;
      run_wide_q       <= 1'b0;
    end else if (flush_all_i) begin
      open_q           <= 1'b0;
      previous_valid_q <= 1'b0;
    end else if (group_valid_q[0]) begin
      previous_valid_q <= 1'b1;
      run_delta_q      <= entry_valid[1] ? chunk_delta[1] : chunk_delta[0];
      run_abs_q        <= entry_valid[1] ? chunk_abs[1] : chunk_abs[0];
      run_wide_q       <= entry_valid[1] ? chunk_wide[1] : chunk_wide[0];
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (group_valid_q[slot]) begin
          previous_ftq_q <= group_q[slot].ftq;
        end
      end
      if (entry_valid[1]) begin
        open_q     <= entry_push[1] && !chunk_last[1] && (entry_first[1] + slot_count_t'(chunk[1].count) ==
                                                         slot_count_t'($countones(group_valid_q)));
        open_ftq_q <= entry_ftq[1];
      end else begin
        open_q     <= entry_push[0] && !chunk_last[0];
        open_ftq_q <= entry_ftq[0];
      end
    end
  end

  // Fields the fill does not read
  logic unused_fields;

  assign unused_fields = ^{fetch_resp_i, carry_out_ftq_i.wrap, info_i[0], info_i[1]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(GroupContiguous_A, ((group_valid_q + DeliverWidth'(1)) & group_valid_q) == '0)
  `FLU_ASSERT(QueueInDepth_A, count_q <= (QueueWidth + 1)'(QueueDepth))
  `FLU_ASSERT(NextOkHasRead_A, (next_ok_q & ~next_valid_q) == '0)
  `FLU_ASSERT(FillHasUops_A, fill_valid_o |-> ((fill_o.count != '0) || fill_o.carry_out))
  `FLU_ASSERT_KNOWN(FillValidKnown_A, fill_valid_o)
  `FLU_ASSERT(HeadCopy_A, (count_q != '0) |-> (head_q == queue_q[read_q]))
  `FLU_ASSERT(GroupContext_A,
              ((group_valid_q != '0) && !flush_all_i) |-> (group_ctx_q == uc_ctx_of(context_i)))
  `FLU_COVER(TwoChunks_C, entry_push == 2'b11)
  `FLU_COVER(EmptyChunk_C, send_empty)
  `FLU_COVER(EmptyDropped_C, empty_take && empty_pending_q && !send_empty)
  `FLU_COVER(CarriedChunk_C, fill_valid_o && fill_o.carried)
  `FLU_COVER(ChunkDropped_C, (entry_valid != '0) && (entry_push != entry_valid))

endmodule
