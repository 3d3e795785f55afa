// ============================================================================
// flu_uop_queue_replay.sv
// Loop-buffer replay cursor and group select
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
    input logic     start_i,
    input logic     load_i,
    input logic     disable_i,
    input logic     setup_ftq_valid_i,
    input ftq_ptr_t setup_ftq_i,

    // --------------------------------------------------------------------------
    // Locked body
    // --------------------------------------------------------------------------
    input  lb_locked_t                      locked_row_i  [TableBanks],
    input  lb_locked_t                      locked_head_i [ TableHead],
    input  logic       [   LoopEntries-1:0] after_empty_i,
    input  lb_locked_t                      pick_i,
    output logic       [LoopEntryWidth-1:0] pick_idx_o,
    output logic       [LoopEntryWidth-1:0] stream_base_o,
    input  logic       [  LoopEntryWidth:0] locked_count_i,
    input logic       [LoopLenWidth-1:0] body_len_i,
    input logic       [ LoopMaxUops-1:0] end_mask_i,
    input logic       [ LoopMaxUops-1:0] lead_mask_i,
    input logic       [    PtrWidth-1:0] head_pos_i,
    input logic       [    PtrWidth-1:0] head_pos_next_i,

    // --------------------------------------------------------------------------
    // Queue load
    // --------------------------------------------------------------------------
    output logic     [RenameWidth-1:0] replay_valid_o,
    output logic     [    BankLog-1:0] replay_bank_o    [ RenameWidth],
    output logic     [RenameWidth-1:0] replay_port_b_o,
    output ftq_ptr_t                   replay_ftq_o     [ RenameWidth],
    output logic     [   PtrWidth-1:0] replay_base_o,
    output logic     [ UqRowWidth-1:0] replay_row_next_o[DeliverWidth],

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

  // Group slots with the position after them, and all positions the next
  // group can start from
  localparam int unsigned Slots = RenameWidth + 1;
  localparam int unsigned Positions = 2 * RenameWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [UqRowWidth-1:0] row_t;
  typedef logic [LoopUopWidth-1:0] body_idx_t;
  typedef logic [LoopLenWidth-1:0] body_len_t;
  typedef logic [2:0] slot_count_t;

  // Stream entries before a position, at most two for each position
  typedef logic [4:0] position_entry_t;

  // Stream entries that the loaded slots of a group start, one-hot by count
  function automatic logic [LoopStream:0] started_by_load(
      logic [RenameWidth:0] loaded, logic [RenameWidth:0] in_cursor,
      position_entry_t stream_of[RenameWidth+1]);
    logic [LoopStream:0] started;
    started    = '0;
    started[0] = loaded[0];
    for (int last = 0; last < RenameWidth; last++) begin
      for (int entries = 0; entries <= LoopStream; entries++) begin
        if (loaded[last+1] && (in_cursor[last] ? (entries == 0) :
            (stream_of[last] + position_entry_t'(1) == position_entry_t'(entries)))) begin
          started[entries] = 1'b1;
        end
      end
    end
    return started;
  endfunction

  function automatic body_idx_t next_offset(body_idx_t value, body_len_t length);
    return (body_len_t'(value) + body_len_t'(1) == length) ? '0 : value + body_idx_t'(1);
  endfunction

  // Stream entries of up to twelve group positions
  function automatic position_entry_t count_ones(logic [15:0] bits);
    logic [1:0] pair[8];
    logic [2:0] quad[4];
    logic [3:0] half[2];
    for (int index = 0; index < 8; index++) begin
      pair[index] = {1'b0, bits[2*index]} + {1'b0, bits[2*index+1]};
    end
    for (int index = 0; index < 4; index++) begin
      quad[index] = {1'b0, pair[2*index]} + {1'b0, pair[2*index+1]};
    end
    for (int index = 0; index < 2; index++) begin
      half[index] = {1'b0, quad[2*index]} + {1'b0, quad[2*index+1]};
    end
    return {1'b0, half[0]} + {1'b0, half[1]};
  endfunction

  // --------------------------------------------------------------------------
  // Registered group
  // --------------------------------------------------------------------------

  // Every per-slot value of a group is formed in the cycle before it, so
  // that the loads and the FTQ reads of the PC rebuild start at flops
  body_idx_t                   offset_q    [      Slots];
  logic                        long_body_q;
  body_idx_t                   wrap_dist_q;
  slot_count_t                 repeat_idx_q[RenameWidth];
  logic            [Slots-1:0] end_q;
  logic            [Slots-1:0] lead_q;
  position_entry_t             entry_of_q  [      Slots];
  ftq_ptr_t                    ftq_q       [RenameWidth];
  logic                        at_start_q;
  ptr_t                        base_q;

  // The lock pulse cycle sets the group up again from the finished masks,
  // and the stream starts after it
  logic                        run;

  assign run = replay_i && !start_i;

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------

  slot_count_t                 repeat_idx  [RenameWidth];
  body_idx_t                   first_offset[      Slots];
  logic            [Slots-1:0] first_end;
  logic            [Slots-1:0] first_lead;
  position_entry_t             first_entry [      Slots];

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

  always_comb begin
    first_offset[0] = '0;
    for (int slot = 1; slot < Slots; slot++) begin
      first_offset[slot] = next_offset(first_offset[slot-1], body_len_i);
    end
    for (int slot = 0; slot < Slots; slot++) begin
      first_end[slot]  = end_mask_i[first_offset[slot]];
      first_lead[slot] = lead_mask_i[first_offset[slot]];
    end
    first_entry[0] = position_entry_t'(first_lead[0]);
    for (int slot = 1; slot < Slots; slot++) begin
      first_entry[slot] = first_entry[slot-1] + position_entry_t'(first_end[slot-1]) +
                          position_entry_t'(first_lead[slot]);
    end
  end

  // --------------------------------------------------------------------------
  // Stream compare
  // --------------------------------------------------------------------------

  logic        [LoopStream:0] taken;
  logic        [LoopStream:0] stream_ok;
  logic        [LoopStream:0] stream_exit;
  slot_count_t                first_bad;
  ftq_ptr_t                   stream_ptr;
  logic                       exit_now;

  flu_uop_queue_stream u_stream (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .run_i            (run),
      .load_i           (load_i),
      .disable_i        (disable_i),
      .taken_i          (taken),
      .exit_i           (exit_now),
      .setup_ftq_valid_i(setup_ftq_valid_i),
      .setup_ftq_i      (setup_ftq_i),
      .locked_row_i     (locked_row_i),
      .locked_head_i    (locked_head_i),
      .after_empty_i    (after_empty_i),
      .pick_i           (pick_i),
      .pick_idx_o       (pick_idx_o),
      .stream_base_o    (stream_base_o),
      .locked_count_i   (locked_count_i),
      .lb_entry_valid_i (lb_entry_valid_i),
      .lb_entry_i       (lb_entry_i),
      .stream_ok_o      (stream_ok),
      .stream_exit_o    (stream_exit),
      .first_bad_o      (first_bad),
      .stream_ptr_o     (stream_ptr),
      .exit_record_o    (exit_record_o)
  );

  // --------------------------------------------------------------------------
  // Replay group
  // --------------------------------------------------------------------------

  // A slot belongs to entry entry_of_q, counted from the cursor's entry. An
  // entry without uops is counted at the first uop after it. The FTQ entry
  // is taken with the first uop of its entry loaded, and an entry without
  // uops with the first uop after it, so inside an entry the stream starts
  // at the entry after the cursor's and the cursor's own slots need no
  // compare. The stream compare is late, so every pick below is a one-hot
  // select of values formed from registers.
  logic            [LoopStream-1:0] ok_upto;
  logic            [     Slots-1:0] valid_ext;
  logic            [     Slots-1:0] loaded;
  logic                             mid_entry;
  logic            [     Slots-1:0] in_cursor;
  position_entry_t                  stream_of   [     Slots];
  logic            [  LoopStream:0] reach;
  ftq_ptr_t                         cursor_ptr;

  assign mid_entry = !at_start_q;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_stream_of
    assign in_cursor[slot] = mid_entry && (entry_of_q[slot] == '0);
    assign stream_of[slot] = entry_of_q[slot] - position_entry_t'(mid_entry);
  end

  // The group reaches stream entry k when the position after it lies there
  for (genvar index = 0; index <= LoopStream; index++) begin : g_reach
    assign reach[index] = entry_of_q[RenameWidth] >= position_entry_t'(index) +
                                                     position_entry_t'(mid_entry);
  end

  assign cursor_ptr = mid_entry ? ftq_inc(stream_ptr, '1) : stream_ptr;

  // Stream entries started by the group. The last loaded slot lies in the
  // last stream entry that holds a slot and compares equal, and an entry
  // without uops before it is started with it. The count is taken from the
  // compare and the slots' registered entries alone, so that the take and
  // the stream's next state do not wait for the loaded count.
  logic [LoopStream-1:0] has_slot;
  logic [LoopStream-1:0] hit;

  always_comb begin
    has_slot = '0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      for (int index = 0; index < LoopStream; index++) begin
        if (!in_cursor[slot] && (stream_of[slot] == position_entry_t'(index))) begin
          has_slot[index] = 1'b1;
        end
      end
    end
  end

  assign hit = {LoopStream{run}} & has_slot & ok_upto;

  always_comb begin
    begin
      logic ok;
      ok = 1'b1;
      for (int index = 0; index < LoopStream; index++) begin
        ok             = ok && stream_ok[index];
        ok_upto[index] = ok;
      end
    end

    valid_ext = '0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      valid_ext[slot] = run && in_cursor[slot];
      for (int index = 0; index < LoopStream; index++) begin
        if (!in_cursor[slot] && (stream_of[slot] == position_entry_t'(index))) begin
          valid_ext[slot] = run && ok_upto[index];
        end
      end
    end

    // Loaded slot count, one-hot
    loaded[0] = !valid_ext[0];
    for (int count = 1; count < Slots; count++) begin
      loaded[count] = valid_ext[count-1] && !valid_ext[count];
    end

    exit_now = run && load_i && stream_exit[first_bad[1:0]] && reach[first_bad[1:0]];
  end

  assign replay_valid_o = valid_ext[RenameWidth-1:0];

  // The first differing stream entry is at most LoopStream
  logic unused_first_bad;
  assign unused_first_bad = first_bad[2];

  // --------------------------------------------------------------------------
  // Next group
  // --------------------------------------------------------------------------

  body_idx_t                       ahead       [  Positions];
  logic            [Positions-1:0] end_ahead;
  logic            [Positions-1:0] lead_ahead;
  position_entry_t                 ones_ahead  [  Positions];
  position_entry_t                 finished_at [      Slots];
  ftq_ptr_t                        ftq_after;
  ftq_ptr_t                        ftq_ahead   [Positions-1];
  body_idx_t                       wrap_dist_at[      Slots];

  // Offsets, entry ends and entry counts of every position the next group
  // can start from. A body longer than a group wraps at most once in the
  // next group, and a shorter one repeats within the current offsets. The
  // long body reads the masks and the short one takes the bits of the
  // current slots, so that the body length picks only the results.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      ahead[slot]      = offset_q[slot];
      end_ahead[slot]  = end_q[slot];
      lead_ahead[slot] = lead_q[slot];
      ones_ahead[slot] = '0;
    end
    for (int slot = Slots; slot < Positions; slot++) begin
      body_idx_t step;
      body_idx_t long_offset;
      body_idx_t short_offset;
      logic      short_end;
      logic      short_lead;
      step = body_idx_t'(slot - RenameWidth);
      long_offset  = (step > wrap_dist_q) ? step - wrap_dist_q - body_idx_t'(1) :
                                            offset_q[RenameWidth] + step;
      short_offset = offset_q[0];
      short_end = end_q[0];
      short_lead = lead_q[0];
      for (int index = 1; index < Slots; index++) begin
        if (repeat_idx_q[slot-Slots] == slot_count_t'(index)) begin
          short_offset = offset_q[index];
          short_end    = end_q[index];
          short_lead   = lead_q[index];
        end
      end
      ahead[slot]      = long_body_q ? long_offset : short_offset;
      end_ahead[slot]  = long_body_q ? end_mask_i[long_offset] : short_end;
      lead_ahead[slot] = long_body_q ? lead_mask_i[long_offset] : short_lead;
    end

    // Entries between the position after the group and each later one
    for (int slot = Slots; slot < Positions; slot++) begin
      logic [15:0] bits;
      bits = '0;
      for (int index = RenameWidth; index < slot; index++) begin
        bits[index-RenameWidth] = end_ahead[index];
      end
      for (int index = Slots; index <= slot; index++) begin
        bits[index] = lead_ahead[index];
      end
      ones_ahead[slot] = count_ones(bits);
    end

    ftq_after = ftq_inc(cursor_ptr, (FtqIdxWidth + 1)'(entry_of_q[RenameWidth]));
    for (int slot = 0; slot < Positions - 1; slot++) begin
      if (slot < Slots) begin
        ftq_ahead[slot] = ftq_inc(cursor_ptr, (FtqIdxWidth + 1)'(entry_of_q[slot]));
      end else begin
        ftq_ahead[slot] = ftq_inc(ftq_after, (FtqIdxWidth + 1)'(ones_ahead[slot]));
      end
    end

    // Entries finished before each position, which rebase the next group
    for (int count = 0; count < Slots; count++) begin
      finished_at[count] = entry_of_q[count] - position_entry_t'(lead_q[count]);
    end

    // Uops after the position after the group up to the body end
    wrap_dist_at[0] = wrap_dist_q;
    for (int count = 1; count < Slots; count++) begin
      if (body_idx_t'(count) <= wrap_dist_q) begin
        wrap_dist_at[count] = wrap_dist_q - body_idx_t'(count);
      end else begin
        wrap_dist_at[count] = body_idx_t'(body_len_i + body_len_t'(wrap_dist_q) -
                                          body_len_t'(count));
      end
    end
  end

  // Storage position and port A rows of every position the cursor can move
  // to, so that port A's address needs no add after the read pointer select
  ptr_t cursor_pos[Slots];
  row_t cursor_row[Slots][DeliverWidth];
  row_t head_row[DeliverWidth];

  for (genvar slot = 0; slot < Slots; slot++) begin : g_cursor_pos
    assign cursor_pos[slot] = head_pos_i + ptr_t'(offset_q[slot]);
    for (genvar bank = 0; bank < DeliverWidth; bank++) begin : g_row
      assign cursor_row[slot][bank] = bank_row(cursor_pos[slot], BankLog'(bank));
    end
  end

  for (genvar bank = 0; bank < DeliverWidth; bank++) begin : g_head_row
    assign head_row[bank] = bank_row(head_pos_next_i, BankLog'(bank));
  end

  // Picks by the loaded uop count and the taken entry count, one-hot
  logic            [      1:0] take;
  logic                        last_end;
  body_idx_t                   next_offset_q  [       Slots];
  body_idx_t                   next_wrap_dist;
  logic            [Slots-1:0] next_end;
  logic            [Slots-1:0] next_lead;
  position_entry_t             next_entry     [       Slots];
  ftq_ptr_t                    next_ftq       [ RenameWidth];
  ptr_t                        next_base;
  row_t                        next_row       [DeliverWidth];

  always_comb begin
    taken[0] = !(|hit);
    for (int entries = 1; entries <= LoopStream; entries++) begin
      taken[entries] = hit[entries-1];
      for (int later = entries; later < LoopStream; later++) begin
        taken[entries] = taken[entries] && !hit[later];
      end
    end
    take = '0;
    for (int entries = 1; entries <= LoopStream; entries++) begin
      take = take | ({2{taken[entries]}} & 2'(entries));
    end

    last_end       = loaded[0] && at_start_q;
    next_offset_q  = '{default: '0};
    next_wrap_dist = '0;
    next_end       = '0;
    next_lead      = '0;
    next_entry     = '{default: '0};
    next_ftq       = '{default: '0};
    next_base      = '0;
    next_row       = '{default: '0};
    for (int count = 0; count < Slots; count++) begin
      if (count != 0) begin
        last_end = last_end || (loaded[count] && end_q[count-1]);
      end
      for (int slot = 0; slot < Slots; slot++) begin
        next_offset_q[slot] |= {LoopUopWidth{loaded[count]}} & ahead[slot+count];
        next_end[slot] |= loaded[count] && end_ahead[slot+count];
        next_lead[slot] |= loaded[count] && lead_ahead[slot+count];
        if (slot + count < Slots) begin
          next_entry[slot] |= {$bits(position_entry_t) {loaded[count]}} &
              (entry_of_q[slot+count] - finished_at[count]);
        end else begin
          next_entry[slot] |= {$bits(position_entry_t) {loaded[count]}} &
              ((entry_of_q[RenameWidth] - finished_at[count]) + ones_ahead[slot+count]);
        end
      end
      for (int slot = 0; slot < RenameWidth; slot++) begin
        next_ftq[slot] |= {$bits(ftq_ptr_t) {loaded[count]}} & ftq_ahead[slot+count];
      end
      next_wrap_dist |= {LoopUopWidth{loaded[count]}} & wrap_dist_at[count];
      next_base |= {PtrWidth{loaded[count]}} & cursor_pos[count];
      for (int bank = 0; bank < DeliverWidth; bank++) begin
        next_row[bank] |= {UqRowWidth{loaded[count]}} & cursor_row[count][bank];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q     <= '{default: '0};
      long_body_q  <= 1'b0;
      wrap_dist_q  <= '0;
      repeat_idx_q <= '{default: '0};
      end_q        <= '0;
      lead_q       <= '0;
      entry_of_q   <= '{default: '0};
      at_start_q   <= 1'b1;
      base_q       <= '0;
    end else if (!run) begin
      offset_q     <= first_offset;
      long_body_q  <= body_len_i > body_len_t'(RenameWidth);
      wrap_dist_q  <= body_idx_t'(body_len_i - body_len_t'(Slots));
      repeat_idx_q <= repeat_idx;
      end_q        <= first_end;
      lead_q       <= first_lead;
      entry_of_q   <= first_entry;
      at_start_q   <= 1'b1;
      base_q       <= head_pos_next_i;
    end else if (load_i) begin
      offset_q    <= next_offset_q;
      wrap_dist_q <= next_wrap_dist;
      end_q       <= next_end;
      lead_q      <= next_lead;
      entry_of_q  <= next_entry;
      at_start_q  <= last_end;
      base_q      <= next_base;
    end
  end

  // Payload is qualified by the state
  always_ff @(posedge clk_i) begin
    if (!run) begin
      for (int slot = 0; slot < RenameWidth; slot++) begin
        ftq_q[slot] <= ftq_inc(stream_ptr, (FtqIdxWidth + 1)'(first_entry[slot]));
      end
    end else if (load_i) begin
      ftq_q <= next_ftq;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  // The queue registers port A's rows of the next cycle, from the cursor
  // or the queue head, so the read needs no select
  always_comb begin
    replay_row_next_o = head_row;
    if (run) begin
      replay_row_next_o = load_i ? next_row : cursor_row[0];
    end
  end

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_replay
    assign replay_bank_o[slot]   = head_pos_i[BankLog-1:0] + offset_q[slot][BankLog-1:0];
    assign replay_port_b_o[slot] = offset_q[slot] < offset_q[0];
    assign replay_ftq_o[slot]    = ftq_q[slot];
  end

  assign replay_base_o   = base_q;
  assign lb_entry_take_o = (run && load_i) ? take : 2'd0;
  assign exit_o          = exit_now;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar slot = 0; slot < Slots; slot++) begin : g_group_check
    `FLU_ASSERT(GroupBitsMatch_A,
                run |-> (end_q[slot] == end_mask_i[offset_q[slot]]) &&
                        (lead_q[slot] == lead_mask_i[offset_q[slot]]))
    if (slot == 0) begin : g_first
      `FLU_ASSERT(GroupEntryMatches_A,
                  run |-> (entry_of_q[slot] == position_entry_t'(lead_q[slot])))
    end else begin : g_rest
      `FLU_ASSERT(GroupEntryMatches_A,
                  run |-> (entry_of_q[slot] == entry_of_q[slot-1] + position_entry_t'(
                      end_q[slot-1]
                  ) + position_entry_t'(lead_q[slot])))
    end
    if (slot < RenameWidth) begin : g_ftq
      `FLU_ASSERT(
          ReplayFtqMatches_A,
          run |-> (ftq_q[slot] == ftq_inc(cursor_ptr, (FtqIdxWidth + 1)'(entry_of_q[slot]))))
    end
  end

  `FLU_ASSERT(ReplayContiguous_A, ((replay_valid_o + RenameWidth'(1)) & replay_valid_o) == '0)
  `FLU_ASSERT(CursorInBody_A, replay_i |-> (body_len_t'(offset_q[0]) < body_len_i))
  `FLU_ASSERT(ReplayBaseMatches_A, replay_i |-> (base_q == head_pos_i + ptr_t'(offset_q[0])))
  `FLU_ASSERT(
      WrapDistMatches_A,
      (run && long_body_q) |-> (body_len_t'(wrap_dist_q) == body_len_i - body_len_t'(1) - body_len_t'(offset_q[RenameWidth])))
  `FLU_ASSERT(TakeMatchesLoad_A, taken == started_by_load(loaded, in_cursor, stream_of))
  `FLU_ASSERT(BodyEndsAtEntry_A, replay_i |-> end_mask_i[body_idx_t'(body_len_i-body_len_t'(1))])
  `FLU_ASSERT(LoadedOneHot_A, $onehot(loaded))
  `FLU_ASSERT(
      TakeFinal_A,
      (lb_entry_take_o != '0) |-> (lb_entry_valid_i[0] && lb_entry_i[0].final_end && ((lb_entry_take_o < 2'd2) || (lb_entry_valid_i[1] && lb_entry_i[1].final_end)) && ((lb_entry_take_o < 2'd3) || (lb_entry_valid_i[2] && lb_entry_i[2].final_end))))
  `FLU_ASSERT(ExitAtBoundary_A, exit_now |-> last_end)
  `FLU_ASSERT(ReplayWithinStream_A,
              run |-> (entry_of_q[RenameWidth] <= position_entry_t'(2 * RenameWidth + 1)))

endmodule
