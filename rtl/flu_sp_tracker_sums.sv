// ============================================================================
// flu_sp_tracker_sums.sv
// Stack-tracker deltas of legacy groups and uop-cache beats
// ============================================================================

module flu_sp_tracker_sums
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Slots of the group
    // --------------------------------------------------------------------------
    input logic                         cached_i,
    input logic      [DeliverWidth-1:0] absorb_i,
    input logic      [DeliverWidth-1:0] rebase_i,
    input logic      [DeliverWidth-1:0] reset_point_i,
    input sp_delta_t                    immediate_i  [DeliverWidth],
    input sp_delta_t                    delta_i,

    // --------------------------------------------------------------------------
    // Relative deltas of a uop-cache beat
    // --------------------------------------------------------------------------
    input logic signed    [   SpDeltaWidth:0] head_base_i,
    input uc_beat_entry_t                     head_entry_i,
    input sp_delta_t                          rel_i       [ DeliverWidth],
    input logic           [ DeliverWidth-1:0] abs_i,
    input uc_beat_entry_t                     entry_i     [ DeliverWidth],
    input sp_delta_t                          net_i       [UcBeatEntries],
    input logic           [UcBeatEntries-1:0] net_abs_i,

    // --------------------------------------------------------------------------
    // Deltas of each slot
    // --------------------------------------------------------------------------
    output logic signed [  SpDeltaWidth:0] incoming_o     [DeliverWidth],
    output logic signed [  SpDeltaWidth:0] total_o        [DeliverWidth],
    output logic        [DeliverWidth-1:0] nonzero_o,
    output logic        [DeliverWidth-1:0] fits_o,
    output logic        [DeliverWidth-1:0] second_adjust_o,
    output logic signed [  SpDeltaWidth:0] slot_base_o    [DeliverWidth]
);

  `include "flu_assert.svh"

  // Sums are formed modulo 2^13. Every slot that can be placed sums to a
  // delta of 12 bits plus at most one immediate, because nothing after an
  // overflow is placed in the same cycle, so its sum and the overflow test
  // are exact in 13 bits.
  localparam int unsigned SumWidth = SpDeltaWidth + 1;

  typedef logic signed [SumWidth-1:0] sum_t;

  // --------------------------------------------------------------------------
  // Deltas of a legacy group
  // --------------------------------------------------------------------------

  // A legacy group places at most one adjustment a cycle, and a later one
  // waits to head the next cycle. The delta ahead of a placed slot is then
  // the current delta, unless a reset point lies ahead of it, plus the one
  // adjustment ahead of it, unless a reset point lies between them, so no
  // slot adds more than two terms. A slot after a second adjustment is not
  // placed, so its sum carries no meaning.
  sum_t adjustment     [DeliverWidth];
  sum_t own            [DeliverWidth];
  sum_t delta_term     [DeliverWidth];
  sum_t adjust_term    [DeliverWidth];
  sum_t legacy_incoming[DeliverWidth];

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      sum_t immediate;
      immediate        = sum_t'(immediate_i[slot]);
      adjustment[slot] = absorb_i[slot] ? immediate : '0;
      own[slot]        = (absorb_i[slot] || rebase_i[slot]) ? immediate : '0;
    end
  end

  // Each mask is one reduction over the slots in between, not a chain
  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      logic [DeliverWidth-1:0] ahead;
      ahead                 = DeliverWidth'((1 << slot) - 1);
      delta_term[slot]      = ((reset_point_i & ahead) == '0) ? sum_t'(delta_i) : '0;
      adjust_term[slot]     = '0;
      second_adjust_o[slot] = absorb_i[slot] && ((absorb_i & ahead) != '0);
      for (int earlier = 0; earlier < slot; earlier++) begin
        logic [DeliverWidth-1:0] between;
        between = DeliverWidth'((1 << slot) - (1 << (earlier + 1)));
        if ((reset_point_i & between) == '0) begin
          adjust_term[slot] = adjust_term[slot] | adjustment[earlier];
        end
      end
      legacy_incoming[slot] = delta_term[slot] + adjust_term[slot];
    end
  end

  // A + B is zero exactly when A ^ B equals (A | B) shifted left by one, so
  // the sync decision needs no carry-propagate add
  function automatic logic pair_nonzero(sum_t left, sum_t right);
    return (left ^ right) != ((left | right) << 1);
  endfunction

  // The overflow test needs the two top bits of a sum of two terms. Their
  // carries come from a prefix network, because a ripple add would set the
  // cycle.
  function automatic logic pair_fits(sum_t left, sum_t right);
    sum_t generate_bits;
    sum_t propagate_bits;
    sum_t carry_out;
    sum_t span_propagate;
    logic top;
    logic below;
    generate_bits  = left & right;
    propagate_bits = left ^ right;
    carry_out      = generate_bits;
    span_propagate = propagate_bits;
    for (int span = 1; span < SumWidth; span = span * 2) begin
      sum_t next_carry;
      sum_t next_propagate;
      for (int position = 0; position < SumWidth; position++) begin
        if (position >= span) begin
          next_carry[position]     = carry_out[position] |
                                     (span_propagate[position] & carry_out[position-span]);
          next_propagate[position] = span_propagate[position] & span_propagate[position-span];
        end else begin
          next_carry[position]     = carry_out[position];
          next_propagate[position] = span_propagate[position];
        end
      end
      carry_out      = next_carry;
      span_propagate = next_propagate;
    end
    top   = propagate_bits[SumWidth-1] ^ carry_out[SumWidth-2];
    below = propagate_bits[SumWidth-2] ^ carry_out[SumWidth-3];
    return top == below;
  endfunction

  // Carry-save step of three terms
  function automatic void carry_save(input sum_t x, input sum_t y, input sum_t z, output sum_t sum,
                                     output sum_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // --------------------------------------------------------------------------
  // Uop-cache deltas
  // --------------------------------------------------------------------------

  // A cached uop carries its delta relative to the start of its entry, or
  // the absolute delta after a reset point of the entry. A later entry of
  // the beat adds the net delta of each entry before it to the base of the
  // head's entry. The bases of the three beat entries are kept in
  // carry-save form, and every slot tests its sum against each of them, so
  // that the entry select of the slot, which arrives late, picks only the
  // results.
  if (UcBeatEntries != 3) begin : g_entries_check
    $error("flu_sp_tracker_sums: the entry bases are written for three beat entries");
  end

  sum_t                    base_sum       [UcBeatEntries];
  sum_t                    base_carry     [UcBeatEntries];
  sum_t                    cached_incoming[ DeliverWidth];
  sum_t                    cached_total   [ DeliverWidth];
  logic [DeliverWidth-1:0] cached_fits;
  logic [DeliverWidth-1:0] cached_nonzero;

  // Bases of the beat entries from the head's entry on
  always_comb begin
    sum_t first_net;
    sum_t second_net;
    sum_t head_term;
    sum_t first_term;
    first_net = sum_t'(net_i[0]);
    second_net = sum_t'(net_i[1]);
    head_term = '0;
    first_term = '0;

    base_sum[0] = head_base_i;
    base_carry[0] = '0;

    if (head_entry_i != '0) begin
      base_sum[1]   = head_base_i;
      base_carry[1] = '0;
    end else begin
      base_sum[1]   = net_abs_i[0] ? '0 : head_base_i;
      base_carry[1] = first_net;
    end

    if (head_entry_i == uc_beat_entry_t'(2)) begin
      base_sum[2]   = head_base_i;
      base_carry[2] = '0;
    end else if (net_abs_i[1]) begin
      base_sum[2]   = '0;
      base_carry[2] = second_net;
    end else begin
      head_term  = ((head_entry_i == '0) && net_abs_i[0]) ? '0 : head_base_i;
      first_term = (head_entry_i == '0) ? first_net : '0;
      carry_save(head_term, first_term, second_net, base_sum[2], base_carry[2]);
    end
  end

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      sum_t relative;
      relative              = sum_t'(rel_i[slot]);

      // An absolute delta adds no base, and its results are picked last,
      // with the entry's
      cached_nonzero[slot]  = (relative != '0);
      cached_fits[slot]     = pair_fits(relative, own[slot]);
      cached_incoming[slot] = relative;
      cached_total[slot]    = relative + own[slot];
      slot_base_o[slot]     = '0;
      for (int entry = 0; entry < UcBeatEntries; entry++) begin
        sum_t level_sum;
        sum_t level_carry;
        sum_t total_sum;
        sum_t total_carry;
        carry_save(base_sum[entry], base_carry[entry], relative, level_sum, level_carry);
        carry_save(level_sum, level_carry, own[slot], total_sum, total_carry);
        if (!abs_i[slot] && (entry_i[slot] == uc_beat_entry_t'(entry))) begin
          cached_nonzero[slot]  = pair_nonzero(level_sum, level_carry);
          cached_fits[slot]     = pair_fits(total_sum, total_carry);
          cached_incoming[slot] = base_sum[entry] + base_carry[entry] + relative;
          cached_total[slot]    = base_sum[entry] + base_carry[entry] + relative + own[slot];
          slot_base_o[slot]     = base_sum[entry] + base_carry[entry];
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (cached_i) begin
        incoming_o[slot] = cached_incoming[slot];
        total_o[slot]    = cached_total[slot];
        nonzero_o[slot]  = cached_nonzero[slot];
        fits_o[slot]     = cached_fits[slot];
      end else begin
        incoming_o[slot] = legacy_incoming[slot];
        total_o[slot]    = delta_term[slot] + adjust_term[slot] + own[slot];
        nonzero_o[slot]  = pair_nonzero(delta_term[slot], adjust_term[slot]);
        fits_o[slot]     = pair_fits(delta_term[slot], own[slot]);
      end
    end
  end

  // No entry of a beat follows the last one, so its net delta is not read
  logic unused_net;

  assign unused_net = (^net_i[UcBeatEntries-1]) ^ net_abs_i[UcBeatEntries-1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(SecondIsAdjust_A, (second_adjust_o & ~absorb_i) == '0)
  `FLU_ASSERT_KNOWN(FitsKnown_A, fits_o)

endmodule
