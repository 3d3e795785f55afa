// ============================================================================
// flu_sp_tracker.sv
// Speculative stack-pointer delta and sync uops
// ============================================================================

module flu_sp_tracker
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Sequencer
    // --------------------------------------------------------------------------
    input  logic    [DeliverWidth-1:0] uq_valid_i,
    input  uq_uop_t                    uq_i      [DeliverWidth],
    output logic                       uq_ready_o,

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
  localparam int unsigned SumWidth = SpDeltaWidth + $clog2(DeliverWidth + 2);

  localparam reg_t StackReg = '{rclass: RC_INT, idx: RegIdxWidth'(2)};

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  sp_delta_t                    delta_q;
  logic                         off_q;
  logic                         first_q;
  ftq_ptr_t                     last_ftq_q;
  vstate_t                      last_vstate_q;
  slot_t                        head_q;
  logic      [DeliverWidth-1:0] out_valid_q;
  logic                         ckpt_valid_q;
  ftq_ptr_t                     ckpt_ftq_q;
  sp_delta_t                    ckpt_delta_q;
  vstate_t                      ckpt_vstate_q;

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

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------

  logic [DeliverWidth-1:0] active;
  logic [DeliverWidth-1:0] touch;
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
      logic                     single;
      logic                     immediate_add;
      logic                     memory;
      logic                     base_sp;
      logic                     other_sp;

      cls = in_uop[slot].uop.cls;
      op = in_uop[slot].uop.op;
      single = (in_uop[slot].uop.crack_idx == '0) && in_uop[slot].uop.last;

      immediate_add = (cls == CLS_ALU) && (op == OP_ADD) && (in_uop[slot].uop.src[1].rclass == RC_NONE);
      memory = (cls == CLS_LOAD) || (cls == CLS_STORE);
      base_sp = is_sp(in_uop[slot].uop.src[0]);
      other_sp = is_sp(in_uop[slot].uop.src[1]) || is_sp(in_uop[slot].uop.src[2]);

      active[slot] = in_valid[slot] && (slot_t'(slot) >= head_q);
      touch[slot] = is_sp(in_uop[slot].uop.dst) || base_sp || other_sp;
      adjust_form[slot] = single && immediate_add && is_sp(in_uop[slot].uop.dst) && base_sp;
      rebase_form[slot] = single && (memory || immediate_add) && base_sp && !other_sp &&
          !is_sp(in_uop[slot].uop.dst);

      previous_ftq = (slot == 0) ? last_ftq_q : in_uop[(slot==0)?0 : slot-1].ftq;
      entry_start[slot] = active[slot] &&
          ((first_q && (slot_t'(slot) == head_q)) || (in_uop[slot].ftq != previous_ftq));
    end
  end

  // A multi-uop instruction syncs ahead of its first uop when any of its uops
  // in this group touches sp, so that the sync retires before the whole
  // instruction and not between two of its uops.
  always_comb begin
    logic later;
    later = 1'b0;
    for (int slot = DeliverWidth - 1; slot >= 0; slot--) begin
      inst_touch[slot] = touch[slot] || (!in_uop[slot].uop.last && later);
      later            = in_valid[slot] && inst_touch[slot];
    end
  end

  // The disable bit switches at the first uop of an FTQ entry. A change
  // stops the group at that uop and loads the bit in a cycle of its own, so
  // that the sums below read the registered bit and never wait for the
  // entry compare.
  logic                    toggle;
  logic [DeliverWidth-1:0] stop;

  assign toggle = cfg_i.sp_tracker_off != off_q;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      seen = seen || entry_start[slot];
      stop[slot] = toggle && seen;
      absorb[slot] = active[slot] && !off_q && adjust_form[slot];
      rebase[slot] = active[slot] && !off_q && rebase_form[slot];
      reset_point[slot] = active[slot] && (off_q || (inst_touch[slot] && !adjust_form[slot] &&
                                                     !rebase_form[slot]));
    end
  end

  // --------------------------------------------------------------------------
  // Delta prefix sums
  // --------------------------------------------------------------------------

  // Each slot sums the adjustments since the last reset point ahead of it,
  // plus the current delta when there is none. The sums are written flat so
  // that synthesis builds each one as a single carry-save tree.
  localparam int unsigned Terms = DeliverWidth + 1;

  // The carry-save tree below is laid out for nine terms
  if (Terms != 9) begin : g_terms_check
    $error("flu_sp_tracker: the zero test needs DeliverWidth = 8");
  end

  sum_t incoming  [DeliverWidth];
  sum_t total     [DeliverWidth];
  sum_t adjustment[DeliverWidth];
  sum_t own       [DeliverWidth];
  sum_t term      [DeliverWidth] [Terms];

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      sum_t immediate;
      immediate        = sum_t'($signed(in_uop[slot].uop.imm[SpDeltaWidth-1:0]));
      adjustment[slot] = absorb[slot] ? immediate : '0;
      own[slot]        = (absorb[slot] || rebase[slot]) ? immediate : '0;
    end
  end

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      logic live;
      sum_t sum;
      live = 1'b1;
      sum  = '0;
      for (int earlier = 0; earlier < Terms; earlier++) begin
        term[slot][earlier] = '0;
      end
      for (int earlier = slot - 1; earlier >= 0; earlier--) begin
        if (live) begin
          sum                 = sum + adjustment[earlier];
          term[slot][earlier] = adjustment[earlier];
        end
        live = live && !reset_point[earlier];
      end
      if (live) begin
        sum                      = sum + sum_t'(delta_q);
        term[slot][DeliverWidth] = sum_t'(delta_q);
      end
      incoming[slot] = sum;
      total[slot]    = sum + own[slot];
    end
  end

  // The sync decision tests the incoming sum for zero on its carry-save form,
  // because the carry-propagate add would sit in front of the output select.
  // A + B is zero exactly when A ^ B equals (A | B) shifted left by one.
  function automatic void carry_save(input sum_t x, input sum_t y, input sum_t z, output sum_t sum,
                                     output sum_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic logic sum_nonzero(sum_t terms[Terms]);
    sum_t left;
    sum_t right;
    sum_t level1[6];
    sum_t level2[4];
    sum_t level3[3];
    for (int k = 0; k < 3; k++) begin
      carry_save(terms[3*k], terms[3*k+1], terms[3*k+2], level1[2*k], level1[2*k+1]);
    end
    for (int k = 0; k < 2; k++) begin
      carry_save(level1[3*k], level1[3*k+1], level1[3*k+2], level2[2*k], level2[2*k+1]);
    end
    carry_save(level2[0], level2[1], level2[2], level3[0], level3[1]);
    level3[2] = level2[3];
    carry_save(level3[0], level3[1], level3[2], left, right);
    return (left ^ right) != ((left | right) << 1);
  endfunction

  // --------------------------------------------------------------------------
  // Sync uops and overflow
  // --------------------------------------------------------------------------

  logic      [DeliverWidth-1:0] overflow;
  logic      [DeliverWidth-1:0] reset_sync;
  logic      [DeliverWidth-1:0] sync;
  logic      [DeliverWidth-1:0] past_overflow;
  sp_delta_t                    sync_delta    [DeliverWidth];
  sp_delta_t                    delta_after   [DeliverWidth];

  function automatic logic fits_delta(logic [SumWidth-SpDeltaWidth:0] upper);
    return (upper == '0) || (upper == '1);
  endfunction

  // An overflowing adjustment syncs the delta it found and then starts from
  // its own immediate
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      overflow[slot]      = absorb[slot] && !fits_delta(total[slot][SumWidth-1:SpDeltaWidth-1]);
      reset_sync[slot]    = reset_point[slot] && sum_nonzero(term[slot]);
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
  pos_t                     base    [DeliverWidth];
  pos_t                     position[DeliverWidth];
  logic  [DeliverWidth-1:0] emit;
  logic                     done;
  slot_t                    head_d;

  always_comb begin
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      pos_t syncs;
      syncs = '0;
      for (int earlier = 0; earlier < slot; earlier++) begin
        syncs = syncs + pos_t'(reset_sync[earlier]);
      end
      base[slot] = pos_t'(slot) - pos_t'(head_q) + syncs;
      position[slot] = base[slot] + pos_t'(sync[slot]);
      emit[slot] = active[slot] && (position[slot] < pos_t'(DeliverWidth)) && !past_overflow[slot] &&
          !stop[slot];
    end
  end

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
        rewritten[slot].uop.imm = 32'($signed(total[slot][SpDeltaWidth:0]));
      end

      // A vtype setter's own vstate is the one after it
      previous_vstate = (slot == 0) ? last_vstate_q : in_uop[(slot==0)?0 : slot-1].vstate;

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
            (sync[slot] ? (base[slot] == pos_t'(out - 1)) : (base[slot] == pos_t'(out)));
        choose_sync_d[out][slot] = emit[slot] && sync[slot] && (base[slot] == pos_t'(out));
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

  logic      advance;
  logic      take;
  sp_delta_t delta_d;
  logic      off_d;
  ftq_ptr_t  last_ftq_d;
  vstate_t   last_vstate_d;
  logic      ckpt_valid_d;
  ftq_ptr_t  ckpt_ftq_d;
  sp_delta_t ckpt_delta_d;
  vstate_t   ckpt_vstate_d;

  assign advance    = !(|out_valid_q) || uq_ready_i;
  assign take    = advance && !flush_all_i && !cut_valid_i && (|(active & ~stop));

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (flush_all_i || cut_valid_i || (take && done)) begin
      skid_valid_d = '0;
    end else if (!skid_full) begin
      skid_valid_d = uq_valid_i;
    end
  end

  always_comb begin
    delta_d       = delta_q;
    off_d         = off_q;
    last_ftq_d    = last_ftq_q;
    last_vstate_d = last_vstate_q;
    ckpt_valid_d  = 1'b0;
    ckpt_ftq_d    = ckpt_ftq_q;
    ckpt_delta_d  = ckpt_delta_q;
    ckpt_vstate_d = ckpt_vstate_q;
    if (toggle && (|(active & stop))) begin
      off_d = cfg_i.sp_tracker_off;
    end
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (emit[slot]) begin
        delta_d       = delta_after[slot];
        last_ftq_d    = in_uop[slot].ftq;
        last_vstate_d = in_uop[slot].vstate;
      end
      if (emit[slot] && entry_start[slot] && !ckpt_valid_d) begin
        ckpt_valid_d = 1'b1;
        ckpt_ftq_d = in_uop[slot].ftq;
        ckpt_delta_d = sync_delta[slot];
        ckpt_vstate_d = (slot == 0) ? last_vstate_q : in_uop[(slot==0)?0 : slot-1].vstate;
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
      ckpt_ftq_q    <= '0;
      ckpt_delta_q  <= '0;
      ckpt_vstate_q <= '0;
    end else if (flush_all_i) begin
      out_valid_q  <= '0;
      skid_valid_q <= '0;
      pick_q       <= '{default: '0};
      head_q       <= '0;
      first_q      <= 1'b1;
      ckpt_valid_q <= 1'b0;
      if (restore_valid_i) begin
        delta_q       <= restore_sp_delta_i;
        last_vstate_q <= restore_vstate_i;
      end
    end else if (cut_valid_i) begin
      // A trimmed group drops everything the tracker took after it
      out_valid_q   <= '0;
      skid_valid_q  <= '0;
      pick_q        <= '{default: '0};
      head_q        <= '0;
      first_q       <= 1'b1;
      ckpt_valid_q  <= 1'b0;
      delta_q       <= cut_delta_i;
      last_vstate_q <= cut_vstate_i;
    end else begin
      skid_valid_q <= skid_valid_d;
      for (int slot = 0; slot < DeliverWidth; slot++) begin
        pick_q[slot] <= {PickCopies{skid_valid_d[slot]}};
      end
      ckpt_valid_q <= take && ckpt_valid_d;
      ckpt_ftq_q <= ckpt_ftq_d;
      ckpt_delta_q <= ckpt_delta_d;
      ckpt_vstate_q <= ckpt_vstate_d;
      if (advance) begin
        out_valid_q <= out_valid_d;
      end
      if (advance) begin
        off_q <= off_d;
      end
      if (take) begin
        delta_q       <= delta_d;
        first_q       <= 1'b0;
        last_ftq_q    <= last_ftq_d;
        last_vstate_q <= last_vstate_d;
        head_q        <= head_d;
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
      start_delta_q  <= delta_q;
      start_vstate_q <= last_vstate_q;
    end
    if (!skid_full) begin
      skid_q <= uq_i;
    end
  end

  assign uq_valid_o         = out_valid_q;
  assign uq_o               = out_uop;
  assign sp_ckpt_valid_o    = ckpt_valid_q;
  assign sp_ckpt_ftq_o      = ckpt_ftq_q;
  assign sp_ckpt_delta_o    = ckpt_delta_q;
  assign sp_ckpt_vstate_o   = ckpt_vstate_q;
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
  `FLU_ASSERT(OffHoldsZero_A, (take && off_q) |=> (delta_q == '0))
  `FLU_ASSERT(OffSwitchAtEntry_A, (off_d != off_q) |-> (toggle && (|(active & stop))))

  // Adjusted and rebased immediates are 12-bit I or S immediates
  for (genvar slot = 0; slot < DeliverWidth; slot++) begin : g_check
    `FLU_ASSERT(ShortImmediate_A,
                (take && (absorb[slot] || rebase[slot])) |-> (in_uop[slot].uop.imm == 32'($signed(
                    in_uop[slot].uop.imm[SpDeltaWidth-1:0]
                ))))
  end

  `FLU_ASSERT_KNOWN(OutValidKnown_A, uq_valid_o)
  `FLU_COVER(SplitGroup_C, take && !done)
  `FLU_COVER(Overflow_C, take && (|(overflow & emit)))
  `FLU_COVER(SyncEmitted_C, take && (|(sync & emit)))

endmodule
