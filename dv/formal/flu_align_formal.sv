// ============================================================================
// flu_align_formal.sv
// Predecode and aligner cut with a predicted-path entry model
// ============================================================================

module flu_align_formal
  import flu_pkg::*;
  import flu_decode_pkg::*;
#(
    // Cycles from a window that closes its entry to the first slot
    parameter int unsigned SlotBound              = 3,
    // Partial flushes drop no entry that has been final
    parameter bit          FinalKept = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry model choices
    input logic     alloc_valid_i,
    input vaddr_t   alloc_pc_i,
    input parcel_t  alloc_end_i,
    input logic     alloc_taken_i,
    input vaddr_t   alloc_target_i,
    input ftq_ptr_t restart_ftq_i,
    input logic     [FtqDepth-1:0] final_set_i,

    // Fetch response choices
    input logic                          fetch_resp_valid_i,
    input logic         [WindowBits-1:0] fetch_data_i,
    input fetch_fault_e                  fetch_fault_i,
    input ic_ref_t                       fetch_ic_i,

    input fetch_flush_t fetch_flush_i,
    input logic         slot_ready_i
);

  `include "flu_formal.svh"

  localparam int unsigned CountWidth = FtqIdxWidth + 1;

  typedef logic [CountWidth-1:0] count_t;

  function automatic count_t distance(ftq_ptr_t from, ftq_ptr_t to);
    return count_t'({to.wrap, to.idx} - {from.wrap, from.idx});
  endfunction

  function automatic ftq_ptr_t advance(ftq_ptr_t ptr, count_t step);
    return ftq_ptr_t'({ptr.wrap, ptr.idx} + step);
  endfunction

  function automatic logic in_span(ftq_ptr_t ptr, ftq_ptr_t low, ftq_ptr_t high);
    return distance(low, ptr) < distance(low, high);
  endfunction

  function automatic vaddr_t window_pc(window_addr_t window, parcel_t parcel);
    return {window, parcel, 1'b0};
  endfunction

  // --------------------------------------------------------------------------
  // Entry model
  // --------------------------------------------------------------------------

  // Entries are allocated on the predicted path: each starts at the next PC
  // of the entry before it, and only the first after a whole flush starts
  // anywhere. A live entry becomes final at any later cycle and stays final.
  // Its fields are the final ones from allocation on, because the aligner
  // reads no field of an entry that is not final. A partial flush drops the
  // entries from its pointer on and the allocation continues after the kept
  // ones.
  typedef struct packed {
    window_addr_t window;
    parcel_t      start;
    parcel_t      end_parcel;
    logic         taken;
    vaddr_t       target;
  } entry_t;

  ftq_ptr_t head_q;
  ftq_ptr_t resp_q;
  ftq_ptr_t tail_q;
  logic     anchored_q;
  vaddr_t   next_pc_q;
  entry_t   entry_q      [FtqDepth];
  logic     [FtqDepth-1:0] final_q;

  logic     flush_all;
  logic     flush_part;
  logic     group_take;
  ftq_ptr_t steered_head;
  ftq_ptr_t head_now;
  ftq_ptr_t resp_now;
  ftq_ptr_t tail_now;
  logic     anchored_now;

  assign flush_all  = fetch_flush_i.valid && fetch_flush_i.all;
  assign flush_part = fetch_flush_i.valid && !fetch_flush_i.all;

  always_comb begin
    head_now     = head_q;
    resp_now     = resp_q;
    tail_now     = tail_q;
    anchored_now = anchored_q;
    if (flush_all) begin
      head_now     = restart_ftq_i;
      resp_now     = restart_ftq_i;
      tail_now     = restart_ftq_i;
      anchored_now = 1'b0;
    end else if (flush_part) begin
      tail_now = fetch_flush_i.from;
      if (!in_span(resp_q, head_q, fetch_flush_i.from)) begin
        resp_now = fetch_flush_i.from;
      end
    end
  end

  entry_t alloc_entry;
  vaddr_t alloc_pc;
  logic   alloc_take;

  // The next PC of a partially flushed queue is that of its youngest kept
  // entry, so it is recomputed from the entry table.
  entry_t last_entry;
  vaddr_t last_next_pc;
  vaddr_t next_pc_now;

  assign last_entry = entry_q[advance(tail_now, count_t'(2*FtqDepth-1)).idx];
  assign last_next_pc = last_entry.taken ? last_entry.target : (window_pc(
      last_entry.window, last_entry.end_parcel
  ) + vaddr_t'(2));
  assign next_pc_now = flush_part ? last_next_pc : next_pc_q;

  assign alloc_pc = anchored_now ? next_pc_now : {alloc_pc_i[VaWidth-1:1], 1'b0};
  assign alloc_take = alloc_valid_i && (distance(head_now, tail_now) < count_t'(FtqDepth));

  always_comb begin
    alloc_entry.window     = alloc_pc[VaWidth-1:WindowLsb];
    alloc_entry.start      = alloc_pc[WindowLsb-1:1];
    alloc_entry.end_parcel = alloc_end_i;
    alloc_entry.taken      = alloc_taken_i;
    alloc_entry.target     = {alloc_target_i[VaWidth-1:1], 1'b0};
  end

  // --------------------------------------------------------------------------
  // Fetch responses
  // --------------------------------------------------------------------------

  logic        resp_ready;
  logic        resp_take;
  fetch_resp_t resp;
  entry_t      resp_entry;

  assign resp_entry = entry_q[resp_now.idx];

  always_comb begin
    resp            = '0;
    resp.ftq        = resp_now;
    resp.window     = resp_entry.window;
    resp.start      = resp_entry.start;
    resp.redirect   = !anchored_q;
    resp.data       = fetch_data_i;
    resp.fault      = fetch_fault_i;
    resp.ic         = fetch_ic_i;
    resp.next_valid = 1'b0;
  end

  assign resp_take = fetch_resp_valid_i && resp_ready;

  // Instruction boundaries of the response, walked from its start parcel or
  // from parcel 1 after a carried first half
  logic                carry_in_q;
  logic                carry_in_now;
  logic [FtqDepth-1:0] carried_q;
  logic                walk_ends_open;
  logic                walk_end_boundary;

  always_comb begin
    int unsigned position;
    position          = carry_in_now ? 1 : int'(resp_entry.start);
    walk_end_boundary = 1'b0;
    walk_ends_open    = 1'b0;
    for (int p = 0; p < Parcels; p++) begin
      if (p == int'(position)) begin
        if (fetch_data_i[16*p+:2] == 2'b11) begin
          position = position + 2;
          if (p == int'(resp_entry.end_parcel) - 1) begin
            walk_end_boundary = 1'b1;
          end
          if (p == Parcels - 1) begin
            walk_ends_open = 1'b1;
          end
        end else begin
          position = position + 1;
          if (p == int'(resp_entry.end_parcel)) begin
            walk_end_boundary = 1'b1;
          end
        end
      end
    end
  end

  // A carry leaves the window when its entry falls through the window end
  // with an open first half. A partial flush that sends fetch back takes the
  // carry of the youngest kept entry.
  logic carry_out;

  assign carry_in_now = flush_all ? 1'b0 : (flush_part && (resp_now != resp_q)) ? carried_q[advance(
      resp_now, count_t'(2*FtqDepth-1)
  ).idx] : carry_in_q;

  assign carry_out = walk_ends_open && !resp_entry.taken
                     && (resp_entry.end_parcel == parcel_t'(Parcels - 1))
                     && (fetch_fault_i == FF_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      resp_q     <= '0;
      tail_q     <= '0;
      anchored_q <= 1'b0;
      next_pc_q  <= '0;
      carry_in_q <= 1'b0;
      carried_q  <= '0;
    end else begin
      head_q <= group_take ? steered_head : head_now;
      resp_q <= resp_take ? advance(resp_now, count_t'(1)) : resp_now;
      tail_q <= alloc_take ? advance(tail_now, count_t'(1)) : tail_now;
      anchored_q <= anchored_now || alloc_take;
      next_pc_q <= alloc_take ? (alloc_entry.taken ? alloc_entry.target : (window_pc(
          alloc_entry.window, alloc_entry.end_parcel
      ) + vaddr_t'(2))) : next_pc_now;
      carry_in_q <= resp_take ? carry_out : carry_in_now;
      if (resp_take) begin
        carried_q[resp_now.idx] <= carry_out;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take) begin
      entry_q[tail_now.idx] <= alloc_entry;
    end
  end

  // Final flags, cleared when a slot is allocated
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
    end else begin
      for (int i = 0; i < FtqDepth; i++) begin
        if (alloc_take && (tail_now.idx == FtqIdxWidth'(i))) begin
          final_q[i] <= 1'b0;
        end else if (final_set_i[i]) begin
          final_q[i] <= 1'b1;
        end
      end
    end
  end

  flu_formal_reset u_formal_reset (
      .clk_i,
      .rst_ni
  );

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------

  logic                         win_valid;
  pd_window_t                   win;
  logic                         win_ready;
  ftq_ptr_t                     info_ptr        [FetchBufWindows];
  ftq_info_t                    info            [FetchBufWindows];
  logic       [DecodeWidth-1:0] slot_valid;
  inst_slot_t                   slot            [    DecodeWidth];
  logic                         carry_out_valid;
  ftq_ptr_t                     carry_out_ftq;

  flu_predecode u_predecode (
      .clk_i,
      .rst_ni,
      .fetch_resp_valid_i(fetch_resp_valid_i),
      .fetch_resp_i      (resp),
      .fetch_resp_ready_o(resp_ready),
      .fetch_flush_i,
      .win_valid_o       (win_valid),
      .win_o             (win),
      .win_ready_i       (win_ready)
  );

  flu_aligner u_aligner (
      .clk_i,
      .rst_ni,
      .win_valid_i      (win_valid),
      .win_i            (win),
      .win_ready_o      (win_ready),
      .align_info_ptr_o (info_ptr),
      .align_info_i     (info),
      .slot_valid_o     (slot_valid),
      .slot_o           (slot),
      .slot_ready_i,
      .carry_out_valid_o(carry_out_valid),
      .carry_out_ftq_o  (carry_out_ftq),
      .fetch_flush_i
  );

  // Read ports: a live entry reads its fields, with final_end set once it is
  // final, and a free one reads final_end clear
  for (genvar port = 0; port < FetchBufWindows; port++) begin : g_info
    entry_t read_entry;
    logic   read_live;

    assign read_entry = entry_q[info_ptr[port].idx];
    assign read_live  = in_span(info_ptr[port], head_q, tail_q);

    always_comb begin
      info[port]            = '0;
      info[port].window     = read_entry.window;
      info[port].start      = offset_t'(read_entry.start);
      info[port].end_parcel = read_entry.end_parcel;
      info[port].final_end  = read_live && final_q[info_ptr[port].idx];
      info[port].taken      = read_entry.taken;
      info[port].target     = read_entry.target;
      info[port].cf         = read_entry.taken ? CF_JUMP : CF_NONE;
    end
  end

  // --------------------------------------------------------------------------
  // Input assumptions
  // --------------------------------------------------------------------------

  // An entry never ends ahead of its start
  `FLU_REQUIRE(EndAfterStart_M, alloc_valid_i -> (alloc_end_i >= alloc_pc[WindowLsb-1:1]))

  // Responses come in entry order for allocated entries, never in a flush
  // cycle, and a not-taken end inside the window is an instruction boundary.
  // An entry that follows a carry starts at parcel 0 of the next window.
  `FLU_REQUIRE(RespAllocated_M, fetch_resp_valid_i -> in_span(resp_now, head_now, tail_now))
  `FLU_REQUIRE(RespNotInFlush_M, fetch_resp_valid_i -> !fetch_flush_i.valid)
  `FLU_REQUIRE(
      RespEndBoundary_M,
      (fetch_resp_valid_i && !resp_entry.taken && (fetch_fault_i == FF_NONE) && (resp_entry.end_parcel != parcel_t'(Parcels - 1))) -> walk_end_boundary)
  `FLU_REQUIRE(CarryStartsWindow_M,
               (fetch_resp_valid_i && carry_in_now) -> (resp_entry.start == '0))
  // A partial flush keeps at least one entry and drops at least one, as an
  // override of a live entry that is not the youngest does. Decode takes no
  // group in a flush cycle.
  `FLU_REQUIRE(PartialFlushInside_M, flush_part -> ((distance(head_q, fetch_flush_i.from
               ) != '0) && in_span(fetch_flush_i.from, head_q, tail_q)))
  `FLU_REQUIRE(NoTakeInFlush_M, fetch_flush_i.valid -> !slot_ready_i)

  // A partial flush drops no entry that is final. The FTQ proves this as
  // PartialFlushKeepsFinal_P from the predictor's timing. The free form of
  // the proof leaves it out.
  logic drops_final;

  always_comb begin
    drops_final = 1'b0;
    for (int k = 0; k < FtqDepth; k++) begin
      if ((count_t'(k) < distance(fetch_flush_i.from, tail_q))
          && final_q[advance(fetch_flush_i.from, count_t'(k)).idx]) begin
        drops_final = 1'b1;
      end
    end
  end

  if (FinalKept) begin : g_final_kept
    `FLU_REQUIRE(FinalKept_M, flush_part -> !drops_final)
  end

  // --------------------------------------------------------------------------
  // Ordering, none lost or duplicated
  // --------------------------------------------------------------------------

  // Each slot of a group taken continues from the slot before it, in the
  // group or in the last group taken: the PC advances by the instruction
  // length within an entry or into a carried instruction, and after an
  // entry end the next entry begins at its own start PC.
  logic                         last_valid_q;
  inst_slot_t                   last_q;

  inst_slot_t                   prev         [DecodeWidth];
  logic                         prev_valid   [DecodeWidth];
  logic       [DecodeWidth-1:0] order_ok;
  logic       [DecodeWidth-1:0] pc_ok;
  assign group_take = slot_valid[0] && slot_ready_i;

  function automatic vaddr_t entry_start_pc(entry_t entry);
    return window_pc(entry.window, entry.start);
  endfunction

  for (genvar s = 0; s < DecodeWidth; s++) begin : g_order
    entry_t own;
    entry_t preceding;
    entry_t successor;
    vaddr_t expect_pc;

    assign own    = entry_q[slot[s].ftq.idx];
    assign preceding = entry_q[advance(slot[s].ftq, count_t'(2 * FtqDepth - 1)).idx];
    assign successor = entry_q[advance(prev[s].ftq, count_t'(1)).idx];

    if (s == 0) begin : g_first
      assign prev[s]       = last_q;
      assign prev_valid[s] = last_valid_q;
    end else begin : g_next
      assign prev[s]       = slot[s-1];
      assign prev_valid[s] = 1'b1;
    end

    // The PC sits at its offset in the owning window, or at the last parcel
    // of the window before for a carried instruction
    assign expect_pc = (slot[s].offset == offset_t'(-1)) ? window_pc(
        preceding.window, parcel_t'(Parcels - 1)
    ) : window_pc(
        own.window, slot[s].offset[ParcelWidth-1:0]
    );

    always_comb begin
      pc_ok[s]    = (slot[s].pc == expect_pc);
      order_ok[s] = 1'b1;
      if (prev_valid[s]) begin
        if (prev[s].entry_end) begin
          // An entry whose only instruction is carried leaves no slot of
          // its own, and the carried slot names the entry after it
          order_ok[s] = (slot[s].pc == entry_start_pc(successor)) &&
              ((slot[s].ftq == advance(prev[s].ftq, count_t'(1))) ||
               ((slot[s].ftq == advance(prev[s].ftq, count_t'(2))) &&
                (slot[s].offset == offset_t'(-1))));
        end else begin
          order_ok[s] = (slot[s].pc == prev[s].pc + (prev[s].rvc ? vaddr_t'(2) : vaddr_t'(4)))
                        && ((slot[s].ftq == prev[s].ftq)
                            || ((slot[s].ftq == advance(prev[s].ftq, count_t'(1))) &&
              (slot[s].offset == offset_t'(-1))));
        end
        if (prev[s].fault != FF_NONE) begin
          order_ok[s] = 1'b0;
        end
      end
    end

    `FLU_PROVE(SlotInOrder_P, (group_take && slot_valid[s]) -> order_ok[s])
    `FLU_PROVE(SlotPcAtOffset_P, (group_take && slot_valid[s]) -> pc_ok[s])
  end

  // Entries whose last slot was taken are freed
  always_comb begin
    steered_head = head_now;
    for (int s = 0; s < DecodeWidth; s++) begin
      if (slot_valid[s] && slot[s].entry_end) begin
        steered_head = advance(slot[s].ftq, count_t'(1));
      end
    end
  end

  // Last slot of the group taken
  inst_slot_t group_last;

  always_comb begin
    group_last = slot[0];
    for (int s = 1; s < DecodeWidth; s++) begin
      if (slot_valid[s]) begin
        group_last = slot[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else if (flush_all) begin
      last_valid_q <= 1'b0;
    end else if (group_take) begin
      last_valid_q <= 1'b1;
    end else if (flush_part && !in_span(last_q.ftq, head_q, fetch_flush_i.from)) begin
      last_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_take) begin
      last_q <= group_last;
    end
  end

  `FLU_PROVE(SlotsContiguous_P, (slot_valid & (slot_valid + 1'b1)) == '0)

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------

  // A window that closes its entry (no open half at its end) leads to a slot
  // within SlotBound cycles while decode is ready, nothing is flushed and
  // every answered entry is final. After a fault slot the aligner delivers
  // nothing until a whole flush, so no window is owed a slot in that time.
  localparam int unsigned WaitWidth = $clog2(SlotBound + 2);

  logic                 owed_q;
  logic [WaitWidth-1:0] wait_q;
  logic                 answered_final;
  logic                 fault_taken;
  logic                 halted_q;

  always_comb begin
    fault_taken = 1'b0;
    for (int s = 0; s < DecodeWidth; s++) begin
      if (group_take && slot_valid[s] && (slot[s].fault != FF_NONE)) begin
        fault_taken = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (flush_all) begin
      halted_q <= 1'b0;
    end else if (fault_taken) begin
      halted_q <= 1'b1;
    end
  end

  always_comb begin
    answered_final = 1'b1;
    for (int k = 0; k < FtqDepth; k++) begin
      if ((count_t'(k) < distance(head_q, resp_q))
          && !final_q[advance(head_q, count_t'(k)).idx]) begin
        answered_final = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
      wait_q <= '0;
    end else if (halted_q || fault_taken) begin
      owed_q <= 1'b0;
      wait_q <= '0;
    end else if (fetch_flush_i.valid || group_take || !slot_ready_i) begin
      owed_q <= resp_take && !carry_out && !fetch_flush_i.valid;
      wait_q <= '0;
    end else if (!answered_final) begin
      owed_q <= owed_q || (resp_take && !carry_out);
      wait_q <= '0;
    end else begin
      owed_q <= owed_q || (resp_take && !carry_out);
      if ((owed_q || (resp_take && !carry_out)) && (wait_q <= WaitWidth'(SlotBound))) begin
        wait_q <= wait_q + WaitWidth'(1);
      end
    end
  end

  `FLU_PROVE(SlotWithinBound_P, wait_q <= WaitWidth'(SlotBound))

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------

  `FLU_REACH(CarriedSlot_R, group_take && (slot[0].offset == offset_t'(-1)) && last_valid_q)
  `FLU_REACH(TwoEntriesInGroup_R, group_take && slot_valid[1] && (slot[1].ftq != slot[0].ftq))
  `FLU_REACH(FaultSlot_R, group_take && (slot[0].fault != FF_NONE))

endmodule
