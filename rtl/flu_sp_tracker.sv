// ============================================================================
// flu_sp_tracker.sv
// Speculative stack-pointer delta and sync uops
// ============================================================================

module flu_sp_tracker
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Sequencer
    // --------------------------------------------------------------------------
    input  logic    [DeliverWidth-1:0] uq_valid_i,
    input  uq_uop_t                    uq_i       [DeliverWidth],
    output logic                       uq_ready_o,
    input  logic    [DeliverWidth-1:0] seq_sp_i,

    // --------------------------------------------------------------------------
    // Relative stack deltas of a uop-cache beat
    // --------------------------------------------------------------------------
    input sp_delta_t                          uc_rel_i    [ DeliverWidth],
    input logic           [ DeliverWidth-1:0] uc_abs_i,
    input logic           [ DeliverWidth-1:0] uc_reset_i,
    input uc_beat_entry_t                     uc_entry_i  [ DeliverWidth],
    input logic           [ DeliverWidth-1:0] uc_end_i,
    input sp_delta_t                          uc_net_i    [UcBeatEntries],
    input logic           [UcBeatEntries-1:0] uc_net_abs_i,

    // --------------------------------------------------------------------------
    // Uop queue
    // --------------------------------------------------------------------------
    output logic    [DeliverWidth-1:0] uq_valid_o,
    output uq_uop_t                    uq_o      [DeliverWidth],
    input  logic                       uq_ready_i,

    // --------------------------------------------------------------------------
    // Flush, restore and configuration
    // --------------------------------------------------------------------------
    input logic      flush_all_i,
    input logic      restore_valid_i,
    input sp_delta_t restore_sp_delta_i,
    input vstate_t   restore_vstate_i,
    input cfg_t      cfg_i,

    // --------------------------------------------------------------------------
    // Trim of a uop-cache group in the cycle after the tracker
    // --------------------------------------------------------------------------
    input  logic      cut_valid_i,
    input  sp_delta_t cut_delta_i,
    input  vstate_t   cut_vstate_i,
    output sp_delta_t out_start_delta_o,
    output vstate_t   out_start_vstate_o,

    // --------------------------------------------------------------------------
    // FTQ-entry checkpoint
    // --------------------------------------------------------------------------
    output logic      sp_ckpt_valid_o,
    output ftq_ptr_t  sp_ckpt_ftq_o,
    output sp_delta_t sp_ckpt_delta_o,
    output vstate_t   sp_ckpt_vstate_o
);

  `include "flu_assert.svh"

  localparam int unsigned SlotWidth = $clog2(DeliverWidth);
  localparam int unsigned PosWidth = $clog2(2 * DeliverWidth + 1);
  // Sums are formed modulo 2^13. Every slot that can be placed sums to a
  // delta of 12 bits plus at most one immediate, because nothing after an
  // overflow is placed in the same cycle, so its sum and the overflow test
  // are exact in 13 bits.
  localparam int unsigned SumWidth = SpDeltaWidth + 1;

  localparam reg_t StackReg = '{rclass: RC_INT, idx: RegIdxWidth'(2)};

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  sp_delta_t                    delta_q;
  sp_delta_t                    delta_now;
  logic                         off_q;
  logic                         first_q;
  ftq_ptr_t                     last_ftq_q;
  ftq_ptr_t                     last_ftq_now;
  vstate_t                      last_vstate_q;
  vstate_t                      last_vstate_now;
  slot_t                        head_q;
  logic      [DeliverWidth-1:0] out_valid_q;
  logic                         ckpt_valid_q;

  // --------------------------------------------------------------------------
  // Input skid
  // --------------------------------------------------------------------------

  // Ready comes from the skid register alone. A group that cannot be placed
  // whole in the cycle it arrives waits in the skid, and the rest of it is
  // placed from there.
  localparam int unsigned UopBits = $bits(uq_uop_t);
  localparam int unsigned PickCopies = 4;
  localparam int unsigned PickBits = (UopBits + PickCopies - 1) / PickCopies;

  typedef logic [UopBits-1:0] uop_bits_t;

  logic    [DeliverWidth-1:0] skid_valid_q;
  logic    [DeliverWidth-1:0] skid_valid_d;
  uq_uop_t                    skid_q       [DeliverWidth];
  logic                       skid_full;
  logic    [DeliverWidth-1:0] in_valid;
  uq_uop_t                    in_uop       [DeliverWidth];

  assign skid_full  = |skid_valid_q;
  assign uq_ready_o = !skid_full;
  assign in_valid   = skid_full ? skid_valid_q : uq_valid_i;

  // The sequencer marks the first uop of a ROM or vector instruction that
  // names sp, because the rest of it can arrive in later groups
  logic [DeliverWidth-1:0] skid_sp_q;
  logic [DeliverWidth-1:0] inst_sp;

  assign inst_sp = skid_full ? skid_sp_q : seq_sp_i;

  // Each slot picks its uop with copies of its own skid valid bit, one copy
  // for every quarter of the uop, because a shared select would drive every
  // input bit through one buffer tree. A slot that is empty in a full skid
  // takes the input uop, which is never used because that slot is not valid.
  logic [PickCopies-1:0] pick_q[DeliverWidth];

  for (genvar slot = 0; slot < DeliverWidth; slot++) begin : g_pick
    uop_bits_t skid_bits;
    uop_bits_t input_bits;
    uop_bits_t picked_bits;

    assign skid_bits  = skid_q[slot];
    assign input_bits = uq_i[slot];

    for (genvar copy = 0; copy < PickCopies; copy++) begin : g_copy
      localparam int unsigned Low = copy * PickBits;
      localparam int unsigned High = (Low + PickBits > UopBits) ? UopBits - 1 : Low + PickBits - 1;

      assign picked_bits[High:Low] = pick_q[slot][copy] ? skid_bits[High:Low] : input_bits[High:Low];
    end

    assign in_uop[slot] = picked_bits;
  end

  // Relative deltas of a beat, kept with the skid
  sp_delta_t                          skid_rel_q     [ DeliverWidth];
  logic           [ DeliverWidth-1:0] skid_abs_q;
  logic           [ DeliverWidth-1:0] skid_reset_q;
  uc_beat_entry_t                     skid_entry_q   [ DeliverWidth];
  logic           [ DeliverWidth-1:0] skid_end_q;
  sp_delta_t                          skid_net_q     [UcBeatEntries];
  logic           [UcBeatEntries-1:0] skid_net_abs_q;
  sp_delta_t                          in_rel         [ DeliverWidth];
  logic           [ DeliverWidth-1:0] in_abs;
  logic           [ DeliverWidth-1:0] in_reset;
  uc_beat_entry_t                     in_entry       [ DeliverWidth];
  logic           [ DeliverWidth-1:0] in_end;
  sp_delta_t                          in_net         [UcBeatEntries];
  logic           [UcBeatEntries-1:0] in_net_abs;

  assign in_rel     = skid_full ? skid_rel_q : uc_rel_i;
  assign in_abs     = skid_full ? skid_abs_q : uc_abs_i;
  assign in_reset   = skid_full ? skid_reset_q : uc_reset_i;
  assign in_entry   = skid_full ? skid_entry_q : uc_entry_i;
  assign in_end     = skid_full ? skid_end_q : uc_end_i;
  assign in_net     = skid_full ? skid_net_q : uc_net_i;
  assign in_net_abs = skid_full ? skid_net_abs_q : uc_net_abs_i;

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------

  // The classes and sums ignore the valid bits, which arrive late from the
  // merge's checks. A slot past the last valid one only feeds later slots,
  // which are not valid either, and the valid bits enter at the placement.
  logic [DeliverWidth-1:0] eligible;
  logic [DeliverWidth-1:0] active;
  logic [DeliverWidth-1:0] touch;
  logic [DeliverWidth-1:0] single;
  logic [DeliverWidth-1:0] inst_touch;
  logic [DeliverWidth-1:0] adjust_form;
  logic [DeliverWidth-1:0] rebase_form;
  logic [DeliverWidth-1:0] entry_start;
  logic [DeliverWidth-1:0] reset_point;
  logic [DeliverWidth-1:0] absorb;
  logic [DeliverWidth-1:0] rebase;

  function automatic logic is_sp(reg_t operand);
    return operand == StackReg;
  endfunction

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      ftq_ptr_t                 previous_ftq;
      uop_class_e               cls;
      logic       [OpWidth-1:0] op;
      logic                     immediate_add;
      logic                     memory;
      logic                     base_sp;
      logic                     other_sp;

      cls = in_uop[slot].uop.cls;
      op = in_uop[slot].uop.op;
      single[slot] = (in_uop[slot].uop.crack_idx == '0) && in_uop[slot].uop.last;

      immediate_add = (cls == CLS_ALU) && (op == OP_ADD) && (in_uop[slot].uop.src[1].rclass == RC_NONE);
      memory = (cls == CLS_LOAD) || (cls == CLS_STORE);
      base_sp = is_sp(in_uop[slot].uop.src[0]);
      other_sp = is_sp(in_uop[slot].uop.src[1]) || is_sp(in_uop[slot].uop.src[2]);

      eligible[slot] = (slot_t'(slot) >= head_q);
      active[slot] = in_valid[slot] && eligible[slot];
      touch[slot] = is_sp(in_uop[slot].uop.dst) || base_sp || other_sp;
      adjust_form[slot] = single[slot] && immediate_add && is_sp(in_uop[slot].uop.dst) && base_sp;
      rebase_form[slot] = single[slot] && (memory || immediate_add) && base_sp && !other_sp &&
          !is_sp(in_uop[slot].uop.dst);

      previous_ftq = (slot == 0) ? last_ftq_now : in_uop[(slot==0)?0 : slot-1].ftq;
      entry_start[slot] = eligible[slot] &&
          ((first_q && (slot_t'(slot) == head_q)) || (in_uop[slot].ftq != previous_ftq));
    end
  end

  // A multi-uop instruction syncs ahead of its first uop when any of its uops
  // touches sp, so that the sync retires before the whole instruction and
  // not between two of its uops. The sequencer's mark gives this for uops in
  // the same group and in later ones alike. The later uops then find a zero
  // delta, and a one-uop fault of a marked instruction names no register.
  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      inst_touch[slot] = touch[slot] || (inst_sp[slot] && !in_uop[slot].uop.last);
    end
  end

  // The disable bit switches at the first uop of an FTQ entry. A change
  // stops the group at that uop and loads the bit in a cycle of its own, so
  // that the sums below read the registered bit and never wait for the
  // entry compare.
  logic                    toggle;
  logic [DeliverWidth-1:0] stop;
  logic                    cached_group;
  logic                    cached;

  assign toggle       = cfg_i.sp_tracker_off != off_q;
  assign cached_group = in_uop[0].from_uop_cache;
  assign cached       = cached_group && !off_q;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      seen = seen || entry_start[slot];
      stop[slot] = toggle && seen;
      absorb[slot] = eligible[slot] && !off_q && adjust_form[slot];
      rebase[slot] = eligible[slot] && !off_q && rebase_form[slot];
      reset_point[slot] = eligible[slot] &&
          (off_q || (cached_group ? in_reset[slot] :
                                    (inst_touch[slot] && !adjust_form[slot] && !rebase_form[slot])));
    end
  end

  // --------------------------------------------------------------------------
  // Deltas
  // --------------------------------------------------------------------------

  // The base of the head's entry of a uop-cache beat is kept in base_q, or
  // is the delta itself when the head starts an entry
  sum_t                              base_q;
  sum_t                              base_now;
  logic                              fresh_q;
  logic                              fresh_now;
  sum_t                              head_base;
  uc_beat_entry_t                    head_entry;
  sp_delta_t                         immediate     [DeliverWidth];
  sum_t                              incoming      [DeliverWidth];
  sum_t                              total         [DeliverWidth];
  sum_t                              slot_base     [DeliverWidth];
  logic           [DeliverWidth-1:0] nonzero;
  logic           [DeliverWidth-1:0] total_fits;
  logic           [DeliverWidth-1:0] second_adjust;

  assign head_base  = fresh_now ? sum_t'(delta_now) : base_now;
  assign head_entry = skid_full ? skid_entry_q[head_q] : '0;

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      immediate[slot] = in_uop[slot].uop.imm[SpDeltaWidth-1:0];
    end
  end

  flu_sp_tracker_sums u_sums (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cached_i       (cached),
      .absorb_i       (absorb),
      .rebase_i       (rebase),
      .reset_point_i  (reset_point),
      .immediate_i    (immediate),
      .delta_i        (delta_now),
      .head_base_i    (head_base),
      .head_entry_i   (head_entry),
      .rel_i          (in_rel),
      .abs_i          (in_abs),
      .entry_i        (in_entry),
      .net_i          (in_net),
      .net_abs_i      (in_net_abs),
      .incoming_o     (incoming),
      .total_o        (total),
      .nonzero_o      (nonzero),
      .fits_o         (total_fits),
      .second_adjust_o(second_adjust),
      .slot_base_o    (slot_base)
  );

  // --------------------------------------------------------------------------
  // Sync uops and overflow
  // --------------------------------------------------------------------------

  logic      [DeliverWidth-1:0] overflow;
  logic      [DeliverWidth-1:0] reset_sync;
  logic      [DeliverWidth-1:0] sync;
  logic      [DeliverWidth-1:0] past_overflow;
  sp_delta_t                    sync_delta    [DeliverWidth];
  sp_delta_t                    delta_after   [DeliverWidth];

  // An overflowing adjustment syncs the delta it found and then starts from
  // its own immediate
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      overflow[slot]      = absorb[slot] && !total_fits[slot];
      reset_sync[slot]    = reset_point[slot] && nonzero[slot];
      sync[slot]          = reset_sync[slot] || overflow[slot];
      sync_delta[slot]    = incoming[slot][SpDeltaWidth-1:0];
      past_overflow[slot] = seen;
      seen                = seen || overflow[slot];

      if (reset_point[slot]) begin
        delta_after[slot] = '0;
      end else if (overflow[slot]) begin
        delta_after[slot] = in_uop[slot].uop.imm[SpDeltaWidth-1:0];
      end else if (absorb[slot]) begin
        delta_after[slot] = total[slot][SpDeltaWidth-1:0];
      end else begin
        delta_after[slot] = incoming[slot][SpDeltaWidth-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output placement
  // --------------------------------------------------------------------------

  // Slot i's sync goes to output base(i) = (i - head) + reset syncs before i,
  // and its uop to base(i) plus its own sync. Overflow syncs are left out of
  // the base, because nothing after an overflow leaves in the same cycle,
  // so the late overflow decision only picks between two outputs.
  // The sync counts are kept as thermometers (bit k set for at least k
  // syncs), merged pairwise, and read at positions formed from the head
  // alone, so neither an add nor a compare lies between the sync decisions
  // and the emit decision.
  typedef logic [DeliverWidth:0] count_t;

  function automatic count_t merge_counts(count_t left, count_t right);
    count_t sum;
    sum = '0;
    for (int number = 0; number <= DeliverWidth; number++) begin
      for (int part = 0; part <= number; part++) begin
        sum[number] = sum[number] | (left[part] & right[number-part]);
      end
    end
    return sum;
  endfunction

  function automatic count_t one_count(logic bit_value);
    return {{(DeliverWidth - 1) {1'b0}}, bit_value, 1'b1};
  endfunction

  count_t                    syncs   [DeliverWidth];
  count_t                    with_own[DeliverWidth];
  pos_t                      offset  [DeliverWidth];
  logic   [DeliverWidth-1:0] emit;
  logic                      done;
  slot_t                     head_d;

  always_comb begin
    count_t pairs[DeliverWidth/2];
    count_t quads[DeliverWidth/4];
    for (int pair = 0; pair < DeliverWidth / 2; pair++) begin
      pairs[pair] = merge_counts(one_count(reset_sync[2*pair]), one_count(reset_sync[2*pair+1]));
    end
    for (int quad = 0; quad < DeliverWidth / 4; quad++) begin
      quads[quad] = merge_counts(pairs[2*quad], pairs[2*quad+1]);
    end

    // Syncs of the slots ahead of each slot
    syncs[0] = one_count(1'b0);
    syncs[1] = one_count(reset_sync[0]);
    syncs[2] = pairs[0];
    syncs[3] = merge_counts(pairs[0], one_count(reset_sync[2]));
    syncs[4] = quads[0];
    syncs[5] = merge_counts(quads[0], one_count(reset_sync[4]));
    syncs[6] = merge_counts(quads[0], pairs[2]);
    syncs[7] = merge_counts(quads[0], merge_counts(pairs[2], one_count(reset_sync[6])));

    for (int slot = 0; slot < DeliverWidth; slot++) begin
      logic fits;
      with_own[slot] = merge_counts(syncs[slot], one_count(sync[slot]));
      offset[slot] = pos_t'(slot) - pos_t'(head_q);

      // The uop fits when fewer than 8 - offset outputs go ahead of it
      fits = 1'b0;
      for (int room = 1; room <= DeliverWidth; room++) begin
        if (pos_t'(DeliverWidth) - offset[slot] == pos_t'(room)) begin
          fits = !with_own[slot][room];
        end
      end
      emit[slot] = active[slot] && fits && !past_overflow[slot] && !stop[slot] &&
          (cached || ((second_adjust & DeliverWidth'((2 << slot) - 1)) == '0));
    end
  end

  // Exactly the given number of syncs ahead of a slot
  function automatic logic count_is(count_t count, pos_t number);
    logic result;
    result = 1'b0;
    for (int value = 0; value < DeliverWidth; value++) begin
      if (number == pos_t'(value)) begin
        result = count[value] && !count[value+1];
      end
    end
    return result;
  endfunction

  always_comb begin
    done   = 1'b1;
    head_d = '0;
    for (int slot = DeliverWidth - 1; slot >= 0; slot--) begin
      if (active[slot] && !emit[slot]) begin
        done   = 1'b0;
        head_d = slot_t'(slot);
      end
    end
  end

  // Rewritten uop and sync uop of each slot
  uq_uop_t rewritten[DeliverWidth];
  uq_uop_t sync_uop [DeliverWidth];

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      vstate_t previous_vstate;

      rewritten[slot]          = in_uop[slot];
      rewritten[slot].sp_delta = delta_after[slot];
      if (absorb[slot]) begin
        rewritten[slot].uop.op     = OP_SP_ADJUST;
        rewritten[slot].uop.dst    = '0;
        rewritten[slot].uop.src[0] = '0;
      end
      if (rebase[slot]) begin
        rewritten[slot].uop.imm = 32'($signed(total[slot]));
      end

      // A vtype setter's own vstate is the one after it
      previous_vstate = (slot == 0) ? last_vstate_now : in_uop[(slot==0)?0 : slot-1].vstate;

      sync_uop[slot] = '0;
      sync_uop[slot].uop.cls = CLS_ALU;
      sync_uop[slot].uop.op = OP_SP_SYNC;
      sync_uop[slot].uop.dst = StackReg;
      sync_uop[slot].uop.src[0] = StackReg;
      sync_uop[slot].uop.imm = 32'($signed(sync_delta[slot]));
      sync_uop[slot].uop.offset = in_uop[slot].uop.offset;
      sync_uop[slot].uop.len32 = in_uop[slot].uop.len32;
      sync_uop[slot].uop.crack_cnt = CrackWidth'(1);
      sync_uop[slot].uop.last = 1'b1;
      sync_uop[slot].ftq = in_uop[slot].ftq;
      sync_uop[slot].from_uop_cache = in_uop[slot].from_uop_cache;
      sync_uop[slot].from_rom = in_uop[slot].from_rom;
      sync_uop[slot].vstate        = (in_uop[slot].uop.cls == CLS_VSET) ? previous_vstate :
                                                                         in_uop[slot].vstate;
      sync_uop[slot].sp_delta = '0;
    end
  end

  // The output register holds each slot's uops and the one-hot choice of
  // every output, and the outputs are selected behind it. The select of the
  // wide uops would otherwise sit at the end of the placement decision.
  logic    [DeliverWidth-1:0] out_valid_d;
  logic    [DeliverWidth-1:0] choose_uop_d [DeliverWidth];
  logic    [DeliverWidth-1:0] choose_sync_d[DeliverWidth];
  logic    [DeliverWidth-1:0] choose_uop_q [DeliverWidth];
  logic    [DeliverWidth-1:0] choose_sync_q[DeliverWidth];
  uq_uop_t                    slot_uop_q   [DeliverWidth];
  uq_uop_t                    slot_sync_q  [DeliverWidth];
  uq_uop_t                    out_uop      [DeliverWidth];

  always_comb begin
    for (int out = 0; out < DeliverWidth; out++) begin
      out_valid_d[out]   = 1'b0;
      choose_uop_d[out]  = '0;
      choose_sync_d[out] = '0;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        choose_uop_d[out][slot] = emit[slot] &&
            (sync[slot] ? count_is(syncs[slot], pos_t'(out - 1) - offset[slot]) :
             count_is(syncs[slot], pos_t'(out) - offset[slot]));
        choose_sync_d[out][slot] = emit[slot] && sync[slot] &&
            count_is(syncs[slot], pos_t'(out) - offset[slot]);
      end
      out_valid_d[out] = (choose_uop_d[out] != '0) || (choose_sync_d[out] != '0);

      // An empty output shows the uop of its own slot
      if (!out_valid_d[out]) begin
        choose_uop_d[out][out] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int out = 0; out < DeliverWidth; out++) begin
      out_uop[out] = '0;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        out_uop[out] = out_uop[out] |
            (slot_uop_q[slot] & {$bits(uq_uop_t) {choose_uop_q[out][slot]}}) |
            (slot_sync_q[slot] & {$bits(uq_uop_t) {choose_sync_q[out][slot]}});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  logic advance;
  logic take;
  logic off_d;

  assign advance = !(|out_valid_q) || uq_ready_i;
  assign take    = advance && !flush_all_i && !cut_valid_i && (|(active & ~stop));

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (flush_all_i || cut_valid_i || (take && done)) begin
      skid_valid_d = '0;
    end else if (!skid_full) begin
      skid_valid_d = uq_valid_i;
    end
  end

  // Load only with the entry start at the head. A group cut short ahead of
  // it (output full, overflow, second adjustment) still places its older
  // uops under the old bit.
  always_comb begin
    off_d = off_q;
    if (toggle && (|active) && !(|(active & ~stop))) begin
      off_d = cfg_i.sp_tracker_off;
    end
  end

  // State after the last placed uop. A take registers the values of every
  // slot and marks the last one placed, and the next cycle selects them,
  // because a select behind the placement would end the cycle. The settled
  // registers hold the state loaded by a reset, a flush or a cut.
  logic      [DeliverWidth-1:0] placed_q;
  logic      [DeliverWidth-1:0] placed_d;
  logic      [DeliverWidth-1:0] ckpt_first_q;
  logic      [DeliverWidth-1:0] ckpt_first_d;
  sp_delta_t                    slot_delta_q       [DeliverWidth];
  ftq_ptr_t                     slot_ftq_q         [DeliverWidth];
  vstate_t                      slot_vstate_q      [DeliverWidth];
  sum_t                         slot_base_q        [DeliverWidth];
  logic      [DeliverWidth-1:0] slot_fresh_q;
  sp_delta_t                    slot_before_delta_q[DeliverWidth];
  vstate_t                      slot_before_q      [DeliverWidth];
  sum_t                         next_base          [DeliverWidth];
  logic      [DeliverWidth-1:0] next_fresh;
  vstate_t                      vstate_before      [DeliverWidth];

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      placed_d[slot]     = emit[slot] && ((slot == DeliverWidth - 1) ||
                                          !emit[(slot == DeliverWidth - 1) ? slot : slot + 1]);
      ckpt_first_d[slot] = emit[slot] && entry_start[slot] && !seen;
      seen = seen || (emit[slot] && entry_start[slot]);

      // The base that the rest of the entry adds. After an overflow the
      // delta restarts from the immediate, which is the relative delta
      // after the uop minus the one before it.
      next_base[slot] = overflow[slot] ? -sum_t'(in_rel[slot]) : slot_base[slot];
      next_fresh[slot] = !cached || in_end[slot];
      vstate_before[slot] = (slot == 0) ? last_vstate_now : in_uop[(slot==0)?0 : slot-1].vstate;
    end
  end

  always_comb begin
    delta_now       = (placed_q == '0) ? delta_q : '0;
    last_ftq_now    = (placed_q == '0) ? last_ftq_q : '0;
    last_vstate_now = (placed_q == '0) ? last_vstate_q : '0;
    base_now        = (placed_q == '0) ? base_q : '0;
    fresh_now       = (placed_q == '0) ? fresh_q : 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (placed_q[slot]) begin
        delta_now       = delta_now | slot_delta_q[slot];
        last_ftq_now    = last_ftq_now | slot_ftq_q[slot];
        last_vstate_now = last_vstate_now | slot_vstate_q[slot];
        base_now        = base_now | slot_base_q[slot];
        fresh_now       = fresh_now | slot_fresh_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q       <= '0;
      off_q         <= 1'b0;
      first_q       <= 1'b1;
      last_ftq_q    <= '0;
      last_vstate_q <= '0;
      head_q        <= '0;
      out_valid_q   <= '0;
      skid_valid_q  <= '0;
      pick_q        <= '{default: '0};
      ckpt_valid_q  <= 1'b0;
      ckpt_first_q  <= '0;
      placed_q      <= '0;
      base_q        <= '0;
      fresh_q       <= 1'b1;
    end else if (flush_all_i || cut_valid_i) begin
      // A flush keeps the state after the last placed uop unless it restores
      // one, and a trimmed group drops everything the tracker took after it
      out_valid_q   <= '0;
      skid_valid_q  <= '0;
      pick_q        <= '{default: '0};
      head_q        <= '0;
      first_q       <= 1'b1;
      fresh_q       <= 1'b1;
      ckpt_valid_q  <= 1'b0;
      placed_q      <= '0;
      base_q        <= base_now;
      last_ftq_q    <= last_ftq_now;
      delta_q       <= delta_now;
      last_vstate_q <= last_vstate_now;
      if (flush_all_i && restore_valid_i) begin
        delta_q       <= restore_sp_delta_i;
        last_vstate_q <= restore_vstate_i;
      end else if (!flush_all_i) begin
        delta_q       <= cut_delta_i;
        last_vstate_q <= cut_vstate_i;
      end
    end else begin
      skid_valid_q <= skid_valid_d;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        pick_q[slot] <= {PickCopies{skid_valid_d[slot]}};
      end
      ckpt_valid_q <= take && (ckpt_first_d != '0);
      if (advance) begin
        out_valid_q <= out_valid_d;
      end
      if (advance) begin
        off_q <= off_d;
      end
      if (take) begin
        placed_q     <= placed_d;
        ckpt_first_q <= ckpt_first_d;
        first_q      <= 1'b0;
        head_q       <= head_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      slot_delta_q <= delta_after;
      slot_base_q <= next_base;
      slot_fresh_q <= next_fresh;
      slot_before_delta_q <= sync_delta;
      slot_before_q <= vstate_before;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        slot_ftq_q[slot]    <= in_uop[slot].ftq;
        slot_vstate_q[slot] <= in_uop[slot].vstate;
      end
    end
  end

  // Checkpoint of the first entry started among the placed uops
  ftq_ptr_t  ckpt_ftq;
  sp_delta_t ckpt_delta;
  vstate_t   ckpt_vstate;

  always_comb begin
    ckpt_ftq    = '0;
    ckpt_delta  = '0;
    ckpt_vstate = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (ckpt_first_q[slot]) begin
        ckpt_ftq    = ckpt_ftq | slot_ftq_q[slot];
        ckpt_delta  = ckpt_delta | slot_before_delta_q[slot];
        ckpt_vstate = ckpt_vstate | slot_before_q[slot];
      end
    end
  end

  sp_delta_t start_delta_q;
  vstate_t   start_vstate_q;

  // The choices load with the uops in every advancing cycle, also under a
  // flush or a cut, so the outputs change exactly as a placed register would
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int out = 0; out < DeliverWidth; out++) begin
        choose_uop_q[out] <= DeliverWidth'(1) << out;
      end
      choose_sync_q <= '{default: '0};
    end else if (advance) begin
      choose_uop_q  <= choose_uop_d;
      choose_sync_q <= choose_sync_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      slot_uop_q  <= rewritten;
      slot_sync_q <= sync_uop;
    end
    if (take) begin
      start_delta_q  <= delta_now;
      start_vstate_q <= last_vstate_now;
    end
    if (!skid_full) begin
      skid_q         <= uq_i;
      skid_sp_q      <= seq_sp_i;
      skid_rel_q     <= uc_rel_i;
      skid_abs_q     <= uc_abs_i;
      skid_reset_q   <= uc_reset_i;
      skid_entry_q   <= uc_entry_i;
      skid_end_q     <= uc_end_i;
      skid_net_q     <= uc_net_i;
      skid_net_abs_q <= uc_net_abs_i;
    end
  end

  assign uq_valid_o         = out_valid_q;
  assign uq_o               = out_uop;
  assign sp_ckpt_valid_o    = ckpt_valid_q;
  assign sp_ckpt_ftq_o      = ckpt_ftq;
  assign sp_ckpt_delta_o    = ckpt_delta;
  assign sp_ckpt_vstate_o   = ckpt_vstate;
  assign out_start_delta_o  = start_delta_q;
  assign out_start_vstate_o = start_vstate_q;

  // The incoming delta is replaced by the tracked one
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^cfg_i;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      unused_inputs = unused_inputs ^ (^in_uop[slot].sp_delta) ^ (^in_uop[slot].uop.imm[31:SpDeltaWidth]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(InValidContiguous_A, ((uq_valid_i + DeliverWidth'(1)) & uq_valid_i) == '0)
  `FLU_ASSERT(OutValidContiguous_A, ((uq_valid_o + DeliverWidth'(1)) & uq_valid_o) == '0)
  `FLU_ASSERT(OutHeld_A, ((|uq_valid_o) && !uq_ready_i && !flush_all_i) |=> (uq_valid_o == $past
                         (uq_valid_o)))
  `FLU_ASSERT(SkidValidContiguous_A, ((skid_valid_q + DeliverWidth'(1)) & skid_valid_q) == '0)
  `FLU_ASSERT(HeadOnlyInSkid_A, (head_q != '0) |-> skid_full)
  for (genvar slot = 0; slot < DeliverWidth; slot++) begin : g_pick_check
    `FLU_ASSERT(PickCopiesAgree_A, pick_q[slot] == {PickCopies{skid_valid_q[slot]}})
  end
  `FLU_ASSERT(HeadInGroup_A, (head_q != '0) |-> in_valid[head_q] || flush_all_i)
  `FLU_ASSERT(RestoreWithFlush_A, restore_valid_i |-> flush_all_i)
  for (genvar out = 0; out < DeliverWidth; out++) begin : g_choose_check
    `FLU_ASSERT(OneChoice_A, $onehot({choose_uop_q[out], choose_sync_q[out]}))
  end
  `FLU_ASSERT(CutWithOutput_A, cut_valid_i |-> ((|uq_valid_o) && uq_ready_i))
  `FLU_ASSERT(ProgressMade_A, take |-> emit[head_q])
  for (genvar slot = 0; slot < DeliverWidth; slot++) begin : g_zero_check
    `FLU_ASSERT(ZeroTestAgrees_A,
                (|active) |-> (reset_sync[slot] == (reset_point[slot] && (incoming[slot] != '0))))
  end
  // The sequencer ends a group at an entry start, and a uop-cache beat may
  // start up to three entries, of which the first writes its checkpoint
  `FLU_ASSERT(OneEntryStart_A, (take && !in_uop[head_q].from_uop_cache) |-> ($countones
                               (emit & entry_start) <= 1))
  `FLU_ASSERT(OffHoldsZero_A, (take && off_q) |=> (delta_now == '0))

  // A legacy uop of a multi-uop instruction that touches sp is the marked
  // first uop or finds a zero delta, so no uop of the instruction needs a
  // sync from a later one
  for (genvar slot = 0; slot < DeliverWidth; slot++) begin : g_mark_check
    `FLU_ASSERT(MarkCoversInstruction_A,
                (take && emit[slot] && !cached_group && touch[slot] && !single[slot]) |->
                    (inst_sp[slot] || (incoming[slot] == '0)))
  end
  `FLU_ASSERT(OffSwitchAtEntry_A, (off_d != off_q) |-> (toggle && (|(active & stop)) && !take))

  // Adjusted and rebased immediates are 12-bit I or S immediates
  for (genvar slot = 0; slot < DeliverWidth; slot++) begin : g_check
    `FLU_ASSERT(ShortImmediate_A,
                (take && emit[slot] && (absorb[slot] || rebase[slot])) |-> (in_uop[slot].uop.imm == 32'($signed(
                    in_uop[slot].uop.imm[SpDeltaWidth-1:0]
                ))))
  end

  `FLU_ASSERT_KNOWN(OutValidKnown_A, uq_valid_o)
  `FLU_COVER(SplitGroup_C, take && !done)
  `FLU_COVER(Overflow_C, take && (|(overflow & emit)))
  `FLU_COVER(SyncEmitted_C, take && (|(sync & emit)))

endmodule
