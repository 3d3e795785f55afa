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
  input  logic                         fetch_resp_fire_i,
  input  fetch_resp_t                  fetch_resp_i,
  input  logic                         carry_out_valid_i,
  input  ftq_ptr_t                     carry_out_ftq_i,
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
  input  vstate_t                      vstate_i,

  // --------------------------------------------------------------------------
  // Entry read and fill port
  // --------------------------------------------------------------------------
  output ftq_ptr_t                     info_ptr_o,
  input  ftq_info_t                    info_i,
  output logic                         fill_valid_o,
  output uc_fill_t                     fill_o
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Per-entry window references
  // --------------------------------------------------------------------------

  // The I-cache (set, way) of each entry's window is kept from its fetch
  // response and marked when a broadcast names it, so that a window read
  // before an eviction never commits (P10). A window that used the next
  // line for a straddling first instruction is not kept.
  ic_ref_t   ic_q [FtqDepth];
  ftq_mask_t ic_ok_q;
  ftq_mask_t ic_ok_d;
  ftq_mask_t carry_q;
  ftq_mask_t carry_d;

  always_comb begin
    ic_ok_d = ic_ok_q;
    carry_d = carry_q;
    for (int entry = 0; entry < FtqDepth; entry++) begin
      if (ic_evict_valid_i && (ic_q[entry] == ic_evict_i)) begin
        ic_ok_d[entry] = 1'b0;
      end
    end
    if (ic_flush_all_i || fence_i_i || sfence_valid_i) begin
      ic_ok_d = '0;
    end
    if (fetch_resp_fire_i) begin
      ic_ok_d[fetch_resp_i.ftq.idx] = (fetch_resp_i.fault == FF_NONE) && !fetch_resp_i.next_valid &&
          !(ic_evict_valid_i && (fetch_resp_i.ic == ic_evict_i)) &&
          !(ic_flush_all_i || fence_i_i || sfence_valid_i);
      carry_d[fetch_resp_i.ftq.idx] = 1'b0;
    end
    if (carry_out_valid_i) begin
      carry_d[carry_out_ftq_i.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ic_ok_q <= '0;
      carry_q <= '0;
    end else begin
      ic_ok_q <= ic_ok_d;
      carry_q <= carry_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_resp_fire_i) begin
      ic_q[fetch_resp_i.ftq.idx] <= fetch_resp_i.ic;
    end
  end

  // --------------------------------------------------------------------------
  // Group register
  // --------------------------------------------------------------------------

  logic    [DeliverWidth-1:0] group_valid_q;
  uq_uop_t                    group_q       [DeliverWidth];
  vstate_t                    group_vstate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
    end else begin
      group_valid_q <= (take_i && !flush_all_i) ? valid_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      group_q        <= uops_i;
      group_vstate_q <= vstate_i;
    end
  end

  // --------------------------------------------------------------------------
  // Chunk of the oldest entry in the group
  // --------------------------------------------------------------------------

  // One chunk per cycle holds the uops of the entry in slot 0. An entry that
  // starts later in a group has lost its first chunk and is not filled.
  ftq_ptr_t                entry_ftq;
  logic [DeliverWidth-1:0] in_chunk;
  logic                    chunk_any;
  logic                    chunk_last;
  logic                    starts;
  logic                    continues;
  logic                    skip;
  uc_count_t               count;
  vstate_t                 exit_vstate;

  logic     collecting_q;
  ftq_ptr_t collecting_ftq_q;
  logic     previous_valid_q;
  ftq_ptr_t previous_ftq_q;

  assign entry_ftq  = group_q[0].ftq;
  assign info_ptr_o = entry_ftq;

  always_comb begin
    logic    run;
    parcel_t last_parcel;
    run         = 1'b1;
    last_parcel = '0;
    count       = '0;
    chunk_last  = 1'b0;
    exit_vstate = group_vstate_q;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      run            = run && group_valid_q[slot] && (group_q[slot].ftq == entry_ftq);
      in_chunk[slot] = run;
      if (run) begin
        count       = count + 1'b1;
        last_parcel = uc_inst_end(group_q[slot].uop);
        chunk_last  = group_q[slot].uop.last && (last_parcel == info_i.end_parcel);
        exit_vstate = group_q[slot].vstate;
      end
    end
  end

  assign chunk_any = group_valid_q[0];
  assign starts    = chunk_any && (!previous_valid_q || (previous_ftq_q != entry_ftq));
  assign continues = chunk_any && !starts && collecting_q && (collecting_ftq_q == entry_ftq);

  // Entries never cached: a fusion-suppress refetch, a carried-in start or
  // a carry-out, and a window without a kept I-cache way
  assign skip = !ic_ok_q[entry_ftq.idx] || carry_q[entry_ftq.idx] || (info_i.start < 0) ||
      (group_q[0].uop.offset < 0) || (suppress_valid_i && (suppress_ftq_i == entry_ftq));

  always_comb begin
    fill_o              = '0;
    fill_o.ftq          = entry_ftq;
    fill_o.first        = starts;
    fill_o.last         = chunk_last;
    fill_o.count        = count;
    for (int slot = 0; slot < UcUopsPerWay; slot++) begin
      fill_o.uops[slot] = group_q[slot].uop;
      fill_o.rom[slot]  = in_chunk[slot] && group_q[slot].from_rom;
    end
    fill_o.vec_returned = '0;
    fill_o.fault        = skip;
    fill_o.window       = info_i.window;
    fill_o.start        = info_i.start;
    fill_o.ctx          = uc_ctx_of(context_i);
    fill_o.global_page  = 1'b0;
    fill_o.ic_valid     = ic_ok_q[entry_ftq.idx];
    fill_o.ic           = ic_q[entry_ftq.idx];
    fill_o.carried      = 1'b0;
    fill_o.carried_ic   = '0;
    fill_o.entry_vstate = group_vstate_q;
    fill_o.end_parcel   = info_i.end_parcel;
    fill_o.carry_out    = 1'b0;
    fill_o.exit_vstate  = exit_vstate;
  end

  assign fill_valid_o = starts || continues;

  // Fields the fill does not read
  logic unused_fields;

  assign unused_fields = ^{fetch_resp_i, carry_out_ftq_i.wrap, info_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collecting_q     <= 1'b0;
      collecting_ftq_q <= '0;
      previous_valid_q <= 1'b0;
      previous_ftq_q   <= '0;
    end else if (flush_all_i) begin
      collecting_q     <= 1'b0;
      previous_valid_q <= 1'b0;
    end else if (chunk_any) begin
      collecting_q     <= (starts || continues) && !chunk_last && (in_chunk == group_valid_q);
      collecting_ftq_q <= entry_ftq;
      previous_valid_q <= 1'b1;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        if (group_valid_q[slot]) begin
          previous_ftq_q <= group_q[slot].ftq;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(ChunkContiguous_A, ((in_chunk + DeliverWidth'(1)) & in_chunk) == '0)
  `FLU_ASSERT(GroupContiguous_A, ((group_valid_q + DeliverWidth'(1)) & group_valid_q) == '0)
  `FLU_ASSERT(FillOneEntry_A, fill_valid_o |-> (count != '0))
  `FLU_COVER(FillStart_C, fill_valid_o && starts)
  `FLU_COVER(FillSkipped_C, fill_valid_o && skip)

endmodule
