// ============================================================================
// flu_aligner_used.sv
// Used-parcel mask of the aligner's next cycle
// ============================================================================

module flu_aligner_used
  import flu_pkg::*;
  import flu_decode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [Parcels-1:0] used_i,
    input logic               out_ready_i,

    // Head window
    input logic                         head_final_i,
    input logic                         head_faulted_i,
    input logic           [Parcels-1:0] head_base_i,
    input parcel_counts_t               head_incl_i,
    input logic           [Parcels-1:0] head_is32_i,
    input logic                         head_open_i,
    input logic                         head_taken_i,
    input parcel_t                      head_end_i,
    input logic                         head_straddle_i,

    // Next window
    input logic                                  next_enter_i,
    input logic                                  next_faulted_i,
    input logic           [         Parcels-1:0] next_start_i,
    input parcel_counts_t                        next_start_incl_i,
    input logic           [         Parcels-1:0] next_carry_i,
    input parcel_counts_t                        next_carry_incl_i,
    input logic           [         Parcels-1:0] next_is32_i,
    input logic                                  next_open_i,
    input logic                                  next_taken_i,
    input parcel_t                               next_end_i,
    input logic           [AlignCountStates-1:0] next_offset_i,

    // Mask when the head window stays, and when only the next one stays
    output logic [Parcels-1:0] head_used_o,
    output logic [Parcels-1:0] next_used_o
);

  `include "flu_assert.svh"

  // The used mask follows from the last chosen candidate of the window that
  // stays. Those candidates are the first few of a buffer mask, cut by the
  // entry end, so the masks are formed from the buffer for every end parcel
  // and every number of free slots, and the entry read only selects one.
  function automatic logic [Parcels-1:0] first_of(logic [Parcels-1:0] mask, parcel_counts_t incl,
                                                  int unsigned limit);
    logic [Parcels-1:0] result;
    for (int i = 0; i < Parcels; i++) begin
      result[i] = 1'b0;
      for (int k = 1; k <= int'(limit); k++) begin
        result[i] |= mask[i] && incl[i][k];
      end
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Head window stays
  // --------------------------------------------------------------------------

  // First DecodeWidth candidates, or the fault slot, up to each end
  logic    [Parcels-1:0] head_first;
  logic    [Parcels-1:0] head_used_at[Parcels];
  parcel_t               head_cut;

  assign head_first = head_faulted_i ? mask_lowest(
      head_base_i
  ) : first_of(
      head_base_i, head_incl_i, DecodeWidth
  );

  always_comb begin
    for (int last = 0; last < Parcels; last++) begin
      head_used_at[last] =
          used_up_to(head_first & mask_up_to(parcel_t'(last)), head_is32_i, used_i);
    end
  end

  // An open first half at an untaken end is not a candidate
  assign head_cut = (!head_faulted_i && head_open_i && !head_taken_i) ?
      parcel_t'(Parcels - 2) : head_end_i;
  assign head_used_o = (head_final_i && out_ready_i) ? head_used_at[head_cut] : used_i;

  // --------------------------------------------------------------------------
  // Only the next window stays
  // --------------------------------------------------------------------------

  // The first free-slot count of candidates, for each count and entry mask.
  // Entry mask 0 starts at the window start, mask 1 after a carried half.
  localparam int unsigned EntryMasks = 2;

  logic           [Parcels-1:0] entry_mask     [EntryMasks];
  parcel_counts_t               entry_incl     [EntryMasks];
  logic           [Parcels-1:0] next_used_at   [EntryMasks] [DecodeWidth+1];
  logic           [Parcels-1:0] next_used_open [EntryMasks] [DecodeWidth+1];
  logic           [Parcels-1:0] next_used_fault[EntryMasks];
  logic           [Parcels-1:0] next_lowest    [EntryMasks];

  assign entry_mask[0] = next_start_i;
  assign entry_mask[1] = next_carry_i;
  assign entry_incl[0] = next_start_incl_i;
  assign entry_incl[1] = next_carry_incl_i;

  for (genvar entry = 0; entry < EntryMasks; entry++) begin : g_entry
    assign next_lowest[entry]     = mask_lowest(entry_mask[entry]);
    assign next_used_fault[entry] = used_up_to(next_lowest[entry], next_is32_i, '0);

    for (genvar free = 0; free <= DecodeWidth; free++) begin : g_free
      assign next_used_at[entry][free] = used_up_to(
          first_of(entry_mask[entry], entry_incl[entry], free), next_is32_i, '0
      );
      assign next_used_open[entry][free] = used_up_to(
          first_of(
              entry_mask[entry] & mask_up_to(parcel_t'(Parcels - 2)), entry_incl[entry], free
          ),
          next_is32_i,
          '0
      );
    end
  end

  // The count of slots before the window picks the free-slot count
  always_comb begin
    logic               entry;
    logic               open_cut;
    logic [Parcels-1:0] picked;
    entry    = head_straddle_i;
    open_cut = next_open_i && !next_taken_i;
    picked   = '0;
    for (int free = 0; free <= DecodeWidth; free++) begin
      if (next_offset_i[DecodeWidth-free]) begin
        picked = open_cut ? next_used_open[entry][free] : next_used_at[entry][free];
      end
    end
    if (next_faulted_i) begin
      picked = '0;
      if (((next_lowest[entry] & mask_up_to(
              next_end_i
          )) != '0) && !next_offset_i[AlignCountStates-1] && !next_offset_i[DecodeWidth]) begin
        picked = next_used_fault[entry];
      end
    end
    next_used_o = (next_enter_i && out_ready_i) ? picked : '0;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(HeadUsedFromBottom_A, ((head_used_o + 1'b1) & head_used_o) == '0)
  `FLU_ASSERT(NextUsedFromBottom_A, ((next_used_o + 1'b1) & next_used_o) == '0)
  `FLU_ASSERT(OffsetOneHot_A, $onehot(next_offset_i))

endmodule
