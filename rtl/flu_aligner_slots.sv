// ============================================================================
// flu_aligner_slots.sv
// Aligner candidate slots and decode slot select
// ============================================================================

module flu_aligner_slots
  import flu_pkg::*;
  import flu_decode_pkg::*;
#(
    localparam int unsigned Candidates = 2 * Parcels + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Head and next windows
    // --------------------------------------------------------------------------
    input pd_window_t head_win_i,
    input parcel_t    head_end_parcel_i,
    input logic       head_taken_i,
    input vaddr_t     head_target_i,
    input pd_window_t next_win_i,
    input parcel_t    next_end_parcel_i,
    input logic       next_taken_i,
    input vaddr_t     next_target_i,

    // --------------------------------------------------------------------------
    // Carried instruction
    // --------------------------------------------------------------------------
    input ftq_ptr_t            carried_ftq_i,
    input logic         [15:0] carried_high_i,
    input fetch_fault_e        carried_fault_i,
    input logic                carried_next_page_i,
    input logic                carried_end_i,

    // --------------------------------------------------------------------------
    // Select
    // --------------------------------------------------------------------------
    input  logic       [DecodeWidth-1:0][Candidates-1:0] pick_i,
    output inst_slot_t                                   slot_o      [DecodeWidth],
    output logic       [DecodeWidth-1:0]                 slot_fill_o,
    output logic       [DecodeWidth-1:0]                 slot_fault_o
);

  `include "flu_assert.svh"

  // Candidate Carried sits between the head and next windows
  localparam int unsigned Carried = Parcels;

  // --------------------------------------------------------------------------
  // Candidate slots
  // --------------------------------------------------------------------------

  inst_slot_t cand_slot[Candidates];

  // Masks and the next-parcel fields of the window are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic inst_slot_t window_slot(pd_window_t win, parcel_t end_parcel, logic taken,
                                             vaddr_t target, int unsigned i);
    inst_slot_t slot;
    logic       long_inst;
    long_inst       = win.is32[i];
    slot            = '0;
    slot.rvc        = !long_inst;
    slot.inst[15:0] = win.parcels[i];
    if (long_inst && i < Parcels - 1) slot.inst[31:16] = win.parcels[i+1];
    slot.ftq         = win.ftq;
    slot.offset      = offset_t'(i);
    slot.pc          = {win.window, parcel_t'(i), 1'b0};
    slot.entry_end   = (i + int'(long_inst)) >= int'(end_parcel);
    slot.pred_taken  = slot.entry_end && taken;
    slot.pred_target = target;
    slot.end_split   = long_inst && taken && (i == int'(end_parcel));
    if (win.fault != FF_NONE) begin
      slot.fault      = win.fault;
      slot.rvc        = 1'b1;
      slot.inst       = '0;
      slot.entry_end  = 1'b1;
      slot.pred_taken = 1'b0;
      slot.end_split  = 1'b0;
    end
    return slot;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < Parcels; i++) begin
      cand_slot[i] = window_slot(head_win_i, head_end_parcel_i, head_taken_i, head_target_i, i);
      cand_slot[Carried+1+i] =
          window_slot(next_win_i, next_end_parcel_i, next_taken_i, next_target_i, i);
    end

    cand_slot[Carried]                 = '0;
    cand_slot[Carried].inst            = {carried_high_i, head_win_i.parcels[Parcels-1]};
    cand_slot[Carried].ftq             = carried_ftq_i;
    cand_slot[Carried].offset          = '1;
    cand_slot[Carried].pc              = {head_win_i.window, parcel_t'(Parcels - 1), 1'b0};
    cand_slot[Carried].entry_end       = carried_end_i;
    cand_slot[Carried].pred_taken      = carried_end_i && next_taken_i;
    cand_slot[Carried].pred_target     = next_target_i;
    cand_slot[Carried].fault           = carried_fault_i;
    cand_slot[Carried].fault_next_page = carried_next_page_i;
    if (carried_fault_i != FF_NONE) begin
      cand_slot[Carried].inst       = '0;
      cand_slot[Carried].entry_end  = 1'b1;
      cand_slot[Carried].pred_taken = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Slot select
  // --------------------------------------------------------------------------

  always_comb begin
    for (int k = 0; k < DecodeWidth; k++) begin
      logic [$bits(inst_slot_t)-1:0] bits;
      bits = '0;
      for (int i = 0; i < Candidates; i++) begin
        bits |= {$bits(inst_slot_t) {pick_i[k][i]}} & cand_slot[i];
      end
      slot_o[k]       = inst_slot_t'(bits);
      slot_fill_o[k]  = |pick_i[k];
      slot_fault_o[k] = slot_fill_o[k] && (slot_o[k].fault != FF_NONE);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // The select is an AND-OR, so each slot takes at most one candidate and
  // each candidate goes to at most one slot
  logic [ Candidates-1:0] picked_before[DecodeWidth+1];
  logic [DecodeWidth-1:0] pick_overlap;

  always_comb begin
    picked_before[0] = '0;
    for (int k = 0; k < DecodeWidth; k++) begin
      pick_overlap[k]    = (picked_before[k] & pick_i[k]) != '0;
      picked_before[k+1] = picked_before[k] | pick_i[k];
    end
  end

  for (genvar k = 0; k < DecodeWidth; k++) begin : g_check
    `FLU_ASSERT(PickOneHot_A, $onehot0(pick_i[k]))
  end

  `FLU_ASSERT(PickOnce_A, pick_overlap == '0)
  `FLU_ASSERT(SlotFillContiguous_A, ((slot_fill_o + 1'b1) & slot_fill_o) == '0)

endmodule
