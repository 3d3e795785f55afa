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
    input logic     start_i,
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
    input logic       [ LoopMaxUops-1:0] lead_mask_i,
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

  // Group slots with the position after them, all positions the next group
  // can start from, and the stream entries the next stream can start from
  localparam int unsigned Slots = RenameWidth + 1;
  localparam int unsigned Positions = 2 * RenameWidth + 1;
  localparam int unsigned StreamAhead = 2 * LoopStream;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [UqRowWidth-1:0] row_t;
  typedef logic [LoopEntryWidth-1:0] entry_idx_t;
  typedef logic [LoopEntryWidth:0] entry_count_t;
  typedef logic [LoopUopWidth-1:0] body_idx_t;
  typedef logic [LoopLenWidth-1:0] body_len_t;
  typedef logic [2:0] slot_count_t;

  // Stream entries before a position, at most two for each position
  typedef logic [4:0] position_entry_t;

  // A stream entry is a locked entry or the entry without uops before it
  typedef struct packed {
    entry_idx_t idx;
    logic       empty;
  } stream_item_t;

  typedef struct packed {
    lb_window_t window;
    logic       carry_out;
  } expect_t;

  function automatic body_idx_t next_offset(body_idx_t value, body_len_t length);
    return (body_len_t'(value) + body_len_t'(1) == length) ? '0 : value + body_idx_t'(1);
  endfunction

  function automatic entry_idx_t next_idx(entry_idx_t value, entry_count_t count);
    return (entry_count_t'(value) + entry_count_t'(1) == count) ? '0 : value + entry_idx_t'(1);
  endfunction

  function automatic stream_item_t next_item(stream_item_t item, logic [LoopEntries-1:0] after_empty,
                                             entry_count_t count);
    stream_item_t next;
    next.idx   = item.empty ? item.idx : next_idx(item.idx, count);
    next.empty = !item.empty && after_empty[next.idx];
    return next;
  endfunction

  function automatic expect_t expect_of(lb_locked_t entry, logic empty);
    expect_t value;
    value.window    = empty ? empty_window(entry.window.window) : entry.window;
    value.carry_out = empty || entry.carry_out;
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Registered group
  // --------------------------------------------------------------------------

  // Every per-slot value of a group is formed in the cycle before it, so
  // that the loads and the FTQ reads of the PC rebuild start at flops
  body_idx_t                    offset_q     [    Slots];
  logic                         long_body_q;
  slot_count_t                  repeat_idx_q [RenameWidth];
  logic            [Slots-1:0]  end_q;
  logic            [Slots-1:0]  lead_q;
  position_entry_t              entry_of_q   [    Slots];
  ftq_ptr_t                     ftq_q        [RenameWidth];
  stream_item_t                 item_q       [ LoopStream];
  expect_t                      expect_q     [ LoopStream];
  stream_item_t                 prev_item_q;
  logic                         prev_carry_q;
  ftq_ptr_t                     stream_ptr_q;
  logic                         at_start_q;
  ptr_t                         base_q;
  row_t                         base_row_q   [DeliverWidth];

  // The lock pulse cycle sets the group up again from the finished masks,
  // and the stream starts after it
  logic                         run;
  logic [LoopEntries-1:0]       after_empty;

  assign run = replay_i && !start_i;

  for (genvar index = 0; index < LoopEntries; index++) begin : g_after_empty
    assign after_empty[index] = locked_i[index].after_empty;
  end

  // --------------------------------------------------------------------------
  // Set-up
  // --------------------------------------------------------------------------

  slot_count_t     repeat_idx   [RenameWidth];
  body_idx_t       first_offset [      Slots];
  logic [Slots-1:0] first_end;
  logic [Slots-1:0] first_lead;
  position_entry_t first_entry  [      Slots];
  stream_item_t    first_item   [ LoopStream];
  expect_t         first_expect [ LoopStream];
  entry_idx_t      closing_idx;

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

    first_item[0].idx   = '0;
    first_item[0].empty = after_empty[0];
    for (int index = 1; index < LoopStream; index++) begin
      first_item[index] = next_item(first_item[index-1], after_empty, locked_count_i);
    end
    for (int index = 0; index < LoopStream; index++) begin
      first_expect[index] = expect_of(locked_i[first_item[index].idx], first_item[index].empty);
    end
  end

  assign closing_idx = entry_idx_t'(locked_count_i - entry_count_t'(1));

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
  logic [  LoopStream:0] stream_ok;
  logic [  LoopStream:0] stream_exit;

  for (genvar index = 0; index < LoopStream; index++) begin : g_stream
    logic stop;
    logic same;

    assign carry[index] = expect_q[index].carry_out;
    if (index == 0) begin : g_first
      assign carry_before[index] = prev_carry_q;
    end else begin : g_rest
      assign carry_before[index] = carry[index-1];
    end

    assign stop = disable_i && ((index != 0) || at_start_q) && !carry_before[index];
    assign same = (lb_entry_i[index].window == expect_q[index].window.window) &&
                  (lb_entry_i[index].start == expect_q[index].window.start) &&
                  (lb_entry_i[index].end_parcel == expect_q[index].window.end_parcel) &&
                  (lb_entry_i[index].taken == expect_q[index].window.taken) &&
                  (lb_entry_i[index].target == expect_q[index].window.target);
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

  // A slot belongs to stream entry entry_of_q. An entry without uops is
  // counted at the first uop after it and taken with that uop. The stream
  // compare is late, so every pick below is a one-hot select of values
  // formed from registers.
  logic [  LoopStream-1:0] ok_upto;
  logic [       Slots-1:0] valid_ext;
  logic [       Slots-1:0] loaded;
  slot_count_t             first_bad;
  logic                    exit_now;

  always_comb begin
    ok_upto[0] = stream_ok[0];
    for (int index = 1; index < LoopStream; index++) begin
      ok_upto[index] = ok_upto[index-1] && stream_ok[index];
    end

    first_bad = slot_count_t'(LoopStream);
    for (int index = LoopStream - 1; index >= 0; index--) begin
      if (!stream_ok[index]) begin
        first_bad = slot_count_t'(index);
      end
    end

    valid_ext = '0;
    for (int slot = 0; slot < RenameWidth; slot++) begin
      for (int index = 0; index < LoopStream; index++) begin
        if (entry_of_q[slot] == position_entry_t'(index)) begin
          valid_ext[slot] = run && ok_upto[index];
        end
      end
    end

    // Loaded slot count, one-hot
    loaded[0] = !valid_ext[0];
    for (int count = 1; count < Slots; count++) begin
      loaded[count] = valid_ext[count-1] && !valid_ext[count];
    end

    exit_now = run && load_i && stream_exit[first_bad[1:0]] &&
               (entry_of_q[RenameWidth] >= position_entry_t'(first_bad));
  end

  assign replay_valid_o = valid_ext[RenameWidth-1:0];

  // --------------------------------------------------------------------------
  // Next group
  // --------------------------------------------------------------------------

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

  body_idx_t            ahead       [  Positions];
  logic [Positions-1:0] end_ahead;
  logic [Positions-1:0] lead_ahead;
  position_entry_t      entry_ahead [  Positions];
  position_entry_t      ones_ahead  [  Positions];
  position_entry_t      taken_at    [      Slots];
  ftq_ptr_t             ftq_after;
  ftq_ptr_t             ftq_ahead   [Positions-1];

  // Offsets, entry ends and entry counts of every position the next group
  // can start from. A body longer than a group wraps at most once in the
  // next group, and a shorter one repeats within the current offsets.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      ahead[slot]       = offset_q[slot];
      end_ahead[slot]   = end_q[slot];
      lead_ahead[slot]  = lead_q[slot];
      entry_ahead[slot] = entry_of_q[slot];
    end
    // The long body reads the masks, and the short one takes the bits of
    // the current slots, so that the body length picks only the results
    for (int slot = Slots; slot < Positions; slot++) begin
      body_len_t sum;
      body_idx_t long_offset;
      body_idx_t short_offset;
      logic      short_end;
      logic      short_lead;
      sum          = body_len_t'(offset_q[RenameWidth]) + body_len_t'(slot - RenameWidth);
      long_offset  = (sum >= body_len_i) ? body_idx_t'(sum - body_len_i) : body_idx_t'(sum);
      short_offset = offset_q[0];
      short_end    = end_q[0];
      short_lead   = lead_q[0];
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
    for (int slot = 0; slot < Positions; slot++) begin
      ones_ahead[slot] = '0;
    end
    for (int slot = Slots; slot < Positions; slot++) begin
      logic [15:0] bits;
      bits = '0;
      for (int index = RenameWidth; index < slot; index++) begin
        bits[index-RenameWidth] = end_ahead[index];
      end
      for (int index = Slots; index <= slot; index++) begin
        bits[index] = lead_ahead[index];
      end
      ones_ahead[slot]  = count_ones(bits);
      entry_ahead[slot] = entry_of_q[RenameWidth] + ones_ahead[slot];
    end

    // Positions past the group add their few entries to the pointer of the
    // position after it
    ftq_after = ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(entry_of_q[RenameWidth]));
    for (int slot = 0; slot < Positions - 1; slot++) begin
      if (slot < Slots) begin
        ftq_ahead[slot] = ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(entry_of_q[slot]));
      end else begin
        ftq_ahead[slot] = ftq_inc(ftq_after, (FtqIdxWidth + 1)'(ones_ahead[slot]));
      end
    end
    for (int count = 0; count < Slots; count++) begin
      taken_at[count] = entry_ahead[count] - position_entry_t'(lead_ahead[count]);
    end
  end

  // The three stream entries after the current ones, from the locked
  // entries that can follow the last of them, read side by side
  entry_idx_t                  follow_idx  [LoopStream+1];
  logic       [LoopStream:0]   follow_lead;
  lb_locked_t                  follow_entry[LoopStream+1];
  stream_item_t                item_ahead  [StreamAhead];
  expect_t                     expect_ahead[StreamAhead];

  always_comb begin
    logic [1:0] walk;
    logic       walk_empty;

    follow_idx[0] = item_q[LoopStream-1].idx;
    for (int index = 1; index <= LoopStream; index++) begin
      follow_idx[index] = next_idx(follow_idx[index-1], locked_count_i);
    end
    for (int index = 0; index <= LoopStream; index++) begin
      follow_lead[index]  = after_empty[follow_idx[index]];
      follow_entry[index] = locked_i[follow_idx[index]];
    end

    for (int index = 0; index < LoopStream; index++) begin
      item_ahead[index]   = item_q[index];
      expect_ahead[index] = expect_q[index];
    end
    walk       = '0;
    walk_empty = item_q[LoopStream-1].empty;
    for (int index = LoopStream; index < StreamAhead; index++) begin
      if (walk_empty) begin
        walk_empty = 1'b0;
      end else begin
        walk       = walk + 2'd1;
        walk_empty = follow_lead[walk];
      end
      item_ahead[index].idx   = follow_idx[walk];
      item_ahead[index].empty = walk_empty;
      expect_ahead[index]     = expect_of(follow_entry[walk], walk_empty);
    end
  end

  // Storage position and port A rows of every position the cursor can move
  // to, so that port A's address needs no add after the read pointer select
  ptr_t cursor_pos[Slots];
  row_t cursor_row[Slots] [DeliverWidth];
  row_t head_row  [DeliverWidth];

  for (genvar slot = 0; slot < Slots; slot++) begin : g_cursor_pos
    assign cursor_pos[slot] = head_pos_i + ptr_t'(offset_q[slot]);
    for (genvar bank = 0; bank < DeliverWidth; bank++) begin : g_row
      assign cursor_row[slot][bank] = bank_row(cursor_pos[slot], BankLog'(bank));
    end
  end

  for (genvar bank = 0; bank < DeliverWidth; bank++) begin : g_head_row
    assign head_row[bank] = bank_row(head_pos_next_i, BankLog'(bank));
  end

  // Picks by the loaded uop count and by the taken entry count, one-hot
  logic [LoopStream:0] taken;
  logic [       1:0] take;
  logic              last_end;
  body_idx_t         next_offset_q [      Slots];
  logic [Slots-1:0]  next_end;
  logic [Slots-1:0]  next_lead;
  position_entry_t   next_entry    [      Slots];
  ftq_ptr_t          next_ftq      [RenameWidth];
  ptr_t              next_base;
  row_t              next_row      [DeliverWidth];
  stream_item_t      next_items    [ LoopStream];
  expect_t           next_expect   [ LoopStream];
  stream_item_t      next_prev;
  logic              next_prev_carry;
  ftq_ptr_t          next_stream_ptr;

  always_comb begin
    taken = '0;
    for (int count = 0; count < Slots; count++) begin
      for (int entries = 0; entries <= LoopStream; entries++) begin
        if (taken_at[count] == position_entry_t'(entries)) begin
          taken[entries] = taken[entries] || loaded[count];
        end
      end
    end
    take = '0;
    for (int entries = 1; entries <= LoopStream; entries++) begin
      take = take | ({2{taken[entries]}} & 2'(entries));
    end

    last_end      = loaded[0] && at_start_q;
    next_offset_q = '{default: '0};
    next_end      = '0;
    next_lead     = '0;
    next_entry    = '{default: '0};
    next_ftq      = '{default: '0};
    next_base     = '0;
    next_row      = '{default: '0};
    for (int count = 0; count < Slots; count++) begin
      if (count != 0) begin
        last_end = last_end || (loaded[count] && end_q[count-1]);
      end
      for (int slot = 0; slot < Slots; slot++) begin
        next_offset_q[slot] |= {LoopUopWidth{loaded[count]}} & ahead[slot+count];
        next_end[slot]      |= loaded[count] && end_ahead[slot+count];
        next_lead[slot]     |= loaded[count] && lead_ahead[slot+count];
        if (slot + count < Slots) begin
          next_entry[slot] |= {$bits(position_entry_t){loaded[count]}} &
                              (entry_of_q[slot+count] - taken_at[count]);
        end else begin
          next_entry[slot] |= {$bits(position_entry_t){loaded[count]}} &
                              ((entry_of_q[RenameWidth] - taken_at[count]) + ones_ahead[slot+count]);
        end
      end
      for (int slot = 0; slot < RenameWidth; slot++) begin
        next_ftq[slot] |= {$bits(ftq_ptr_t){loaded[count]}} & ftq_ahead[slot+count];
      end
      next_base |= {PtrWidth{loaded[count]}} & cursor_pos[count];
      for (int bank = 0; bank < DeliverWidth; bank++) begin
        next_row[bank] |= {UqRowWidth{loaded[count]}} & cursor_row[count][bank];
      end
    end

    next_items      = '{default: '0};
    next_expect     = '{default: '0};
    next_prev       = taken[0] ? prev_item_q : '0;
    next_prev_carry = taken[0] && prev_carry_q;
    next_stream_ptr = '0;
    for (int entries = 0; entries <= LoopStream; entries++) begin
      for (int index = 0; index < LoopStream; index++) begin
        next_items[index]  |= {$bits(stream_item_t){taken[entries]}} & item_ahead[index+entries];
        next_expect[index] |= {$bits(expect_t){taken[entries]}} & expect_ahead[index+entries];
      end
      if (entries != 0) begin
        next_prev       |= {$bits(stream_item_t){taken[entries]}} & item_ahead[entries-1];
        next_prev_carry |= taken[entries] && expect_ahead[entries-1].carry_out;
      end
      next_stream_ptr |= {$bits(ftq_ptr_t){taken[entries]}} &
                         ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(entries));
    end
  end
  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q     <= '{default: '0};
      long_body_q  <= 1'b0;
      repeat_idx_q <= '{default: '0};
      end_q        <= '0;
      lead_q       <= '0;
      entry_of_q   <= '{default: '0};
      item_q       <= '{default: '0};
      prev_item_q  <= '0;
      prev_carry_q <= 1'b0;
      at_start_q   <= 1'b1;
      base_q       <= '0;
      base_row_q   <= '{default: '0};
    end else if (!run) begin
      offset_q     <= first_offset;
      long_body_q  <= body_len_i > body_len_t'(RenameWidth);
      repeat_idx_q <= repeat_idx;
      end_q        <= first_end;
      lead_q       <= first_lead;
      entry_of_q   <= first_entry;
      item_q       <= first_item;
      prev_item_q  <= '{idx: closing_idx, empty: 1'b0};
      prev_carry_q <= locked_i[closing_idx].carry_out;
      at_start_q   <= 1'b1;
      base_q       <= head_pos_next_i;
      base_row_q   <= head_row;
    end else if (load_i) begin
      offset_q     <= next_offset_q;
      end_q        <= next_end;
      lead_q       <= next_lead;
      entry_of_q   <= next_entry;
      item_q       <= next_items;
      prev_item_q  <= next_prev;
      prev_carry_q <= next_prev_carry;
      base_q       <= next_base;
      base_row_q   <= next_row;
      at_start_q   <= last_end;
    end
  end

  // Payload registers are qualified by the state
  lb_exit_t     exit_q;
  stream_item_t last_item;

  always_comb begin
    last_item = prev_item_q;
    for (int index = 1; index <= LoopStream; index++) begin
      if (first_bad == slot_count_t'(index)) begin
        last_item = item_q[index-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!run) begin
      expect_q <= first_expect;
      for (int slot = 0; slot < RenameWidth; slot++) begin
        ftq_q[slot] <= ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(first_entry[slot]));
      end
    end else if (load_i) begin
      expect_q <= next_expect;
      ftq_q    <= next_ftq;
    end

    if (setup_ftq_valid_i) begin
      stream_ptr_q <= setup_ftq_i;
    end else if (run && load_i) begin
      stream_ptr_q <= next_stream_ptr;
    end

    if (exit_now) begin
      exit_q.ftq       <= ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(first_bad));
      exit_q.carry_out <= last_item.empty || locked_i[last_item.idx].carry_out;
      exit_q.vstate    <= locked_i[last_item.idx].vstate;
      exit_q.sp_delta  <= locked_i[last_item.idx].sp_delta;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  for (genvar slot = 0; slot < RenameWidth; slot++) begin : g_replay
    assign replay_bank_o[slot]   = head_pos_i[BankLog-1:0] + offset_q[slot][BankLog-1:0];
    assign replay_port_b_o[slot] = offset_q[slot] < offset_q[0];
    assign replay_ftq_o[slot]    = ftq_q[slot];
  end

  assign replay_base_o   = base_q;
  assign replay_row_o    = base_row_q;
  assign lb_entry_take_o = (run && load_i) ? take : 2'd0;
  assign exit_o          = exit_now;
  assign exit_record_o   = exit_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar index = 0; index < LoopStream; index++) begin : g_stream_check
    `FLU_ASSERT(StreamInOrder_A,
                (run && lb_entry_valid_i[index]) |-> (lb_entry_i[index].ftq == ftq_inc(
                    stream_ptr_q, (FtqIdxWidth + 1)'(index)
                )))
    `FLU_ASSERT(StreamExpectMatches_A,
                run |-> (expect_q[index] == expect_of(
                    locked_i[item_q[index].idx], item_q[index].empty
                )))
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_group_check
    `FLU_ASSERT(GroupBitsMatch_A,
                run |-> (end_q[slot] == end_mask_i[offset_q[slot]]) &&
                        (lead_q[slot] == lead_mask_i[offset_q[slot]]))
    if (slot == 0) begin : g_first
      `FLU_ASSERT(GroupEntryMatches_A, run |-> (entry_of_q[slot] == position_entry_t'(lead_q[slot])))
    end else begin : g_rest
      `FLU_ASSERT(GroupEntryMatches_A,
                  run |-> (entry_of_q[slot] == entry_of_q[slot-1] + position_entry_t'(
                      end_q[slot-1]
                  ) + position_entry_t'(lead_q[slot])))
    end
    if (slot < RenameWidth) begin : g_ftq
      `FLU_ASSERT(ReplayFtqMatches_A,
                  run |-> (ftq_q[slot] == ftq_inc(
                      stream_ptr_q, (FtqIdxWidth + 1)'(entry_of_q[slot])
                  )))
    end
  end

  `FLU_ASSERT(StreamContiguous_A, ((lb_entry_valid_i + LoopStream'(1)) & lb_entry_valid_i) == '0)
  `FLU_ASSERT(ReplayContiguous_A, ((replay_valid_o + RenameWidth'(1)) & replay_valid_o) == '0)
  `FLU_ASSERT(
      CursorInBody_A,
      replay_i |-> ((body_len_t'(offset_q[0]) < body_len_i) && (entry_count_t'(item_q[0].idx) < locked_count_i)))
  `FLU_ASSERT(ReplayBaseMatches_A, replay_i |-> (base_q == head_pos_i + ptr_t'(offset_q[0])))
  `FLU_ASSERT(MidEntryStreamKept_A, (run && !at_start_q) |-> !stream_exit[0] || disable_i)
  `FLU_ASSERT(BodyEndsAtEntry_A, replay_i |-> end_mask_i[body_idx_t'(body_len_i-body_len_t'(1))])
  `FLU_ASSERT(LoadedOneHot_A, $onehot(loaded))
  `FLU_ASSERT(TakeInStream_A, (run && load_i) |-> $onehot(taken))
  `FLU_ASSERT(
      TakeFinal_A,
      (lb_entry_take_o != '0) |-> (lb_entry_valid_i[0] && lb_entry_i[0].final_end && ((lb_entry_take_o < 2'd2) || (lb_entry_valid_i[1] && lb_entry_i[1].final_end)) && ((lb_entry_take_o < 2'd3) || (lb_entry_valid_i[2] && lb_entry_i[2].final_end))))
  `FLU_ASSERT(ExitAtBoundary_A, exit_now |-> last_end)
  `FLU_ASSERT(ReplayWithinStream_A,
              run |-> (entry_of_q[RenameWidth] <= position_entry_t'(2 * RenameWidth + 1)))

endmodule
