// ============================================================================
// flu_prefetch.sv
// Line prefetch from FTQ entries ahead of fetch
// ============================================================================

module flu_prefetch
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic sfence_valid_i,
    input logic flush_i,

    input  logic   prefetch_valid_i,
    input  vaddr_t prefetch_pc_i,
    output logic   prefetch_ready_o,

    // Second ITLB port
    input  logic         itlb_grant_i,
    output vaddr_t       itlb_vaddr_o,
    input  itlb_result_t itlb_result_i,

    // Second tag read port
    input  logic                      tag_grant_i,
    output ic_set_t                   tag_set_o,
    input  ic_tag_word_t              tag_word_i [IcWays],
    input  logic         [IcWays-1:0] tag_valid_i,

    // Miss buffers
    output line_addr_t lookup_line_o,
    input  logic       lookup_hit_i,
    input  logic       room_i,
    input  logic       alloc_grant_i,
    output logic       alloc_valid_o,
    output line_addr_t alloc_line_o,
    output logic       alloc_half_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Translate stage
  // --------------------------------------------------------------------------

  logic       skid_valid_q;
  vaddr_t     skid_pc_q;
  logic       take;
  logic       translate_valid_q;
  vaddr_t     translate_pc_q;
  logic       last_valid_q;
  line_addr_t last_line_q;
  logic       translate_free;
  logic       translate_done;
  logic       translate_pass;
  paddr_t     paddr;

  logic       probe_valid_q;
  paddr_t     probe_addr_q;
  logic       probe_done;
  logic       probe_free;
  logic       probe_repeat;

  assign itlb_vaddr_o = translate_pc_q;
  assign probe_free = !probe_valid_q || probe_done;
  assign translate_done = translate_valid_q && itlb_grant_i && probe_free;
  assign translate_free = !translate_valid_q || translate_done;
  assign paddr = {itlb_result_i.page, translate_pc_q[PageLsb-1:0]};

  // Only clean translations go on; a miss or fault drops the entry. A PC
  // taken before a whole flush belongs to the old context and must not be
  // translated under the new one, which may be M mode.
  assign translate_pass = translate_done && itlb_result_i.valid &&
                          (itlb_result_i.fault == FF_NONE) && !sfence_valid_i && !flush_i;

  // Ready comes from the skid register alone, so it does not wait for the
  // ITLB port, which the fetch pipeline grants late in the cycle
  assign prefetch_ready_o = rst_ni && !skid_valid_q;
  assign take = prefetch_valid_i && prefetch_ready_o && !cfg_i.prefetch_off && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q      <= 1'b0;
      skid_pc_q         <= '0;
      translate_valid_q <= 1'b0;
      translate_pc_q    <= '0;
    end else if (flush_i) begin
      skid_valid_q      <= 1'b0;
      translate_valid_q <= 1'b0;
    end else if (translate_free) begin
      skid_valid_q      <= 1'b0;
      translate_valid_q <= skid_valid_q || take;
      translate_pc_q    <= skid_valid_q ? skid_pc_q : prefetch_pc_i;
    end else if (take) begin
      skid_valid_q <= 1'b1;
      skid_pc_q    <= prefetch_pc_i;
    end
  end

  // --------------------------------------------------------------------------
  // Probe stage
  // --------------------------------------------------------------------------

  ic_tag_t              probe_tag;
  logic    [IcWays-1:0] tag_hit;
  logic                 cached;

  assign tag_set_o     = probe_addr_q[IcTagLsb-1:IcSetLsb];
  assign probe_tag     = probe_addr_q[PaWidth-1:IcTagLsb];
  assign lookup_line_o = probe_addr_q[PaWidth-1:LineLsb];

  for (genvar w = 0; w < IcWays; w++) begin : g_way
    assign tag_hit[w] = tag_valid_i[w] && (tag_word_i[w].tag == probe_tag);
  end

  assign cached = |tag_hit;
  assign probe_repeat = last_valid_q && (last_line_q == lookup_line_o);
  assign alloc_valid_o = probe_valid_q && tag_grant_i && !probe_repeat && !cached &&
                         !lookup_hit_i && room_i && alloc_grant_i && !sfence_valid_i && !flush_i;
  assign alloc_line_o = lookup_line_o;
  assign alloc_half_o = probe_addr_q[WindowLsb];

  // A probe waits only for the tag port. It is dropped with no buffer to
  // spare, on the line probed last, or when a demand miss takes the slot.
  assign probe_done = probe_valid_q && (probe_repeat || tag_grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_valid_q <= 1'b0;
      probe_addr_q  <= '0;
      last_valid_q  <= 1'b0;
      last_line_q   <= '0;
    end else begin
      if (sfence_valid_i || flush_i) begin
        probe_valid_q <= 1'b0;
      end else if (translate_pass) begin
        probe_valid_q <= 1'b1;
      end else if (probe_done) begin
        probe_valid_q <= 1'b0;
      end
      if (translate_done) begin
        probe_addr_q <= paddr;
      end
      if (probe_done && !probe_repeat) begin
        last_valid_q <= 1'b1;
        last_line_q  <= lookup_line_o;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{cfg_i.l0_btb_off, cfg_i.tage_off, cfg_i.ind_off, cfg_i.ras_off,
                      cfg_i.uop_cache_off, cfg_i.loop_buffer_off, cfg_i.fusion_off,
                      cfg_i.sp_tracker_off, cfg_i.fuse_pair_off};
    for (int w = 0; w < IcWays; w++) begin
      unused_inputs ^= tag_word_i[w].parity;
    end
  end

  `FLU_ASSERT(AllocOnlyOnMiss_A, alloc_valid_o |-> !cached && !lookup_hit_i)
  `FLU_ASSERT(AllocHasRoom_A, alloc_valid_o |-> room_i)
  `FLU_ASSERT(NoPassInFlush_A, flush_i |-> !translate_pass && !alloc_valid_o)
  `FLU_ASSERT(SkidHoldsOne_A, skid_valid_q |-> translate_valid_q)
  `FLU_ASSERT_KNOWN(ReadyKnown_A, prefetch_ready_o)

endmodule
