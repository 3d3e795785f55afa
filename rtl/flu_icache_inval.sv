// ============================================================================
// flu_icache_inval.sv
// Line invalidation, parity repair and way broadcast
// ============================================================================

module flu_icache_inval
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Line invalidate
    input  logic       inval_valid_i,
    output logic       inval_ready_o,
    input  line_addr_t inval_line_i,
    output logic       inval_lookup_o,
    output line_addr_t inval_line_o,

    // Set of the arriving line as the next cycle finds it
    input ic_tag_word_t              ahead_tag_i  [IcWays],
    input logic         [IcWays-1:0] ahead_valid_i,

    // Fill victim
    input  logic    victim_evict_i,
    input  ic_set_t victim_set_i,
    input  ic_way_t victim_way_i,
    output logic    evict_ready_o,

    // Parity errors found in F2
    input  logic    f2_event_i,
    input  logic    f2_tag_error_i,
    input  ic_ref_t f2_event_ref_i,
    output logic    repair_valid_o,
    output ic_ref_t repair_ref_o,

    // Way cleared in this cycle and in the previous one
    output logic    event_valid_o,
    output ic_ref_t event_ref_o,
    output logic    evict_valid_o,
    output ic_ref_t evict_o,

    // Events
    output logic tag_parity_error_o,
    output logic data_parity_error_o
);

  `include "flu_assert.svh"

  logic                    inval_valid_q;
  line_addr_t              inval_line_q;
  logic                    inval_lookup;
  logic                    repair_valid_q;
  logic                    repair_tag_q;
  ic_ref_t                 repair_ref_q;
  logic                    repair_done;
  logic                    event_valid;
  ic_ref_t                 event_ref;
  logic       [IcWays-1:0] inval_match_q;
  logic       [IcWays-1:0] ahead_match;
  ic_way_t                 inval_way;
  ic_tag_t                 arriving_tag;

  assign inval_lookup = inval_valid_q;
  assign arriving_tag = inval_line_i[LineAddrWidth-1:IcSetWidth];

  // --------------------------------------------------------------------------
  // Event select, one per cycle
  // --------------------------------------------------------------------------

  // The ways are compared in the transfer cycle against the set as the lookup
  // cycle would read it, so the broadcast of the lookup cycle comes from
  // registers and not from the shared second tag port.
  always_comb begin
    for (int w = 0; w < IcWays; w++) begin
      ahead_match[w] = ahead_valid_i[w] && (ahead_tag_i[w].tag == arriving_tag);
    end
  end

  always_comb begin
    inval_way = '0;
    for (int w = IcWays - 1; w >= 0; w--) begin
      if (inval_match_q[w]) begin
        inval_way = ic_way_t'(w);
      end
    end
  end

  // The fill victim waits for an invalidation lookup, and a parity repair
  // waits for both
  assign evict_ready_o = !inval_lookup;
  assign repair_done   = repair_valid_q && !inval_lookup && !victim_evict_i;

  always_comb begin
    event_valid = 1'b0;
    event_ref   = '0;
    if (inval_lookup && |inval_match_q) begin
      event_valid   = 1'b1;
      event_ref.set = inval_line_q[IcSetWidth-1:0];
      event_ref.way = inval_way;
    end else if (victim_evict_i) begin
      event_valid   = 1'b1;
      event_ref.set = victim_set_i;
      event_ref.way = victim_way_i;
    end else if (repair_done) begin
      event_valid = 1'b1;
      event_ref   = repair_ref_q;
    end
  end

  // --------------------------------------------------------------------------
  // Parity repair
  // --------------------------------------------------------------------------

  // Parity repairs are taken one at a time; a fetch that finds another error
  // meanwhile retries until the first repair is done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= 1'b0;
      repair_tag_q   <= 1'b0;
      repair_ref_q   <= '0;
    end else if (repair_done || !repair_valid_q) begin
      repair_valid_q <= f2_event_i;
      repair_tag_q   <= f2_tag_error_i;
      repair_ref_q   <= f2_event_ref_i;
    end
  end

  // --------------------------------------------------------------------------
  // Held invalidation
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
      inval_line_q  <= '0;
      inval_match_q <= '0;
    end else if (inval_valid_i && inval_ready_o) begin
      inval_valid_q <= 1'b1;
      inval_line_q  <= inval_line_i;
      inval_match_q <= ahead_match;
    end else if (inval_lookup) begin
      inval_valid_q <= 1'b0;
    end
  end

  assign inval_ready_o = rst_ni && !inval_valid_q;

  // --------------------------------------------------------------------------
  // Broadcast and events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_o       <= 1'b0;
      evict_o             <= '0;
      tag_parity_error_o  <= 1'b0;
      data_parity_error_o <= 1'b0;
    end else begin
      evict_valid_o       <= event_valid;
      evict_o             <= event_ref;
      tag_parity_error_o  <= repair_done && repair_tag_q;
      data_parity_error_o <= repair_done && !repair_tag_q;
    end
  end

  assign inval_lookup_o = inval_lookup;
  assign inval_line_o   = inval_line_q;
  assign repair_valid_o = repair_valid_q;
  assign repair_ref_o   = repair_ref_q;
  assign event_valid_o  = event_valid;
  assign event_ref_o    = event_ref;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_KNOWN(EvictValidKnown_A, event_valid)

endmodule
