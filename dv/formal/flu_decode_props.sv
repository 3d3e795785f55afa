// ============================================================================
// flu_decode_props.sv
// Instruction order through the decode stage
// ============================================================================

module flu_decode_props
  import flu_pkg::*;
#(
    // Cycles a kept instruction may stay in the stage while the sequencer is ready
    parameter int unsigned LeaveBound = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [DecodeWidth-1:0] slot_valid_i,
    input inst_slot_t                   slot_i      [DecodeWidth],
    input logic                         slot_ready_o,

    input logic     [DecodeWidth-1:0] dec_valid_o,
    input dec_uop_t                   dec_o      [DecodeWidth],
    input logic                       dec_ready_i,

    input logic         flush_all_i,
    input fetch_flush_t fetch_flush_i,

    // Stage state, read to find the cycles in which the stage is empty
    input logic     [DecodeWidth-1:0] accepted,
    input logic                       capture,
    input logic     [DecodeWidth-1:0] dec_valid_q,
    input logic     [DecodeWidth-1:0] skid_valid_q,
    input dec_uop_t                   skid_q      [DecodeWidth],
    input dec_uop_t                   decoded     [DecodeWidth]
);

  `include "flu_formal.svh"

  localparam int unsigned SeqWidth = 5;
  localparam int unsigned SlotWidth = $clog2(DecodeWidth);
  localparam int unsigned WaitWidth = $clog2(LeaveBound + 2);

  typedef logic [SeqWidth-1:0] seq_t;

  logic whole_flush;
  logic part_flush;

  // A redirect's whole fetch flush drops only the slots that arrive with it,
  // and the stage keeps the older instructions that it holds
  assign whole_flush = flush_all_i;
  assign part_flush  = fetch_flush_i.valid && !fetch_flush_i.all;

  // --------------------------------------------------------------------------
  // Input rules
  // --------------------------------------------------------------------------

  // The aligner sends contiguous slots in FTQ order, so no slot is older
  // than one still in the stage. A redirect or a flush can send the order
  // back only for slots that the stage no longer holds.
  logic     held;
  ftq_ptr_t newest;
  logic     in_order;

  always_comb begin
    held   = 1'b0;
    newest = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (dec_valid_q[slot]) begin
        held   = 1'b1;
        newest = dec_o[slot].ftq;
      end
    end
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (skid_valid_q[slot]) begin
        held   = 1'b1;
        newest = skid_q[slot].ftq;
      end
    end
    in_order = 1'b1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (slot_valid_i[slot]) begin
        if ((slot > 0) && ftq_older(slot_i[slot].ftq, slot_i[(slot>0)?slot-1 : 0].ftq)) begin
          in_order = 1'b0;
        end
        if ((slot == 0) && held && ftq_older(slot_i[slot].ftq, newest)) begin
          in_order = 1'b0;
        end
      end
    end
  end

  // Slots and the flush pointer name live FTQ entries, so they lie within
  // FtqDepth entries of the oldest instruction in the stage
  ftq_ptr_t oldest;
  logic     in_window;

  function automatic logic near(ftq_ptr_t base, ftq_ptr_t ptr);
    return ((FtqIdxWidth + 1)'({ptr.wrap, ptr.idx} - {base.wrap, base.idx})) <
        (FtqIdxWidth + 1)'(FtqDepth);
  endfunction

  assign oldest = dec_valid_o[0] ? dec_o[0].ftq : slot_i[0].ftq;

  always_comb begin
    in_window = 1'b1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (slot_valid_i[slot] && !near(oldest, slot_i[slot].ftq)) begin
        in_window = 1'b0;
      end
    end
    if (part_flush && (dec_valid_o[0] || slot_valid_i[0]) && !near(
            oldest, fetch_flush_i.from
        )) begin
      in_window = 1'b0;
    end
  end

  // Each decoder gives its slot's place, the decoder's proved property
  logic decoders_placed;

  always_comb begin
    decoders_placed = 1'b1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if ((decoded[slot].ftq != slot_i[slot].ftq) ||
          (decoded[slot].uop.offset != slot_i[slot].offset) ||
          (decoded[slot].uop.len32 != !slot_i[slot].rvc) ||
          (decoded[slot].entry_end != slot_i[slot].entry_end)) begin
        decoders_placed = 1'b0;
      end
    end
  end

  `FLU_REQUIRE(DecoderPlace_M, decoders_placed)
  `FLU_REQUIRE(SlotsContiguous_M, ((slot_valid_i + DecodeWidth'(1)) & slot_valid_i) == '0)
  `FLU_REQUIRE(SlotsInFtqOrder_M, in_order)
  `FLU_REQUIRE(SlotsLive_M, in_window)

  // --------------------------------------------------------------------------
  // Sequence numbers
  // --------------------------------------------------------------------------

  // Kept instructions are numbered in arrival order and counted again as
  // they leave. A partial flush drops an unknown number from the end, so
  // the numbers are taken up again from the output count once the stage is
  // empty, and no instruction is chosen in between.
  seq_t in_seq_q;
  seq_t out_seq_q;
  logic stale_q;
  logic empty;
  logic stale_now;
  seq_t in_base;
  seq_t out_count;
  seq_t in_count;

  assign empty     = (dec_valid_q == '0) && (skid_valid_q == '0);
  assign stale_now = stale_q && !empty;
  assign in_base   = (stale_q && empty) ? out_seq_q : in_seq_q;

  function automatic logic leaves(int slot);
    return dec_valid_o[slot] && dec_ready_i && !whole_flush &&
        !(part_flush && !ftq_older(dec_o[slot].ftq, fetch_flush_i.from));
  endfunction

  always_comb begin
    out_count = '0;
    in_count  = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      out_count = out_count + seq_t'(leaves(slot));
      in_count  = in_count + seq_t'(capture && accepted[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
      stale_q   <= 1'b0;
    end else if (whole_flush) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
      stale_q   <= 1'b0;
    end else begin
      in_seq_q  <= in_base + in_count;
      out_seq_q <= out_seq_q + out_count;
      stale_q   <= stale_now || part_flush;
    end
  end

  // --------------------------------------------------------------------------
  // Tracked instruction
  // --------------------------------------------------------------------------

  // The proof follows one kept instruction, chosen freely. The choice is
  // left undriven, so the proof treats it as a free input. The simulator
  // chooses at random.
  logic                 pick;
  logic [SlotWidth-1:0] pick_slot;

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    pick      <= ($urandom_range(3) == 0);
    pick_slot <= SlotWidth'($urandom_range(DecodeWidth - 1));
  end
`endif
  logic                     chosen;
  logic                     tracked_q;
  seq_t                     tracked_seq_q;
  ftq_ptr_t                 tracked_ftq_q;
  offset_t                  tracked_offset_q;
  logic                     tracked_rvc_q;
  logic     [WaitWidth-1:0] wait_q;

  assign chosen = pick && !tracked_q && !stale_now && !whole_flush && capture &&
      (int'(pick_slot) < DecodeWidth) && accepted[pick_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
    end else if (whole_flush) begin
      tracked_q <= 1'b0;
    end else if (chosen) begin
      tracked_q <= 1'b1;
    end else if (tracked_q) begin
      if (part_flush && !ftq_older(tracked_ftq_q, fetch_flush_i.from)) begin
        tracked_q <= 1'b0;
      end
      for (int slot = 0; slot < DecodeWidth; slot++) begin
        if (leaves(slot) && ((out_seq_q + seq_t'(slot)) == tracked_seq_q)) begin
          tracked_q <= 1'b0;
        end
      end
    end
  end

  inst_slot_t picked;

  always_comb begin
    picked = slot_i[0];
    for (int slot = 1; slot < DecodeWidth; slot++) begin
      if (int'(pick_slot) == slot) begin
        picked = slot_i[slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (chosen) begin
      tracked_seq_q    <= in_base + seq_t'(pick_slot);
      tracked_ftq_q    <= picked.ftq;
      tracked_offset_q <= picked.offset;
      tracked_rvc_q    <= picked.rvc;
    end
  end

  // Position of the tracked instruction at the output
  logic at_position;
  logic position_ok;

  always_comb begin
    at_position = 1'b0;
    position_ok = 1'b1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (tracked_q && leaves(slot) && ((out_seq_q + seq_t'(slot)) == tracked_seq_q)) begin
        at_position = 1'b1;
        if ((dec_o[slot].ftq != tracked_ftq_q) || (dec_o[slot].uop.offset != tracked_offset_q) ||
            (dec_o[slot].uop.len32 != !tracked_rvc_q)) begin
          position_ok = 1'b0;
        end
      end
    end
  end

  // Cycles the tracked instruction has waited with the sequencer ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!tracked_q || whole_flush || part_flush || !dec_ready_i || at_position) begin
      wait_q <= '0;
    end else if (wait_q <= WaitWidth'(LeaveBound)) begin
      wait_q <= wait_q + WaitWidth'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The instruction at the tracked position is the tracked one, with its
  // PC and length, so every kept instruction leaves once and in order.
  // A tracked instruction has not fallen behind the output count.
  `FLU_PROVE(DecodeInOrder_P, position_ok)
  `FLU_PROVE(DecodeNotSkipped_P,
             !tracked_q || ((tracked_seq_q - out_seq_q) < seq_t'(2 * DecodeWidth)))
  `FLU_PROVE(DecodeLeavesInBound_P, wait_q <= WaitWidth'(LeaveBound))

  `FLU_REACH(TrackedLeaves_R, at_position && (tracked_seq_q > seq_t'(DecodeWidth)))

endmodule
