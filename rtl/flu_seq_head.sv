// ============================================================================
// flu_seq_head.sv
// ROM sequence of the instruction at the head
// ============================================================================

module flu_seq_head
  import flu_pkg::*;
  import flu_seq_pkg::*;
#(
    parameter int unsigned SlotWidth = $clog2(DecodeWidth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       idle_i,
    input logic     [  SlotWidth-1:0] head_i,
    input logic     [DecodeWidth-1:0] dec_valid_i,
    input dec_uop_t                   dec_i      [DecodeWidth],
    input logic     [DecodeWidth-1:0] start_i,

    output logic                  valid_o,
    output logic                  start_o,
    output logic                  next_valid_o,
    output ftq_ptr_t              ftq_o,
    output logic                  entry_end_o,
    output logic [RomMaxUops-1:0] out_valid_o,
    output uop_t                  out_uop_o  [RomMaxUops]
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // ROM rows of every slot
  // --------------------------------------------------------------------------

  logic     [DecodeWidth-1:0] at_head;
  logic     [DecodeWidth-1:0] rom_slot;
  logic     [            2:0] slot_count[DecodeWidth];
  rom_uop_t                   slot_row  [DecodeWidth] [RomMaxUops];
  logic     [            2:0] row_index [ RomMaxUops];

  for (genvar index = 0; index < RomMaxUops; index++) begin : g_index
    assign row_index[index] = 3'(index);
  end

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_slot
    assign at_head[slot]  = (int'(head_i) == slot);
    assign rom_slot[slot] = at_head[slot] && dec_valid_i[slot] && dec_i[slot].rom;

    flu_seq_rom #(
        .ReadPorts(RomMaxUops)
    ) u_rom (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .op_i   (dec_i[slot].uop.op),
        .index_i(row_index),
        .count_o(slot_count[slot]),
        .uop_o  (slot_row[slot])
    );
  end

  // --------------------------------------------------------------------------
  // Head select
  // --------------------------------------------------------------------------

  logic     [2:0] count;
  uop_t           head_uop;
  rom_uop_t       head_row [RomMaxUops];

  assign valid_o      = idle_i && (|rom_slot);
  assign next_valid_o = |({at_head[DecodeWidth-2:0], 1'b0} & dec_valid_i);

  always_comb begin
    start_o     = 1'b0;
    count       = '0;
    head_uop    = '0;
    ftq_o       = '0;
    entry_end_o = 1'b0;
    for (int index = 0; index < RomMaxUops; index++) begin
      head_row[index] = '0;
    end
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (at_head[slot]) begin
        start_o     = start_i[slot];
        count       = slot_count[slot];
        head_uop    = dec_i[slot].uop;
        ftq_o       = dec_i[slot].ftq;
        entry_end_o = dec_i[slot].entry_end;
        head_row    = slot_row[slot];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  // The same uops as the engine's ROM steps
  always_comb begin
    for (int out = 0; out < RomMaxUops; out++) begin
      out_valid_o[out]         = (3'(out) < count);
      out_uop_o[out]           = head_uop;
      out_uop_o[out].cls       = CLS_SYSTEM;
      out_uop_o[out].op        = head_row[out].op;
      out_uop_o[out].crack_idx = CrackWidth'(out);
      out_uop_o[out].crack_cnt = CrackWidth'(count);
      out_uop_o[out].last      = (3'(out) == count - 3'd1);
      if (!head_row[out].keep) begin
        out_uop_o[out].dst = '0;
        out_uop_o[out].src = '0;
        out_uop_o[out].imm = {20'b0, head_row[out].imm};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(HeadInGroup_A, int'(head_i) < DecodeWidth)
  `FLU_ASSERT(HeadHasUop_A, valid_o |-> out_valid_o[0])

endmodule
