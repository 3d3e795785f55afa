// ============================================================================
// flu_uop_queue_stream.sv
// Loop-buffer stream compare and exit record
// ============================================================================

module flu_uop_queue_stream
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Control
    // --------------------------------------------------------------------------
    input logic                    run_i,
    input logic                    load_i,
    input logic                    disable_i,
    input logic     [LoopStream:0] taken_i,
    input logic                    exit_i,
    input logic                    setup_ftq_valid_i,
    input ftq_ptr_t                setup_ftq_i,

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

    // --------------------------------------------------------------------------
    // FTQ stream
    // --------------------------------------------------------------------------
    input logic      [LoopStream-1:0] lb_entry_valid_i,
    input lb_entry_t                  lb_entry_i      [LoopStream],

    // --------------------------------------------------------------------------
    // Compare results and exit
    // --------------------------------------------------------------------------
    output logic     [LoopStream:0] stream_ok_o,
    output logic     [LoopStream:0] stream_exit_o,
    output logic     [         2:0] first_bad_o,
    output ftq_ptr_t                stream_ptr_o,
    output lb_exit_t                exit_record_o
);

  `include "flu_assert.svh"

  localparam int unsigned StreamAhead = 2 * LoopStream;

  typedef logic [LoopEntryWidth-1:0] entry_idx_t;
  typedef logic [LoopEntryWidth:0] entry_count_t;
  typedef logic [2:0] slot_count_t;

  // A stream entry is a locked entry or the entry without uops before it
  typedef struct packed {
    entry_idx_t idx;
    logic       empty;
  } stream_item_t;

  typedef struct packed {
    lb_window_t window;
    logic       carry_out;
  } expect_t;

  function automatic entry_idx_t next_idx(entry_idx_t value, entry_count_t count);
    return (entry_count_t'(value) + entry_count_t'(1) == count) ? '0 : value + entry_idx_t'(1);
  endfunction

  function automatic stream_item_t next_item(
      stream_item_t item, logic [LoopEntries-1:0] after_empty, entry_count_t count);
    stream_item_t next;
    next.idx   = item.empty ? item.idx : next_idx(item.idx, count);
    next.empty = !item.empty && after_empty[next.idx];
    return next;
  endfunction

  function automatic expect_t expect_of(lb_window_t window, logic carry_out, logic empty);
    expect_t value;
    value.window    = empty ? empty_window(window.window) : window;
    value.carry_out = empty || carry_out;
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Stream entries
  // --------------------------------------------------------------------------

  // The locked entries of the next three stream entries and the fields they
  // must show are held in registers, so that the compare starts at flops
  stream_item_t                   item_q       [LoopStream];
  expect_t                        expect_q     [LoopStream];
  stream_item_t                   prev_item_q;
  logic                           prev_carry_q;
  ftq_ptr_t                       stream_ptr_q;
  logic         [LoopEntries-1:0] after_empty;

  assign after_empty = after_empty_i;

  // First three after the lock
  stream_item_t first_item  [LoopStream];
  expect_t      first_expect[LoopStream];
  entry_idx_t   closing_idx;

  always_comb begin
    first_item[0].idx   = '0;
    first_item[0].empty = after_empty[0];
    for (int index = 1; index < LoopStream; index++) begin
      first_item[index] = next_item(first_item[index-1], after_empty, locked_count_i);
    end
    // The first three lie within the first three entries
    for (int index = 0; index < LoopStream; index++) begin
      lb_window_t first_window;
      logic       first_carry;
      first_window = locked_head_i[0].window;
      first_carry  = locked_head_i[0].carry_out;
      for (int head = 1; head < TableHead; head++) begin
        if (first_item[index].idx == entry_idx_t'(head)) begin
          first_window = locked_head_i[head].window;
          first_carry  = locked_head_i[head].carry_out;
        end
      end
      first_expect[index] = expect_of(first_window, first_carry, first_item[index].empty);
    end
  end

  assign closing_idx = entry_idx_t'(locked_count_i - entry_count_t'(1));

  // The three after the current ones, from the locked entries that can
  // follow the last of them. These are read by rows from the last one, and
  // from the first entries once the body wraps, which it can do twice.
  entry_idx_t                  follow_idx    [LoopStream+1];
  logic         [LoopStream:0] follow_wrapped;
  logic         [LoopStream:0] follow_lead;
  lb_locked_t                  follow_entry  [LoopStream+1];
  expect_t                     follow_full   [LoopStream+1];
  expect_t                     follow_empty  [LoopStream+1];
  stream_item_t                item_ahead    [ StreamAhead];
  expect_t                     expect_ahead  [ StreamAhead];

  assign stream_base_o = item_q[LoopStream-1].idx;

  always_comb begin
    logic [1:0] walk;
    logic       walk_empty;
    logic       wrapped;

    follow_idx[0] = item_q[LoopStream-1].idx;
    wrapped       = 1'b0;
    for (int index = 0; index <= LoopStream; index++) begin
      if (index != 0) begin
        follow_idx[index] = next_idx(follow_idx[index-1], locked_count_i);
        wrapped           = wrapped || (follow_idx[index] == '0);
      end
      follow_wrapped[index] = wrapped;
    end
    // Before a wrap the bank is the base's plus the step, which keeps the
    // index walk off the row select. Both expected forms of each entry are
    // formed before the walk picks one.
    for (int index = 0; index <= LoopStream; index++) begin
      follow_lead[index]  = after_empty[follow_idx[index]];
      follow_entry[index] = locked_row_i[$clog2(TableBanks)'(follow_idx[0]) +
                                         $clog2(TableBanks)'(index)];
      if (follow_wrapped[index]) begin
        for (int head = 0; head < TableHead; head++) begin
          if (follow_idx[index] == entry_idx_t'(head)) begin
            follow_entry[index] = locked_head_i[head];
          end
        end
      end
      follow_full[index]  = expect_of(follow_entry[index].window, follow_entry[index].carry_out,
                                      1'b0);
      follow_empty[index] = expect_of(follow_entry[index].window, follow_entry[index].carry_out,
                                      1'b1);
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
      item_ahead[index].idx = follow_idx[walk];
      item_ahead[index].empty = walk_empty;
      expect_ahead[index] = walk_empty ? follow_empty[walk] : follow_full[walk];
    end
  end

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------

  // The paths cannot restart inside a straddling instruction, so the replay
  // never ends after an entry with a carry-out. Such an entry is replayed
  // only once the entry after it is known to be replayed too. The stream
  // starts after every entry with a loaded uop, so none of its entries is
  // partly replayed.
  logic [LoopStream-1:0] carry;
  logic [LoopStream-1:0] carry_before;
  logic [LoopStream-1:0] raw_ok;
  logic [LoopStream-1:0] raw_exit;

  for (genvar index = 0; index < LoopStream; index++) begin : g_stream
    logic stop;
    logic same;

    assign carry[index] = expect_q[index].carry_out;
    if (index == 0) begin : g_first
      assign carry_before[index] = prev_carry_q;
    end else begin : g_rest
      assign carry_before[index] = carry[index-1];
    end

    assign stop = disable_i && !carry_before[index];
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
    stream_ok_o[LoopStream]   = 1'b0;
    stream_exit_o[LoopStream] = 1'b0;
    for (int index = LoopStream - 1; index >= 0; index--) begin
      stream_ok_o[index] = raw_ok[index] && (!carry[index] || stream_ok_o[index+1]);
      stream_exit_o[index] = raw_exit[index] ||
                             (raw_ok[index] && carry[index] && stream_exit_o[index+1]);
    end

    first_bad_o = slot_count_t'(LoopStream);
    for (int index = LoopStream - 1; index >= 0; index--) begin
      if (!stream_ok_o[index]) begin
        first_bad_o = slot_count_t'(index);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  // Picks by the taken entry count, one-hot
  stream_item_t next_items      [LoopStream];
  expect_t      next_expect     [LoopStream];
  stream_item_t next_prev;
  logic         next_prev_carry;
  ftq_ptr_t     next_stream_ptr;

  always_comb begin
    next_items      = '{default: '0};
    next_expect     = '{default: '0};
    next_prev       = taken_i[0] ? prev_item_q : '0;
    next_prev_carry = taken_i[0] && prev_carry_q;
    next_stream_ptr = '0;
    for (int entries = 0; entries <= LoopStream; entries++) begin
      for (int index = 0; index < LoopStream; index++) begin
        next_items[index] |= {$bits(stream_item_t) {taken_i[entries]}} & item_ahead[index+entries];
        next_expect[index] |= {$bits(expect_t) {taken_i[entries]}} & expect_ahead[index+entries];
      end
      if (entries != 0) begin
        next_prev |= {$bits(stream_item_t) {taken_i[entries]}} & item_ahead[entries-1];
        next_prev_carry |= taken_i[entries] && expect_ahead[entries-1].carry_out;
      end
      next_stream_ptr |= {$bits(
          ftq_ptr_t
      ) {taken_i[entries]}} & ftq_inc(
          stream_ptr_q, (FtqIdxWidth + 1)'(entries)
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_q       <= '{default: '0};
      prev_item_q  <= '0;
      prev_carry_q <= 1'b0;
    end else if (!run_i) begin
      item_q       <= first_item;
      prev_item_q  <= '{idx: closing_idx, empty: 1'b0};
      prev_carry_q <= pick_i.carry_out;
    end else if (load_i) begin
      item_q       <= next_items;
      prev_item_q  <= next_prev;
      prev_carry_q <= next_prev_carry;
    end
  end

  // Payload registers are qualified by the state
  lb_exit_t     exit_q;
  stream_item_t last_item;

  // One read of the locked entries, the closing entry at the set-up and the
  // last replayed entry for the exit record
  assign pick_idx_o = run_i ? last_item.idx : closing_idx;

  logic unused_pick;
  assign unused_pick = ^{pick_i.window, pick_i.after_empty};

  always_comb begin
    last_item = prev_item_q;
    for (int index = 1; index <= LoopStream; index++) begin
      if (first_bad_o == slot_count_t'(index)) begin
        last_item = item_q[index-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!run_i) begin
      expect_q <= first_expect;
    end else if (load_i) begin
      expect_q <= next_expect;
    end

    if (setup_ftq_valid_i) begin
      stream_ptr_q <= setup_ftq_i;
    end else if (run_i && load_i) begin
      stream_ptr_q <= next_stream_ptr;
    end

    if (exit_i) begin
      exit_q.ftq       <= ftq_inc(stream_ptr_q, (FtqIdxWidth + 1)'(first_bad_o));
      exit_q.carry_out <= last_item.empty || pick_i.carry_out;
      exit_q.vstate    <= pick_i.vstate;
      exit_q.sp_delta  <= pick_i.sp_delta;
    end
  end

  assign stream_ptr_o  = stream_ptr_q;
  assign exit_record_o = exit_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar index = 0; index < LoopStream; index++) begin : g_stream_check
    `FLU_ASSERT(StreamInOrder_A,
                (run_i && lb_entry_valid_i[index]) |-> (lb_entry_i[index].ftq == ftq_inc(
                    stream_ptr_q, (FtqIdxWidth + 1)'(index)
                )))
  end

  `FLU_ASSERT(StreamExpectMatches_A,
              run_i |-> (expect_q[LoopStream-1] == expect_of(
                  follow_entry[0].window, follow_entry[0].carry_out, item_q[LoopStream-1].empty
              )))
  `FLU_ASSERT(StreamContiguous_A, ((lb_entry_valid_i + LoopStream'(1)) & lb_entry_valid_i) == '0)
  `FLU_ASSERT(StreamInBody_A, run_i |-> (entry_count_t'(item_q[0].idx) < locked_count_i))
  `FLU_ASSERT(TakeInStream_A, (run_i && load_i) |-> $onehot(taken_i))
  `FLU_ASSERT(CarriedStreamKept_A, (run_i && prev_carry_q) |-> !stream_exit_o[0])

endmodule
