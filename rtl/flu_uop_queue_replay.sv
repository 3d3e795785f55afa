// ============================================================================
// flu_uop_queue_replay.sv
// Loop-buffer replay cursor, stream compare and exit
// ============================================================================

module flu_uop_queue_replay
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
#(
    localparam int unsigned PtrWidth = $clog2(UqDepth),
    localparam int unsigned BankLog  = $clog2(DeliverWidth)
) (
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Control
    // --------------------------------------------------------------------------
    input logic     replay_i,
    input logic     load_i,
    input logic     disable_i,
    input logic     setup_ftq_valid_i,
    input ftq_ptr_t setup_ftq_i,

    // --------------------------------------------------------------------------
    // Locked body
    // --------------------------------------------------------------------------
    input lb_locked_t                    locked_i       [LoopEntries],
    input logic       [LoopEntryWidth:0] locked_count_i,
    input logic       [LoopLenWidth-1:0] body_len_i,
    input logic       [ LoopMaxUops-1:0] end_mask_i,
    input logic       [    PtrWidth-1:0] head_pos_i,
    input logic       [    PtrWidth-1:0] head_pos_next_i,

    // --------------------------------------------------------------------------
    // Queue load
    // --------------------------------------------------------------------------
    output logic     [RenameWidth-1:0] replay_valid_o,
    output logic     [    BankLog-1:0] replay_bank_o  [ RenameWidth],
    output logic     [RenameWidth-1:0] replay_port_b_o,
    output ftq_ptr_t                   replay_ftq_o   [ RenameWidth],
    output logic     [   PtrWidth-1:0] replay_base_o,
    output logic     [ UqRowWidth-1:0] replay_row_o   [DeliverWidth],

    // --------------------------------------------------------------------------
    // FTQ stream and exit
    // --------------------------------------------------------------------------
    input  logic      [LoopStream-1:0] lb_entry_valid_i,
    input  lb_entry_t                  lb_entry_i      [LoopStream],
    output logic      [           1:0] lb_entry_take_o,
    output logic                       exit_o,
    output lb_exit_t                   exit_record_o
);

  `include "flu_assert.svh"

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [LoopEntryWidth-1:0] entry_idx_t;
  typedef logic [LoopEntryWidth:0] entry_count_t;
  typedef logic [LoopUopWidth-1:0] body_idx_t;
  typedef logic [LoopLenWidth-1:0] body_len_t;
  typedef logic [2:0] slot_count_t;

  // --------------------------------------------------------------------------
  // Cursor
  // --------------------------------------------------------------------------

  body_idx_t                    cursor;
  ptr_t                         base_q;
  logic        [UqRowWidth-1:0] base_row_q   [   DeliverWidth];
  entry_idx_t                   stream_idx_q [     LoopStream];
  entry_idx_t                   prev_idx_q;
  ftq_ptr_t                     stream_ptr_q;
  logic                         at_start_q;

  body_idx_t                    offset       [  RenameWidth+1];
  body_idx_t                    offset_q     [  RenameWidth+1];
  body_idx_t                    ahead        [2*RenameWidth+1];
  body_idx_t                    first_offset [  RenameWidth+1];
  logic                         long_body_q;
  slot_count_t                  repeat_idx_q [    RenameWidth];
  slot_count_t                  repeat_idx   [    RenameWidth];

  // Offset index of group position RenameWidth + 1 + k in a body of at most
  // RenameWidth uops
  always_comb begin
    for (int index = 0; index < RenameWidth; index++) begin
      repeat_idx[index] = '0;
      for (int length = 1; length <= RenameWidth; length++) begin
        if (body_len_i == body_len_t'(length)) begin
          repeat_idx[index] = slot_count_t'((RenameWidth + 1 + index) % length);
        end
      end
    end
  end
  logic        [RenameWidth:0] end_bit;
  slot_count_t                 entry_of      [RenameWidth+1];
  entry_idx_t                  stream_idx    [   LoopStream];
  entry_idx_t                  ahead_idx     [ 2*LoopStream];
  logic        [ LoopStream:0] stream_ok;
  logic        [ LoopStream:0] stream_exit;
  slot_count_t                 first_bad;
  slot_count_t                 replay_count;
  logic        [          1:0] take;
  logic                        exit_now;
  entry_idx_t                  last_replayed;

  function automatic body_idx_t next_offset(body_idx_t value, body_len_t length);
    return (body_len_t'(value) + body_len_t'(1) == length) ? '0 : value + body_idx_t'(1);
  endfunction

  function automatic entry_idx_t next_idx(entry_idx_t value, entry_count_t count);
    return (entry_count_t'(value) + entry_count_t'(1) == count) ? '0 : value + entry_idx_t'(1);
  endfunction

  always_comb begin
    // Body offsets of the group's slots come from registers. The offsets
    // past them are formed ahead for the next group.
    for (int slot = 0; slot <= RenameWidth; slot++) begin
      offset[slot] = offset_q[slot];
      ahead[slot]  = offset_q[slot];
    end
    // A body longer than a group wraps at most once in the next group. A
    // shorter one repeats within the current offsets.
    for (int slot = RenameWidth + 1; slot <= 2 * RenameWidth; slot++) begin
      body_len_t sum;
      sum = body_len_t'(offset_q[RenameWidth]) + body_len_t'(slot - RenameWidth);
      if (!long_body_q) begin
        ahead[slot] = offset_q[repeat_idx_q[slot-RenameWidth-1]];
      end else if (sum >= body_len_i) begin
        ahead[slot] = body_idx_t'(sum - body_len_i);
      end else begin
        ahead[slot] = body_idx_t'(sum);
      end
    end
    first_offset[0] = '0;
    for (int slot = 1; slot <= RenameWidth; slot++) begin
      first_offset[slot] = next_offset(first_offset[slot-1], body_len_i);
    end

    for (int slot = 0; slot <= RenameWidth; slot++) begin
      end_bit[slot] = end_mask_i[offset[slot]];
    end

    entry_of[0] = '0;
    for (int slot = 1; slot <= RenameWidth; slot++) begin
      entry_of[slot] = entry_of[slot-1] + slot_count_t'(end_bit[slot-1]);
    end

    // The locked entries of the next six stream entries, kept in registers
    // for the first three so that the window compare starts from flops
    for (int index = 0; index < LoopStream; index++) begin
      stream_idx[index] = stream_idx_q[index];
      ahead_idx[index]  = stream_idx_q[index];
    end
    for (int index = LoopStream; index < 2 * LoopStream; index++) begin
      ahead_idx[index] = next_idx(ahead_idx[index-1], locked_count_i);
    end
  end

  // --------------------------------------------------------------------------
  // Stream compare
  // --------------------------------------------------------------------------

  // The paths cannot restart inside a straddling instruction, so the replay
  // never ends after an entry with a carry-out. Such an entry is replayed
  // only once the entry after it is known to be replayed too.
  logic [LoopStream-1:0] carry;
  logic [LoopStream-1:0] carry_before;
  logic [LoopStream-1:0] raw_ok;
  logic [LoopStream-1:0] raw_exit;

  for (genvar index = 0; index < LoopStream; index++) begin : g_stream
    logic stop;
    logic same;

    assign carry[index] = locked_i[stream_idx[index]].carry_out;
    if (index == 0) begin : g_first
      assign carry_before[index] = locked_i[prev_idx_q].carry_out;
    end else begin : g_rest
      assign carry_before[index] = carry[index-1];
    end

    assign stop = disable_i && ((index != 0) || at_start_q) && !carry_before[index];
    assign same = (lb_entry_i[index].window == locked_i[stream_idx[index]].window.window) &&
                  (lb_entry_i[index].start == locked_i[stream_idx[index]].window.start) &&
                  (lb_entry_i[index].end_parcel == locked_i[stream_idx[index]].window.end_parcel) &&
                  (lb_entry_i[index].taken == locked_i[stream_idx[index]].window.taken) &&
                  (lb_entry_i[index].target == locked_i[stream_idx[index]].window.target);
    assign raw_ok[index] = lb_entry_valid_i[index] && lb_entry_i[index].final_end && same && !stop;
    assign raw_exit[index] = stop ||
                             (lb_entry_valid_i[index] && lb_entry_i[index].final_end && !same);
  end

  // Loadable entries, and exits at a boundary that a carry chain reaches
  always_comb begin
    stream_ok[LoopStream]   = 1'b0;
    stream_exit[LoopStream] = 1'b0;
    for (int index = LoopStream - 1; index >= 0; index--) begin
      stream_ok[index] = raw_ok[index] && (!carry[index] || stream_ok[index+1]);
      stream_exit[index] = raw_exit[index] ||
                           (raw_ok[index] && carry[index] && stream_exit[index+1]);
    end
  end

  // --------------------------------------------------------------------------
  // Replay group
  // --------------------------------------------------------------------------

  always_comb begin
    first_bad = slot_count_t'(LoopStream);
    for (int index = LoopStream - 1; index >= 0; index--) begin
      if (!stream_ok[index]) begin
        first_bad = slot_count_t'(index);
      end
    end

    replay_count = '0;
    take         = '0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      replay_valid_o[slot] = replay_i && (entry_of[slot] < first_bad);
      if (replay_valid_o[slot]) begin
        replay_count = replay_count + 1'b1;
        if (end_bit[slot]) begin
          take = take + 1'b1;
        end
      end
    end

    exit_now = replay_i && load_i && stream_exit[first_bad[1:0]] &&
               (entry_of[RenameWidth] >= first_bad);
  end

  assign last_replayed = (first_bad != '0) ? stream_idx[first_bad[1:0]-2'd1] : prev_idx_q;

  // Locked entries of the first three stream entries after the lock
  entry_idx_t first_idx[LoopStream];

  always_comb begin
    first_idx[0] = '0;
    for (int index = 1; index < LoopStream; index++) begin
      first_idx[index] = next_idx(first_idx[index-1], locked_count_i);
    end
  end

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_replay
    assign replay_bank_o[slot]   = head_pos_i[BankLog-1:0] + offset[slot][BankLog-1:0];
    assign replay_port_b_o[slot] = offset[slot] < offset_q[0];
    assign replay_ftq_o[slot]    = ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(entry_of[slot]));
  end

  assign cursor          = offset_q[0];
  assign replay_base_o   = base_q;
  assign replay_row_o    = base_row_q;
  assign lb_entry_take_o = replay_i && load_i ? take : 2'd0;
  assign exit_o          = exit_now;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  lb_exit_t                  exit_q;

  // Storage position of every offset the cursor can move to. The next
  // cursor is registered as a position, so that port A's address needs no
  // add after the queue's read pointer select.
  ptr_t                      cursor_pos[RenameWidth+1];

  logic     [UqRowWidth-1:0] cursor_row[RenameWidth+1] [DeliverWidth];
  logic     [UqRowWidth-1:0] head_row  [ DeliverWidth];

  for (genvar slot = 0; slot <= RenameWidth; slot++) begin : g_cursor_pos
    assign cursor_pos[slot] = head_pos_i + ptr_t'(offset_q[slot]);
    for (genvar bank = 0; bank < DeliverWidth; bank++) begin : g_row
      assign cursor_row[slot][bank] = bank_row(cursor_pos[slot], BankLog'(bank));
    end
  end

  for (genvar bank = 0; bank < DeliverWidth; bank++) begin : g_head_row
    assign head_row[bank] = bank_row(head_pos_next_i, BankLog'(bank));
  end

  // Replay cursor, set up before the lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q     <= '{default: '0};
      long_body_q  <= 1'b0;
      repeat_idx_q <= '{default: '0};
      stream_idx_q <= '{default: '0};
      prev_idx_q   <= '0;
      at_start_q   <= 1'b1;
      base_q       <= '0;
      base_row_q   <= '{default: '0};
    end else if (!replay_i) begin
      base_q       <= head_pos_next_i;
      base_row_q   <= head_row;
      offset_q     <= first_offset;
      long_body_q  <= body_len_i > body_len_t'(RenameWidth);
      repeat_idx_q <= repeat_idx;
      at_start_q   <= 1'b1;
      stream_idx_q <= first_idx;
      prev_idx_q   <= entry_idx_t'(locked_count_i - entry_count_t'(1));
    end else if (load_i) begin
      base_q     <= cursor_pos[replay_count];
      base_row_q <= cursor_row[replay_count];
      for (int slot = 0; slot <= RenameWidth; slot++) begin
        offset_q[slot] <= ahead[slot+int'(replay_count)];
      end
      if (replay_count != '0) begin
        at_start_q <= end_bit[replay_count-1];
      end
      for (int index = 0; index < LoopStream; index++) begin
        stream_idx_q[index] <= ahead_idx[index+int'(take)];
      end
      if (take != '0) begin
        prev_idx_q <= ahead_idx[3'(take)-3'd1];
      end
    end
  end

  // Payload registers are qualified by the state
  always_ff @(posedge clk_i) begin
    if (setup_ftq_valid_i) begin
      stream_ptr_q <= setup_ftq_i;
    end else if (replay_i && load_i) begin
      stream_ptr_q <= ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(take));
    end

    if (exit_now) begin
      exit_q.ftq       <= ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(first_bad));
      exit_q.carry_out <= locked_i[last_replayed].carry_out;
      exit_q.vstate    <= locked_i[last_replayed].vstate;
      exit_q.sp_delta  <= locked_i[last_replayed].sp_delta;
    end
  end

  assign exit_record_o = exit_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar index = 0; index < LoopStream; index++) begin : g_stream_check
    `FLU_ASSERT(StreamInOrder_A,
                (replay_i && lb_entry_valid_i[index]) |-> (lb_entry_i[index].ftq == ftq_inc(
                    stream_ptr_q, (FtqIdxWidth + 1)'(index)
                )))
  end

  `FLU_ASSERT(StreamContiguous_A, ((lb_entry_valid_i + LoopStream'(1)) & lb_entry_valid_i) == '0)
  `FLU_ASSERT(ReplayContiguous_A, ((replay_valid_o + RenameWidth'(1)) & replay_valid_o) == '0)
  `FLU_ASSERT(
      CursorInBody_A,
      replay_i |-> ((body_len_t'(cursor) < body_len_i) && (entry_count_t'(stream_idx_q[0]) < locked_count_i)))
  `FLU_ASSERT(ReplayBaseMatches_A, replay_i |-> (base_q == head_pos_i + ptr_t'(cursor)))
  `FLU_ASSERT(MidEntryStreamKept_A, (replay_i && !at_start_q) |-> !stream_exit[0] || disable_i)
  `FLU_ASSERT(BodyEndsAtEntry_A, replay_i |-> end_mask_i[body_idx_t'(body_len_i-body_len_t'(1))])
  `FLU_ASSERT(
      TakeFinal_A,
      (lb_entry_take_o != '0) |-> (lb_entry_valid_i[0] && lb_entry_i[0].final_end && ((lb_entry_take_o < 2'd2) || (lb_entry_valid_i[1] && lb_entry_i[1].final_end)) && ((lb_entry_take_o < 2'd3) || (lb_entry_valid_i[2] && lb_entry_i[2].final_end))))
  `FLU_ASSERT(ExitAtBoundary_A,
              exit_now |-> ((replay_count == '0) ? at_start_q : end_bit[replay_count-1]))
  `FLU_ASSERT(ReplayWithinStream_A,
              replay_i |-> (entry_of[RenameWidth] <= slot_count_t'(RenameWidth)))

endmodule
