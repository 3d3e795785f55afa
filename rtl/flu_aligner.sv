// ============================================================================
// flu_aligner.sv
// Fetch buffer and six-wide instruction steering
// ============================================================================

module flu_aligner
  import flu_pkg::*;
  import flu_decode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Predecode
    input  logic       win_valid_i,
    input  pd_window_t win_i,
    output logic       win_ready_o,

    // FTQ entry read
    output ftq_ptr_t  align_info_ptr_o[FetchBufWindows],
    input  ftq_info_t align_info_i    [FetchBufWindows],

    // Decode
    output logic       [DecodeWidth-1:0] slot_valid_o,
    output inst_slot_t                   slot_o      [DecodeWidth],
    input  logic                         slot_ready_i,

    // Window that ends with an open first half, for the carry-out flag
    output logic     carry_out_valid_o,
    output ftq_ptr_t carry_out_ftq_o,

    input fetch_flush_t fetch_flush_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // Steering looks at the head window and the one after it. Fetch delivers
  // one window per cycle, so two windows a cycle keep up with it. Read ports
  // 2 and 3 follow the buffer but are not used.
  localparam int unsigned ViewWindows = 2;
  localparam int unsigned Candidates = 2 * Parcels + 1;
  localparam int unsigned Carried = Parcels;
  localparam int unsigned CountWidth = $clog2(DecodeWidth + 1);
  localparam int unsigned BufIdxWidth = $clog2(FetchBufWindows);


  localparam int unsigned CountStates = AlignCountStates;
  localparam logic [CountStates-1:0] CountZero = CountStates'(1);
  localparam logic [CountStates-1:0] CountOne = CountStates'(2);

  ftq_info_t unused_info[FetchBufWindows-ViewWindows];
  cf_type_e unused_head_cf;
  cf_type_e unused_next_cf;

  for (genvar i = ViewWindows; i < FetchBufWindows; i++) begin : g_unused_info
    assign unused_info[i-ViewWindows] = align_info_i[i];
  end

  // --------------------------------------------------------------------------
  // Fetch buffer
  // --------------------------------------------------------------------------

  pd_window_t                       buffer_q   [FetchBufWindows];
  logic       [    BufIdxWidth-1:0] head_q;
  logic       [    BufIdxWidth-1:0] head_d;
  logic       [      BufIdxWidth:0] count_q;
  logic       [      BufIdxWidth:0] count_d;
  logic                             write;
  logic       [    BufIdxWidth-1:0] write_idx;

  pd_window_t                       head_win;
  pd_window_t                       next_win;
  logic                             head_valid;
  logic                             next_valid;

  // The head pointer is also kept one-hot, so that the windows and counts it
  // selects come through an AND-OR from a register instead of a decoded mux
  logic       [FetchBufWindows-1:0] head_sel_q;
  logic       [FetchBufWindows-1:0] head_sel_d;
  logic       [FetchBufWindows-1:0] view_sel   [FetchBufWindows];

  function automatic logic [FetchBufWindows-1:0] rotate(logic [FetchBufWindows-1:0] sel,
                                                        int unsigned by);
    return (sel << by) | (sel >> (FetchBufWindows - by));
  endfunction

  for (genvar i = 0; i < FetchBufWindows; i++) begin : g_view_sel
    assign view_sel[i] = rotate(head_sel_q, i);
  end

  always_comb begin
    head_win = '0;
    next_win = '0;
    for (int slot = 0; slot < FetchBufWindows; slot++) begin
      head_win |= {$bits(pd_window_t) {view_sel[0][slot]}} & buffer_q[slot];
      next_win |= {$bits(pd_window_t) {view_sel[1][slot]}} & buffer_q[slot];
    end
  end

  assign head_valid  = (count_q != '0);
  assign next_valid  = (count_q > 1);

  assign win_ready_o = (count_q < (BufIdxWidth + 1)'(FetchBufWindows));
  assign write       = win_valid_i && win_ready_o;

  // --------------------------------------------------------------------------
  // Entry information
  // --------------------------------------------------------------------------

  ftq_ptr_t  head_ftq_next;
  ftq_info_t head_info;
  ftq_info_t next_info;
  logic      next_follows;

  assign head_ftq_next = ftq_inc(head_win.ftq, (FtqIdxWidth + 1)'(1));
  assign next_follows  = next_valid && (next_win.ftq == head_ftq_next);

  // The read pointers are registered from the next buffer state so that the
  // FTQ read starts at a flop. Without a second window, port 1 reads the
  // entry after the head for a carried instruction.
  ftq_ptr_t info_ptr_q[FetchBufWindows];
  ftq_ptr_t info_ptr_d[FetchBufWindows];

  assign align_info_ptr_o = info_ptr_q;

  assign head_info        = align_info_i[0];
  assign next_info        = align_info_i[1];
  assign unused_head_cf   = head_info.cf;
  assign unused_next_cf   = next_info.cf;

  // --------------------------------------------------------------------------
  // Steering state
  // --------------------------------------------------------------------------

  logic     [        Parcels-1:0] used_q;
  logic     [        Parcels-1:0] used_d;
  logic                           carry_q;
  logic                           carry_d;
  ftq_ptr_t                       carry_ftq_q;
  ftq_ptr_t                       carry_ftq_d;
  logic                           halt_q;
  logic                           halt_d;
  ftq_ptr_t                       halt_ftq_q;
  ftq_ptr_t                       halt_ftq_d;

  logic     [    DecodeWidth-1:0] slot_valid_q;
  logic                           out_ready;
  logic     [FetchBufWindows-1:0] survives;
  logic                           head_survives;
  logic                           next_survives;

  assign out_ready = !slot_valid_q[0] || slot_ready_i;

  // A partial flush keeps steering the windows older than its first dropped
  // entry, so that a BP2 override right after a redirect costs no cycle
  always_comb begin
    for (int i = 0; i < FetchBufWindows; i++) begin
      ftq_ptr_t view_ftq;
      view_ftq = '0;
      for (int slot = 0; slot < FetchBufWindows; slot++) begin
        view_ftq |= {$bits(ftq_ptr_t) {view_sel[i][slot]}} & buffer_q[slot].ftq;
      end
      survives[i] = ftq_older(view_ftq, fetch_flush_i.from);
    end
  end

  assign head_survives = !fetch_flush_i.valid || (!fetch_flush_i.all && survives[0]);
  assign next_survives = head_survives && (!fetch_flush_i.valid || survives[1]);

  // --------------------------------------------------------------------------
  // Head window candidates
  // --------------------------------------------------------------------------

  logic               head_final;
  logic               head_carry;
  logic [Parcels-1:0] head_all;
  logic               head_open;
  logic               head_straddle;
  logic               head_faulted;
  logic [Parcels-1:0] head_cand;

  // Steering leaves the flush out. A window that a flush drops is taken off
  // the picks and the retirement at their ends, so that the flush compare
  // stays off the slot select. The used mask needs no such cut, because the
  // buffer is in FTQ order and a dropped head or next window leaves no
  // window to which the mask would apply.
  assign head_final   = head_valid && head_info.final_end && !halt_q;
  assign head_carry   = carry_q && (head_win.ftq == carry_ftq_q);
  assign head_faulted = (head_win.fault != FF_NONE);

  // Candidates of the head window before the entry information, from
  // registers alone
  logic [Parcels-1:0] head_base;

  assign head_base = (head_carry ? head_win.mask_carry : head_win.mask_start) & ~used_q;

  always_comb begin
    head_all = head_base & mask_up_to(head_info.end_parcel);
    if (!head_final) head_all = '0;
  end

  // An open first half at a predicted-taken end has no second half on the
  // predicted path. It stays a candidate, marked end_split, so that decode
  // cuts the entry ahead of it and refetches from its address.
  assign head_open = head_all[Parcels-1] && head_win.is32[Parcels-1];
  assign head_straddle = head_open && !head_info.taken && !head_faulted &&
                         (head_win.next_valid || next_follows || !next_valid);

  assign head_cand = head_faulted ? mask_lowest(
      head_all
  ) : (head_all & ~(Parcels'(head_open && !head_info.taken) << (Parcels - 1)));

  // --------------------------------------------------------------------------
  // Carried instruction
  // --------------------------------------------------------------------------

  logic                carried_ready;
  logic         [15:0] carried_high;
  fetch_fault_e        carried_fault;
  logic                carried_next_page;
  logic                carried_end;

  assign carried_ready = head_straddle && (head_win.next_valid || next_follows) &&
                         next_info.final_end;
  assign carried_high = head_win.next_valid ? head_win.next_parcel : next_win.parcels[0];
  assign carried_fault = head_win.next_valid ? head_win.next_fault : next_win.fault;
  assign carried_next_page = (carried_fault != FF_NONE) && (&head_win.window[PageWindowBits-1:0]);
  assign carried_end = (next_info.end_parcel == '0);

  // --------------------------------------------------------------------------
  // Next window candidates
  // --------------------------------------------------------------------------

  logic               next_enter;
  logic [Parcels-1:0] next_all;
  logic               next_open;
  logic               next_faulted;
  logic [Parcels-1:0] next_cand;

  assign next_faulted = (next_win.fault != FF_NONE);
  assign next_enter   = head_final && !head_faulted && next_valid &&
                        next_info.final_end &&
                        (!head_straddle || (carried_ready && next_follows &&
                                            carried_fault == FF_NONE));

  always_comb begin
    next_all = head_straddle ? next_win.mask_carry : next_win.mask_start;
    next_all &= mask_up_to(next_info.end_parcel);
    if (!next_enter) next_all = '0;
  end

  assign next_open = next_all[Parcels-1] && next_win.is32[Parcels-1];
  assign next_cand = next_faulted ? mask_lowest(
      next_all
  ) : (next_all & ~(Parcels'(next_open && !next_info.taken) << (Parcels - 1)));

  // --------------------------------------------------------------------------
  // Candidate slots
  // --------------------------------------------------------------------------

  logic [Candidates-1:0] cand;

  assign cand = {next_cand, carried_ready, head_cand};

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------

  // Counts saturate one above the decode width, so that a count also tells
  // whether every candidate it covers fits
  function automatic logic [CountStates-1:0] count_add(logic [CountStates-1:0] a,
                                                       logic [CountStates-1:0] b);
    logic [CountStates-1:0] sum;
    sum = '0;
    for (int i = 0; i < CountStates; i++) begin
      for (int j = 0; j < CountStates; j++) begin
        if (i + j >= CountStates - 1) begin
          sum[CountStates-1] |= a[i] & b[j];
        end else begin
          sum[i+j] |= a[i] & b[j];
        end
      end
    end
    return sum;
  endfunction

  // Fewer candidates than the decode width, and no more than it
  function automatic logic count_below(logic [CountStates-1:0] count);
    return (count[CountStates-1:DecodeWidth] == '0) && (count[DecodeWidth-1:0] != '0);
  endfunction

  function automatic logic count_fits(logic [CountStates-1:0] count);
    return !count[CountStates-1] && (count[CountStates-2:0] != '0);
  endfunction

  function automatic logic [CountWidth-1:0] sat_add(logic [CountWidth-1:0] a,
                                                    logic [CountWidth-1:0] b);
    logic [CountWidth:0] sum;
    sum = a + b;
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // A candidate's place is the number of candidates before it, capped at the
  // decode width. The entry information only drops candidates after the
  // entry end, the last one, or all but the first of a faulted window, so
  // within a window the count is taken from the buffer masks before the
  // entry read. The read then only picks a window total and adds it. The
  // head counts are formed for every buffer slot and picked by the head
  // pointer afterwards, which keeps the window select off the count.
  localparam int unsigned MaskLevels = $clog2(Parcels);
  localparam int unsigned NextCarryMask = FetchBufWindows;
  localparam int unsigned NextStartMask = FetchBufWindows + 1;
  localparam int unsigned BaseMasks = FetchBufWindows + 2;

  logic [        Parcels-1:0]                  base_mask    [BaseMasks];
  logic [        Parcels-1:0][CountStates-1:0] base_incl    [BaseMasks];
  logic [        Parcels-1:0][CountStates-1:0] head_incl;

  // Carry match of every buffer slot, registered from the next state. The
  // carry pointer can only move to the entry after the head, so both
  // compares are made before the retirement picks one.
  logic [FetchBufWindows-1:0]                  slot_carry_q;
  logic [FetchBufWindows-1:0]                  slot_carry_d;
  logic                                        carry_moves;
  logic                                        head_done;
  logic                                        next_done;

  assign carry_moves = head_done && !next_done;

  always_comb begin
    for (int slot = 0; slot < FetchBufWindows; slot++) begin
      ftq_ptr_t slot_ftq;
      slot_ftq = (write && (write_idx == BufIdxWidth'(slot))) ? win_i.ftq : buffer_q[slot].ftq;
      slot_carry_d[slot] = carry_d && (carry_moves ? (slot_ftq == head_ftq_next) :
                                                     (slot_ftq == carry_ftq_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_carry_q <= '0;
    end else begin
      slot_carry_q <= slot_carry_d;
    end
  end

  for (genvar slot = 0; slot < FetchBufWindows; slot++) begin : g_slot_mask
    assign base_mask[slot] =
        (slot_carry_q[slot] ? buffer_q[slot].mask_carry : buffer_q[slot].mask_start) &
        ~used_q;
  end

  assign base_mask[NextCarryMask] = next_win.mask_carry;
  assign base_mask[NextStartMask] = next_win.mask_start;
  always_comb begin
    head_incl = '0;
    for (int slot = 0; slot < FetchBufWindows; slot++) begin
      head_incl |= {$bits(head_incl) {view_sel[0][slot]}} & base_incl[slot];
    end
  end

  for (genvar m = 0; m < BaseMasks; m++) begin : g_mask
    for (genvar level = 0; level <= MaskLevels; level++) begin : g_level
      logic [Parcels-1:0][CountStates-1:0] prefix;

      for (genvar i = 0; i < Parcels; i++) begin : g_bit
        if (level == 0) begin : g_leaf
          assign prefix[i] = base_mask[m][i] ? CountOne : CountZero;
        end else if (i >= ((1 << level) >> 1)) begin : g_add
          assign prefix[i] = count_add(
              g_level[level-1].prefix[i], g_level[level-1].prefix[i-((1<<level)>>1)]
          );
        end else begin : g_pass
          assign prefix[i] = g_level[level-1].prefix[i];
        end
      end
    end

    assign base_incl[m] = g_level[MaskLevels].prefix;
  end

  logic [CountStates-1:0] head_total;
  logic [CountStates-1:0] next_offset;
  logic [CountStates-1:0] next_before [Parcels];

  always_comb begin
    head_total = head_incl[head_info.end_parcel];
    if (head_open && !head_info.taken) head_total = head_incl[Parcels-2];
    if (head_faulted) head_total = (head_all != '0) ? CountOne : CountZero;
    if (!head_final) head_total = CountZero;
  end

  assign next_offset = carried_ready ? count_add(head_total, CountOne) : head_total;

  for (genvar i = 0; i < Parcels; i++) begin : g_next_before
    logic [CountStates-1:0] carry_before;
    logic [CountStates-1:0] start_before;

    if (i == 0) begin : g_first
      assign carry_before = CountZero;
      assign start_before = CountZero;
    end else begin : g_rest
      assign carry_before = base_incl[NextCarryMask][i-1];
      assign start_before = base_incl[NextStartMask][i-1];
    end

    assign next_before[i] = count_add(next_offset, head_straddle ? carry_before : start_before);
  end

  logic [Candidates-1:0][CountStates-1:0] prior;

  for (genvar i = 0; i < Parcels; i++) begin : g_prior
    if (i == 0) begin : g_first
      assign prior[i] = CountZero;
    end else begin : g_rest
      assign prior[i] = head_incl[i-1];
    end
    assign prior[Carried+1+i] = next_before[i];
  end
  assign prior[Carried] = head_total;

  logic [DecodeWidth-1:0][Candidates-1:0] steer_pick;
  logic [DecodeWidth-1:0][Candidates-1:0] pick;
  logic [ Candidates-1:0]                 kept_cand;
  logic [ Candidates-1:0]                 chosen;

  assign kept_cand = {{Parcels{next_survives}}, {(Carried + 1) {head_survives}}};

  always_comb begin
    for (int k = 0; k < DecodeWidth; k++) begin
      for (int i = 0; i < Candidates; i++) begin
        steer_pick[k][i] = cand[i] && prior[i][k] && out_ready;
      end
      pick[k] = steer_pick[k] & kept_cand;
    end
    chosen = '0;
    for (int k = 0; k < DecodeWidth; k++) begin
      chosen |= pick[k];
    end
  end

  inst_slot_t                   slot_d      [DecodeWidth];
  logic       [DecodeWidth-1:0] slot_fill;
  logic       [DecodeWidth-1:0] slot_fault;
  logic       [DecodeWidth-1:0] steer_fill;
  logic       [DecodeWidth-1:0] steer_fault;

  flu_aligner_slots u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_win_i         (head_win),
      .head_end_parcel_i  (head_info.end_parcel),
      .head_taken_i       (head_info.taken),
      .head_target_i      (head_info.target),
      .next_win_i         (next_win),
      .next_end_parcel_i  (next_info.end_parcel),
      .next_taken_i       (next_info.taken),
      .next_target_i      (next_info.target),
      .carried_ftq_i      (head_ftq_next),
      .carried_high_i     (carried_high),
      .carried_fault_i    (carried_fault),
      .carried_next_page_i(carried_next_page),
      .carried_end_i      (carried_end),
      .pick_i             (steer_pick),
      .slot_o             (slot_d),
      .slot_fill_o        (steer_fill),
      .slot_fault_o       (steer_fault)
  );

  // A slot of a dropped window keeps its data and loses its valid bit
  always_comb begin
    for (int k = 0; k < DecodeWidth; k++) begin
      slot_fill[k] = |pick[k];
    end
  end

  assign slot_fault = steer_fault & slot_fill;

  // --------------------------------------------------------------------------
  // Window retirement
  // --------------------------------------------------------------------------

  logic [Parcels-1:0] head_chosen;
  logic [Parcels-1:0] next_chosen;
  logic               any_fault;

  assign head_chosen = chosen[Parcels-1:0];
  assign next_chosen = chosen[Candidates-1:Carried+1];

  // A fault halts at the first chosen candidate that carries one. A faulted
  // window has one candidate, so whether it is chosen follows from the
  // counts before it, without the picks or the slot select.
  logic head_fault_chosen;
  logic carried_fault_chosen;
  logic next_fault_chosen;

  assign head_fault_chosen = head_survives && out_ready && head_faulted && (head_all != '0);
  assign carried_fault_chosen = head_survives && out_ready && carried_ready && count_below(
      head_total
  ) && (carried_fault != FF_NONE);
  assign next_fault_chosen = next_survives && out_ready && next_faulted && (next_all != '0) &&
      count_below(
      next_offset
  );
  assign any_fault = head_fault_chosen || carried_fault_chosen || next_fault_chosen;

  // A window is done when its candidate count fits the decode width, which
  // is known from the counts before the candidates are picked
  logic [CountStates-1:0] next_count;
  logic [CountStates-1:0] next_total;

  assign next_count = head_straddle ? base_incl[NextCarryMask][next_info.end_parcel] :
                                      base_incl[NextStartMask][next_info.end_parcel];
  assign next_total = count_add(next_offset, next_count);

  assign head_done = head_survives && head_final && out_ready && !head_faulted && count_fits(
      head_total
  ) && (!head_straddle || (carried_ready && count_below(
      head_total
  )));
  assign next_done = next_survives && head_done && next_enter && !next_faulted && count_fits(
      next_total
  ) && !(next_open && !next_info.taken);

  // --------------------------------------------------------------------------
  // Used mask
  // --------------------------------------------------------------------------

  logic [Parcels-1:0] head_used;
  logic [Parcels-1:0] next_used;

  flu_aligner_used u_used (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .used_i           (used_q),
      .out_ready_i      (out_ready),
      .head_final_i     (head_final),
      .head_faulted_i   (head_faulted),
      .head_base_i      (head_base),
      .head_incl_i      (head_incl),
      .head_is32_i      (head_win.is32),
      .head_open_i      (head_open),
      .head_taken_i     (head_info.taken),
      .head_end_i       (head_info.end_parcel),
      .head_straddle_i  (head_straddle),
      .next_enter_i     (next_enter),
      .next_faulted_i   (next_faulted),
      .next_start_i     (base_mask[NextStartMask]),
      .next_start_incl_i(base_incl[NextStartMask]),
      .next_carry_i     (base_mask[NextCarryMask]),
      .next_carry_incl_i(base_incl[NextCarryMask]),
      .next_is32_i      (next_win.is32),
      .next_open_i      (next_open),
      .next_taken_i     (next_info.taken),
      .next_end_i       (next_info.end_parcel),
      .next_offset_i    (next_offset),
      .head_used_o      (head_used),
      .next_used_o      (next_used)
  );

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------

  logic [BufIdxWidth:0] pops;
  logic [BufIdxWidth:0] kept;
  logic [BufIdxWidth:0] held;
  logic                 carry_survives;

  // Survival of a carry set in this cycle, ahead of the head_done select
  assign carry_survives = ftq_older(head_ftq_next, fetch_flush_i.from);

  always_comb begin
    pops = '0;
    if (head_done) pops = next_done ? (BufIdxWidth + 1)'(2) : (BufIdxWidth + 1)'(1);

    used_d      = used_q;
    carry_d     = carry_q;
    carry_ftq_d = carry_ftq_q;
    if (next_done) begin
      used_d  = '0;
      carry_d = 1'b0;
    end else if (head_done) begin
      used_d      = next_used;
      carry_d     = head_straddle;
      carry_ftq_d = head_ftq_next;
    end else begin
      used_d = head_used;
    end

    halt_d     = halt_q;
    halt_ftq_d = halt_ftq_q;
    if (head_fault_chosen) begin
      halt_ftq_d = head_win.ftq;
    end else if (carried_fault_chosen) begin
      halt_ftq_d = head_ftq_next;
    end else if (next_fault_chosen) begin
      halt_ftq_d = next_win.ftq;
    end
    if (any_fault) halt_d = 1'b1;

    // Partial flush keeps the windows older than the flush point. Steered
    // windows are among them, because steering needs the window to survive.
    held = count_q;
    if (fetch_flush_i.valid) begin
      held = '0;
      if (!fetch_flush_i.all) begin
        for (int i = 0; i < FetchBufWindows; i++) begin
          if ((BufIdxWidth + 1)'(i) < count_q && survives[i]) held = held + 1'b1;
        end
      end
    end
    kept = held - pops;
    if (fetch_flush_i.valid) begin
      // A carry survives an empty buffer because its window may still come
      if (kept == '0) used_d = '0;
      if (fetch_flush_i.all || (halt_q && !ftq_older(halt_ftq_q, fetch_flush_i.from))) begin
        halt_d = 1'b0;
      end
      if (fetch_flush_i.all) begin
        carry_d = 1'b0;
      end else if (head_done && !next_done) begin
        carry_d = head_straddle && carry_survives;
      end else if (!ftq_older(carry_ftq_q, fetch_flush_i.from)) begin
        carry_d = 1'b0;
      end
    end

    head_d = head_q + BufIdxWidth'(pops);
    head_sel_d = next_done ? rotate(head_sel_q, 2) : head_done ? rotate(head_sel_q, 1) : head_sel_q;
    count_d = kept + (BufIdxWidth + 1)'(write);
  end

  // --------------------------------------------------------------------------
  // Entry-read pointers
  // --------------------------------------------------------------------------

  // The pointers are formed for zero, one and two retired windows, and the
  // retirement only selects among them, because the steering that decides
  // it already starts at the entry read. Ports past the held windows read
  // the entries that follow, so that no pointer comes from an empty slot.
  localparam int unsigned PopChoices = 3;

  ftq_ptr_t pop_ptr[PopChoices][FetchBufWindows];

  assign write_idx = head_q + BufIdxWidth'(held);

  always_comb begin
    info_ptr_d = pop_ptr[0];
    if (next_done) begin
      info_ptr_d = pop_ptr[2];
    end else if (head_done) begin
      info_ptr_d = pop_ptr[1];
    end
  end

  always_comb begin
    for (int p = 0; p < PopChoices; p++) begin
      logic     [BufIdxWidth-1:0] pop_head;
      logic     [  BufIdxWidth:0] pop_count;
      ftq_ptr_t                   pop_base;

      pop_head  = head_q + BufIdxWidth'(p);
      pop_count = held - (BufIdxWidth + 1)'(p) + (BufIdxWidth + 1)'(write);
      pop_base  = (pop_count == '0) ? info_ptr_q[0] : buffer_q[pop_head].ftq;
      if (write && (write_idx == pop_head)) pop_base = win_i.ftq;

      for (int i = 0; i < FetchBufWindows; i++) begin
        if ((BufIdxWidth + 1)'(i) >= pop_count) begin
          pop_ptr[p][i] = ftq_inc(pop_base, (FtqIdxWidth + 1)'(i));
        end else if (write && (write_idx == pop_head + BufIdxWidth'(i))) begin
          pop_ptr[p][i] = win_i.ftq;
        end else begin
          pop_ptr[p][i] = buffer_q[pop_head+BufIdxWidth'(i)].ftq;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      head_sel_q  <= FetchBufWindows'(1);
      count_q     <= '0;
      used_q      <= '0;
      carry_q     <= 1'b0;
      carry_ftq_q <= '0;
      halt_q      <= 1'b0;
      halt_ftq_q  <= '0;
      for (int i = 0; i < FetchBufWindows; i++) info_ptr_q[i] <= '0;
    end else begin
      head_q      <= head_d;
      head_sel_q  <= head_sel_d;
      count_q     <= count_d;
      used_q      <= used_d;
      carry_q     <= carry_d;
      carry_ftq_q <= carry_ftq_d;
      halt_q      <= halt_d;
      halt_ftq_q  <= halt_ftq_d;
      info_ptr_q  <= info_ptr_d;
    end
  end

  // Window storage without reset, qualified by count
  always_ff @(posedge clk_i) begin
    if (write) buffer_q[write_idx] <= win_i;
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------

  inst_slot_t                   slot_q       [DecodeWidth];
  logic       [DecodeWidth-1:0] slot_valid_d;

  always_comb begin
    slot_valid_d = slot_valid_q;
    if (fetch_flush_i.valid && !fetch_flush_i.all) begin
      for (int k = 0; k < DecodeWidth; k++) begin
        if (!ftq_older(slot_q[k].ftq, fetch_flush_i.from)) slot_valid_d[k] = 1'b0;
      end
    end
    if (out_ready) slot_valid_d = slot_fill;
    if (fetch_flush_i.valid && fetch_flush_i.all) slot_valid_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_ready) slot_q <= slot_d;
  end

  assign slot_valid_o = slot_valid_q;
  assign slot_o       = slot_q;

  // --------------------------------------------------------------------------
  // Carry-out report
  // --------------------------------------------------------------------------

  logic     carry_out_q;
  ftq_ptr_t carry_out_ftq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_out_q     <= 1'b0;
      carry_out_ftq_q <= '0;
    end else begin
      carry_out_q <= head_done && head_straddle;
      if (head_done && head_straddle) carry_out_ftq_q <= head_win.ftq;
    end
  end

  assign carry_out_valid_o = carry_out_q;
  assign carry_out_ftq_o   = carry_out_ftq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Plain prefix count of the candidates, compared with the split count
  logic [CountWidth-1:0] count_check[Candidates+1];
  logic [Candidates-1:0] prior_matches;

  always_comb begin
    count_check[0] = '0;
    for (int i = 0; i < Candidates; i++) begin
      count_check[i+1] = sat_add(count_check[i], CountWidth'(cand[i]));
      prior_matches[i] = !cand[i] || (prior[i] == (CountStates'(1) << count_check[i]));
    end
  end

  ftq_ptr_t slot_halt_ftq;

  always_comb begin
    slot_halt_ftq = halt_ftq_q;
    for (int k = DecodeWidth - 1; k >= 0; k--) begin
      if (slot_fault[k]) slot_halt_ftq = slot_d[k].ftq;
    end
  end

  logic end_on_first_half;
  logic inner_not_taken_end;
  logic head_matches;
  logic next_matches;
  logic next_sequential;
  logic slot_stall;

  assign end_on_first_half = head_all[head_info.end_parcel] && head_win.is32[head_info.end_parcel];
  assign inner_not_taken_end = head_survives && head_final && !head_faulted && !head_info.taken &&
                               (head_info.end_parcel != parcel_t'(Parcels - 1));
  // A legacy resume after the uop cache can read an entry from a later
  // parcel than its start
  assign head_matches = (head_info.window == head_win.window) &&
                        (head_info.start <= offset_t'({1'b0, head_win.start}));
  assign next_matches = (next_info.window == next_win.window) &&
                        (next_info.start == offset_t'(next_win.start));
  assign next_sequential = (next_win.window == head_win.window + 1'b1) && (next_win.start == '0);
  assign slot_stall = (slot_valid_o != '0) && !slot_ready_i && !fetch_flush_i.valid;

  `FLU_ASSERT(SlotValidContiguous_A, ((slot_valid_o + 1'b1) & slot_valid_o) == '0)
  `FLU_ASSERT(SlotHeldUntilReady_A, slot_stall |=> $stable(slot_valid_o))
  `FLU_ASSERT(BufferCountBound_A, count_q <= (BufIdxWidth + 1)'(FetchBufWindows))
  `FLU_ASSERT(NoWriteWhenFull_A, write |-> (count_q < (BufIdxWidth + 1)'(FetchBufWindows)))
  `FLU_ASSERT(PopOnlyBuffered_A, pops <= count_q)
  `FLU_ASSERT(NotTakenEndIsBoundary_A, inner_not_taken_end |-> !end_on_first_half)
  `FLU_ASSERT_KNOWN(HeadPointerKnown_A, info_ptr_q[0])
  `FLU_ASSERT_KNOWN(NextPointerKnown_A, info_ptr_q[1])
  `FLU_ASSERT(HeadPointer_A, head_valid |-> (info_ptr_q[0] == head_win.ftq))
  `FLU_ASSERT(NextPointer_A,
              head_valid |-> (info_ptr_q[1] == (next_valid ? next_win.ftq : head_ftq_next)))
  `FLU_ASSERT(HeadMatchesEntry_A, head_survives && head_final |-> head_matches)
  `FLU_ASSERT(NextMatchesEntry_A, next_survives && next_enter |-> next_matches)
  `FLU_ASSERT(NextParcelMeansFollow_A,
              head_survives && head_straddle && head_win.next_valid && next_valid |-> next_follows)
  `FLU_ASSERT(FollowingWindowIsSequential_A,
              head_survives && carried_ready && next_follows |-> next_sequential)
  logic [FetchBufWindows-1:0] slot_carry_ok;

  always_comb begin
    for (int i = 0; i < FetchBufWindows; i++) begin
      slot_carry_ok[i] = ((BufIdxWidth + 1)'(i) >= count_q) ||
          (slot_carry_q[head_q+BufIdxWidth'(i)] ==
           (carry_q && (buffer_q[head_q+BufIdxWidth'(i)].ftq == carry_ftq_q)));
    end
  end

  `FLU_ASSERT(SlotCarryMatches_A, &slot_carry_ok)

  // A flush drops a suffix of the buffer
  logic [FetchBufWindows-1:0] survivors_in_order;

  always_comb begin
    survivors_in_order[0] = 1'b1;
    for (int i = 1; i < FetchBufWindows; i++) begin
      survivors_in_order[i] = ((BufIdxWidth + 1)'(i) >= count_q) || !survives[i] || survives[i-1];
    end
  end

  `FLU_ASSERT(UsedFromBottom_A, ((used_q + 1'b1) & used_q) == '0)
  `FLU_ASSERT(HeadUsedMatches_A,
              (!head_done && !next_done && head_survives) |-> (head_used == used_up_to(
              head_chosen, head_win.is32, used_q)))
  `FLU_ASSERT(NextUsedMatches_A,
              (head_done && !next_done && next_survives) |-> (next_used == used_up_to(
              next_chosen, next_win.is32, '0)))
  `FLU_ASSERT(SurvivorsInOrder_A, fetch_flush_i.valid && !fetch_flush_i.all |-> &survivors_in_order)
  `FLU_ASSERT(DroppedWindowUsesNothing_A,
              (!head_survives || (head_done && !next_survives)) |-> (used_d == '0))
  `FLU_ASSERT(HeadSelMatches_A, head_sel_q == (FetchBufWindows'(1) << head_q))
  `FLU_ASSERT(PriorMatchesCount_A, &prior_matches)
  `FLU_ASSERT(
      HeadDoneMatches_A,
      head_done == (head_survives && head_final && out_ready && !head_faulted && ((head_cand & ~head_chosen) == '0) && (!head_straddle || chosen[Carried])))
  `FLU_ASSERT(
      NextDoneMatches_A,
      next_done == (next_survives && head_done && next_enter && !next_faulted && ((next_cand & ~next_chosen) == '0) && !(next_open && !next_info.taken)))
  `FLU_ASSERT(HeadMaskMatches_A, head_valid |-> (base_mask[{1'b0, head_q}] == head_base))
  `FLU_ASSERT(HaltMatchesSlots_A,
              (any_fault == (slot_fault != '0)) && (!any_fault || (halt_ftq_d == slot_halt_ftq)))
  `FLU_ASSERT(KeptFillSteered_A, (slot_fill & ~steer_fill) == '0)
  `FLU_ASSERT(FaultEndsGroup_A,
              any_fault |-> ((slot_fill & ~((slot_fault - 1'b1) | slot_fault)) == '0))
  `FLU_COVER(CarriedInstruction_C, chosen[Carried])
  `FLU_COVER(TwoWindowsRetired_C, next_done)
  `FLU_COVER(FullGroup_C, slot_fill[DecodeWidth-1])
  `FLU_COVER(SplitEnd_C, slot_fill[0] && slot_d[0].end_split)

endmodule
