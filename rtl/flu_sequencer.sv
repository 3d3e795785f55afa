// ============================================================================
// flu_sequencer.sv
// Uop sequencer, vtype tracker and vector cracker
// ============================================================================

module flu_sequencer
  import flu_pkg::*;
  import flu_seq_pkg::*;
#(
    // Register in place of the stack-pointer tracker; clear it when the
    // tracker is placed between the sequencer and the queue
    parameter bit OutputStage = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Decode
    // --------------------------------------------------------------------------
    input  logic     [DecodeWidth-1:0] dec_valid_i,
    input  dec_uop_t                   dec_i      [DecodeWidth],
    output logic                       dec_ready_o,

    // --------------------------------------------------------------------------
    // Uop queue
    // --------------------------------------------------------------------------
    output logic    [DeliverWidth-1:0] uq_valid_o,
    output uq_uop_t                    uq_o      [DeliverWidth],
    output logic    [DeliverWidth-1:0] uq_sp_o,
    input  logic                       uq_ready_i,

    // --------------------------------------------------------------------------
    // Flush, restore, vtype return and retire
    // --------------------------------------------------------------------------
    input logic      flush_all_i,
    input logic      restore_valid_i,
    input vstate_t   restore_vstate_i,
    input sp_delta_t restore_sp_delta_i,
    input ftq_ptr_t  restore_ftq_i,
    input logic      restore_switch_i,

    input logic      vtype_return_valid_i,
    input vset_tag_t vtype_return_tag_i,
    input vtype_t    vtype_return_i,

    input logic     retire_valid_i,
    input ftq_ptr_t retire_ftq_i,

    // --------------------------------------------------------------------------
    // Uop-cache deliveries that carry a vsetvl tag
    // --------------------------------------------------------------------------
    input vstate_t   uc_vstate_i,
    input logic      uc_use_valid_i,
    input vset_tag_t uc_use_tag_i,
    input ftq_ptr_t  uc_use_ftq_i,

    // --------------------------------------------------------------------------
    // FTQ-entry checkpoints and events
    // --------------------------------------------------------------------------
    output logic      seq_ckpt_valid_o,
    output ftq_ptr_t  seq_ckpt_ftq_o,
    output vstate_t   seq_ckpt_vstate_o,
    output sp_delta_t seq_ckpt_sp_delta_o,

    output logic [3:0] uops_rom_o
);

  `include "flu_assert.svh"

  localparam int unsigned SlotWidth = $clog2(DecodeWidth + 1);

  typedef logic [SlotWidth-1:0] slot_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  slot_t                        head_q;
  slot_t                        head_d;
  logic                         entry_start_q;
  logic                         entry_start_d;
  slot_t                        engine_slot_q;
  logic                         engine_start_q;
  sp_delta_t                    sp_delta_q;
  logic                         active_q;
  logic                         halt_q;

  vstate_t                      vstate;
  logic                         tag_free;
  vset_tag_t                    tag_next;

  // --------------------------------------------------------------------------
  // Register stages
  // --------------------------------------------------------------------------

  logic      [DeliverWidth-1:0] stage1_valid_q;
  uq_uop_t                      stage1_q       [DeliverWidth];
  logic      [DeliverWidth-1:0] stage1_sp_q;
  logic      [DeliverWidth-1:0] out_valid;
  uq_uop_t                      out_uop        [DeliverWidth];
  logic      [DeliverWidth-1:0] out_sp;

  logic                         stage2_ready;
  logic                         stage1_ready;
  logic                         advance;

  assign stage1_ready = !(|stage1_valid_q) || stage2_ready;
  assign advance      = active_q && stage1_ready && !flush_all_i && !halt_q;

  // --------------------------------------------------------------------------
  // Slot properties
  // --------------------------------------------------------------------------

  logic    [DecodeWidth-1:0] live;
  logic    [DecodeWidth-1:0] dec_rom;
  logic    [DecodeWidth-1:0] special;
  logic    [DecodeWidth-1:0] vsetvl;
  logic    [DecodeWidth-1:0] carried;
  logic    [DecodeWidth-1:0] start;
  logic    [DecodeWidth-1:0] slot_sp;

  // Crack class and configuration facts of every slot, from the decoders
  crack_class_t              slot_class[DecodeWidth];

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_slot
    assign live[slot] = dec_valid_i[slot] && (slot_t'(slot) >= head_q);
    assign dec_rom[slot] = dec_i[slot].rom;
    assign special[slot] = dec_rom[slot] || is_vector(dec_i[slot].uop);
    assign slot_class[slot] = crack_class_t'(dec_i[slot].crack);
    assign vsetvl[slot] = slot_class[slot].vsetvl;
    assign slot_sp[slot] = names_sp(dec_i[slot].uop);

    // A carried instruction opens its entry, and the instruction ahead of it
    // ends short of the entry's end without entry_end
    assign carried[slot] = dec_i[slot].uop.offset == offset_t'(-1);
    if (slot == 0) begin : g_first
      assign start[slot] = entry_start_q || carried[slot];
    end else begin : g_next
      assign start[slot] = ((slot_t'(slot) == head_q) ? entry_start_q : dec_i[slot-1].entry_end) ||
                           carried[slot];
    end
  end

  // --------------------------------------------------------------------------
  // Scalar run
  // --------------------------------------------------------------------------

  logic     [DecodeWidth-1:0] take;
  slot_t                      run_end;
  vstate_t                    after           [DecodeWidth];
  vstate_t                    run_vstate;
  logic                       run_set;
  logic                       run_alloc;
  ftq_ptr_t                   run_alloc_ftq;
  logic                       run_ckpt;
  ftq_ptr_t                   run_ckpt_ftq;
  vstate_t                    run_ckpt_vstate;

  // Every slot is judged from the slots between the head and it, not by a
  // chain through the slots, because the run decides the load and the
  // checkpoint late in the cycle. The state before and after each slot
  // assumes that every slot from the head up to it is taken, which holds for
  // the taken slots that use it.
  logic    [DecodeWidth-1:0] in_run;
  logic    [DecodeWidth-1:0] block;
  logic    [DecodeWidth-1:0] run_start;
  vstate_t                   prior           [DecodeWidth];

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_run
    logic    start_ahead;
    logic    vsetvl_ahead;
    logic    blocked_ahead;
    logic    set_seen;
    logic    set_last_seen;
    vtype_t  set_last;

    always_comb begin
      start_ahead   = 1'b0;
      vsetvl_ahead  = 1'b0;
      blocked_ahead = 1'b0;
      for (int ahead = 0; ahead < slot; ahead++) begin
        if (slot_t'(ahead) >= head_q) begin
          start_ahead   = start_ahead || start[ahead];
          vsetvl_ahead  = vsetvl_ahead || vsetvl[ahead];
          blocked_ahead = blocked_ahead || block[ahead];
        end
      end
    end

    assign in_run[slot] = slot_t'(slot) >= head_q;
    assign block[slot] = !live[slot] || special[slot] || (start[slot] && start_ahead) ||
                         (vsetvl[slot] && (vsetvl_ahead || !tag_free));
    assign take[slot] = in_run[slot] && !block[slot] && !blocked_ahead;
    assign run_start[slot] = take[slot] && start[slot];

    // State before the slot: the last setter ahead of it, else the current
    // state. A vsetvl keeps the vtype field and a vsetvli keeps the tag.
    always_comb begin
      set_seen      = 1'b0;
      set_last_seen = 1'b0;
      set_last      = vstate.vtype;
      prior[slot]   = vstate;
      for (int ahead = slot - 1; ahead >= 0; ahead--) begin
        if ((slot_t'(ahead) >= head_q) && !set_last_seen && slot_class[ahead].sets_vtype) begin
          set_last_seen = 1'b1;
          set_last      = slot_class[ahead].set_vtype;
        end
        if ((slot_t'(ahead) >= head_q) && !set_seen &&
            (slot_class[ahead].sets_vtype || vsetvl[ahead])) begin
          set_seen             = 1'b1;
          prior[slot].unknown = vsetvl[ahead];
        end
      end
      prior[slot].vtype = set_last;
      if (vsetvl_ahead) begin
        prior[slot].tag = tag_next;
      end
    end

    always_comb begin
      after[slot] = prior[slot];
      if (vsetvl[slot]) begin
        after[slot].unknown = 1'b1;
        after[slot].tag     = tag_next;
      end else if (slot_class[slot].sets_vtype) begin
        after[slot].unknown = 1'b0;
        after[slot].vtype   = slot_class[slot].set_vtype;
      end
    end
  end

  // Run results by AND-OR over the taken slots; at most one taken slot
  // starts an entry and at most one is a vsetvl
  always_comb begin
    run_end         = slot_t'(DecodeWidth);
    run_set         = 1'b0;
    run_alloc       = |(take & vsetvl);
    run_alloc_ftq   = '0;
    run_ckpt        = |run_start;
    run_ckpt_ftq    = '0;
    run_ckpt_vstate = '0;
    run_vstate      = '0;
    for (int slot = DecodeWidth - 1; slot >= 0; slot--) begin
      if (in_run[slot] && block[slot]) begin
        run_end = slot_t'(slot);
      end
    end
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      run_set         = run_set || (take[slot] && slot_class[slot].sets_vtype);
      run_alloc_ftq   = run_alloc_ftq | (dec_i[slot].ftq & {$bits(ftq_ptr_t){take[slot] && vsetvl[slot]}});
      run_ckpt_ftq    = run_ckpt_ftq | (dec_i[slot].ftq & {$bits(ftq_ptr_t){run_start[slot]}});
      run_ckpt_vstate = run_ckpt_vstate | (prior[slot] & {$bits(vstate_t){run_start[slot]}});
      run_vstate      = run_vstate | (after[slot] & {$bits(vstate_t){take[slot] &&
                        ((slot == DecodeWidth - 1) || !take[(slot+1)%DecodeWidth])}});
    end
    if (!run_alloc) begin
      run_alloc_ftq = dec_i[0].ftq;
    end
    if (!run_ckpt) begin
      run_ckpt_ftq    = dec_i[0].ftq;
      run_ckpt_vstate = vstate;
    end
    if (!(|take)) begin
      run_vstate = vstate;
    end
  end

  // --------------------------------------------------------------------------
  // Engine load and control
  // --------------------------------------------------------------------------

  logic                    engine_busy;
  logic                    engine_first;
  logic                    engine_sp;
  logic                    engine_fault;
  logic                    engine_done;
  logic     [SeqWidth-1:0] engine_valid;
  uop_t                    engine_uop        [SeqWidth];

  logic                    next_live;
  logic                    next_special;
  logic                    engine_next_valid;
  ftq_ptr_t                engine_ftq;
  logic                    engine_rom;
  logic                    engine_entry_end;
  uop_t                    next_uop;
  crack_desc_t             next_desc;
  logic                    next_rom;
  logic                    next_start;
  logic                    load;
  logic                    group_done;
  slot_t                   engine_next;

  // The next ROM or vector instruction follows the scalar run, or the one
  // that the engine finishes, so that back-to-back sequences lose no cycle
  slot_t                   next_slot;
  logic                    next_unknown;

  assign next_slot = engine_busy ? engine_next : run_end;
  assign next_unknown = engine_busy ? vstate.unknown : run_vstate.unknown;

  // Each slot's descriptor is found under the current vtype, in parallel
  // with the run that picks the slot. A vector instruction behind a
  // vsetvli or vsetivli of the run is therefore loaded in the next cycle.
  crack_desc_t slot_desc[DecodeWidth];

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_desc
    flu_seq_desc u_desc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .uop_i  (dec_i[slot].uop),
        .class_i(slot_class[slot]),
        .vtype_i(vstate.vtype),
        .desc_o (slot_desc[slot])
    );
  end

  // The engine loads only a live ROM or vector slot, and after a scalar run
  // that is the first slot from the head that is not live or is one. The
  // descriptor is therefore selected by that slot, which keeps the run's
  // entry-start and vsetvl stops off the descriptor register. The pick is
  // one-hot from the stops and from the engine's slot register, with no
  // slot number between them.
  logic [DecodeWidth-1:0] stop;
  logic [DecodeWidth-1:0] run_pick;
  logic [DecodeWidth-1:0] engine_pick;
  logic [DecodeWidth-1:0] desc_pick;

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_pick
    assign stop[slot] = in_run[slot] && (!live[slot] || special[slot]);
    if (slot == 0) begin : g_first
      assign run_pick[slot] = stop[slot];
    end else begin : g_next
      assign run_pick[slot] = stop[slot] && !(|stop[slot-1:0]);
    end
    assign engine_pick[slot] = (engine_next == slot_t'(slot));
  end

  assign desc_pick = engine_busy ? engine_pick : run_pick;

  // The descriptor is selected by an AND-OR of the slot decode, so that the
  // lengths of the slots stay in front of the select in synthesis instead
  // of being shared behind it. Without a pick it is zero and never loaded.
  always_comb begin
    next_desc = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      next_desc = next_desc | (slot_desc[slot] & {$bits(crack_desc_t){desc_pick[slot]}});
    end
  end

  always_comb begin
    next_live  = 1'b0;
    next_uop   = dec_i[0].uop;
    next_rom   = dec_i[0].rom;
    next_start = entry_start_q;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (slot_t'(slot) == next_slot) begin
        next_live  = live[slot];
        next_uop   = dec_i[slot].uop;
        next_rom   = dec_i[slot].rom;
        next_start = engine_busy ? (engine_entry_end || carried[slot]) : start[slot];
      end
    end
  end

  // A vector instruction is loaded only under a known vtype that is already
  // current; a ROM one at any time
  assign next_special = next_live && (next_rom || is_vector(next_uop));
  assign load = advance && (!engine_busy || engine_done) && next_special &&
                (next_rom || (!next_unknown && (engine_busy || !run_set)));

  // --------------------------------------------------------------------------
  // First uop of a head sequence
  // --------------------------------------------------------------------------

  // A ROM or vector instruction at the head of an idle engine sends its
  // first uop in the cycle it is loaded, from a step of its own slot's
  // descriptor, and the engine starts at the second uop. Otherwise a restart
  // to such an instruction would reach the queue one cycle after one to a
  // scalar. The slot is picked by the head register, not by the run's
  // stops, and the engine's output stays the last choice in front of the
  // first register stage. A one-uop instruction is loaded all the same and
  // the engine ends it in a cycle without output, which keeps the length
  // off dec_ready_o and the decode position.
  logic         [DecodeWidth-1:0] head_pick;
  logic                           head_path;
  crack_desc_t                    head_desc;
  logic         [            2:0] head_rom_count;
  rom_uop_t                       head_rom_row   [RomMaxUops];
  logic         [            2:0] head_rom_index [RomMaxUops];
  logic         [ CountWidth-1:0] head_total;
  uop_t                           head_uop;
  crack_state_t                   head_next;
  ftq_ptr_t                       head_ftq;
  logic                           head_rom;
  logic                           head_sp;

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_head_pick
    assign head_pick[slot] = (head_q == slot_t'(slot));
  end

  always_comb begin
    head_desc = '0;
    head_ftq  = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      head_desc = head_desc | (slot_desc[slot] & {$bits(crack_desc_t){head_pick[slot]}});
      head_ftq  = head_ftq | (dec_i[slot].ftq & {$bits(ftq_ptr_t){head_pick[slot]}});
    end
  end

  assign head_rom = |(head_pick & dec_rom);
  assign head_sp  = |(head_pick & slot_sp);
  assign head_path = !engine_busy && (|(head_pick & live & special)) && (head_rom || !vstate.unknown);

  for (genvar index = 0; index < RomMaxUops; index++) begin : g_head_rom_index
    assign head_rom_index[index] = 3'(index);
  end

  flu_seq_rom #(
      .ReadPorts(RomMaxUops)
  ) u_head_rom (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op_i   (head_desc.base.op),
      .index_i(head_rom_index),
      .count_o(head_rom_count),
      .uop_o  (head_rom_row)
  );

  // The fault replaces the count and the last flag in the step, so the
  // checks stay off the length here as well
  assign head_total = (head_desc.shape == SH_ROM) ? CountWidth'(head_rom_count) : head_desc.total;

  flu_seq_step u_head_step (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (head_desc),
      .total_i(head_total),
      .state_i('0),
      .rom_i  (head_rom_row[0]),
      .uop_o  (head_uop),
      .next_o (head_next)
  );

  assign engine_next = engine_slot_q + 1'b1;

  // Instruction held by the engine and the slot after it
  always_comb begin
    engine_next_valid = 1'b0;
    engine_ftq        = dec_i[0].ftq;
    engine_rom        = dec_i[0].rom;
    engine_entry_end  = dec_i[0].entry_end;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (slot_t'(slot) == engine_slot_q) begin
        engine_ftq       = dec_i[slot].ftq;
        engine_rom       = dec_i[slot].rom;
        engine_entry_end = dec_i[slot].entry_end;
      end
      if (slot_t'(slot) == engine_next) begin
        engine_next_valid = dec_valid_i[slot];
      end
    end
  end

  always_comb begin
    group_done = 1'b0;
    if (engine_busy) begin
      group_done = engine_done && !engine_next_valid;
    end else begin
      group_done = !next_live;
    end
  end

  assign dec_ready_o = advance && group_done;

  flu_seq_crack u_crack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_all_i),
      .load_i      (load),
      .load_desc_i (next_desc),
      .load_state_i(head_path ? head_next : '0),
      .busy_o      (engine_busy),
      .first_o     (engine_first),
      .sp_o        (engine_sp),
      .fault_o     (engine_fault),
      .out_valid_o (engine_valid),
      .out_uop_o   (engine_uop),
      .advance_i   (advance),
      .done_o      (engine_done)
  );

  // --------------------------------------------------------------------------
  // Stage 1 contents
  // --------------------------------------------------------------------------

  logic     [DeliverWidth-1:0] new_valid;
  uq_uop_t                     new_uop         [DeliverWidth];
  logic     [DeliverWidth-1:0] new_sp;
  logic                        new_ckpt;
  ftq_ptr_t                    new_ckpt_ftq;
  vstate_t                     new_ckpt_vstate;
  logic     [    VsetTags-1:0] new_use;
  logic     [    VsetTags-1:0] new_ckpt_use;
  logic     [    VsetTags-1:0] new_control;
  logic     [    VsetTags-1:0] new_control_young;
  ftq_ptr_t                    new_use_ftq;

  always_comb begin
    new_valid       = '0;
    new_sp          = '0;
    new_ckpt        = 1'b0;
    new_ckpt_ftq    = run_ckpt_ftq;
    new_ckpt_vstate = run_ckpt_vstate;
    for (int out = 0; out < DeliverWidth; out++) begin
      new_uop[out] = '0;
    end

    if (engine_busy) begin
      for (int out = 0; out < SeqWidth; out++) begin
        new_valid[out]        = engine_valid[out];
        new_uop[out].uop      = engine_uop[out];
        new_uop[out].ftq      = engine_ftq;
        new_uop[out].vstate   = vstate;
        new_uop[out].sp_delta = sp_delta_q;
        new_uop[out].from_rom = engine_rom;
      end
      new_sp[0]       = engine_first && engine_sp;
      new_ckpt        = engine_first && engine_start_q;
      new_ckpt_ftq    = engine_ftq;
      new_ckpt_vstate = vstate;
    end else if (head_path) begin
      new_valid[0]        = 1'b1;
      new_uop[0].uop      = head_uop;
      new_uop[0].ftq      = head_ftq;
      new_uop[0].vstate   = vstate;
      new_uop[0].sp_delta = sp_delta_q;
      new_uop[0].from_rom = head_rom;
      new_sp[0]           = head_sp;
      new_ckpt            = |(head_pick & start);
      new_ckpt_ftq        = head_ftq;
      new_ckpt_vstate     = vstate;
    end else begin
      // Taken slots are contiguous from the head
      for (int out = 0; out < DecodeWidth; out++) begin
        for (int slot = 0; slot < DecodeWidth; slot++) begin
          if (slot == int'(head_q) + out) begin
            new_valid[out]        = take[slot];
            new_uop[out].uop      = dec_i[slot].uop;
            new_uop[out].ftq      = dec_i[slot].ftq;
            new_uop[out].vstate   = after[slot];
            new_uop[out].sp_delta = sp_delta_q;
            new_uop[out].from_rom = 1'b0;
          end
        end
      end
      new_ckpt = run_ckpt;
    end
  end

  // Youngest FTQ entry given a uop this cycle. The uops of a cycle lie in at
  // most two entries, that one and the entry of the first uop, and each tag
  // is told which of the two its youngest control transfer lies in.
  always_comb begin
    new_use           = '0;
    new_ckpt_use      = '0;
    new_control       = '0;
    new_control_young = '0;
    new_use_ftq       = new_uop[0].ftq;
    for (int out = 0; out < DeliverWidth; out++) begin
      if (new_valid[out]) begin
        new_use_ftq = new_uop[out].ftq;
      end
    end
    for (int out = 0; out < DeliverWidth; out++) begin
      if (new_valid[out] && new_uop[out].vstate.unknown) begin
        new_use[new_uop[out].vstate.tag] = 1'b1;
        if (new_uop[out].uop.cf != CF_NONE) begin
          new_control[new_uop[out].vstate.tag] = 1'b1;
          if (new_uop[out].ftq == new_use_ftq) begin
            new_control_young[new_uop[out].vstate.tag] = 1'b1;
          end
        end
      end
    end
    if (new_ckpt && new_ckpt_vstate.unknown) begin
      new_ckpt_use[new_ckpt_vstate.tag] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Vtype tracker
  // --------------------------------------------------------------------------

  logic [VsetTags-1:0] delivered_vsetvl;
  logic                restore_check_q;
  ftq_ptr_t            restore_entry_q;
  logic                tag_drop;

  // A mispredict refetches from the entry after the restored one, and a trap
  // from the retire pointer, which is never younger than the restored entry.
  // After a trap the busy tags of the dropped entries would otherwise wait
  // for the retire of an entry that is refetched behind the stalled vsetvl.
  assign tag_drop = restore_check_q && !flush_all_i && dec_valid_i[0] &&
                    !ftq_older(restore_entry_q, dec_i[0].ftq);

  // Only a back-end restore arms the check. A path switch resumes at the
  // entry it names while the back end still holds every older uop, and it
  // leaves the check of an earlier back-end restore armed, because the
  // uop cache and the loop buffer deliver no vsetvl.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_check_q <= 1'b0;
      restore_entry_q <= '0;
    end else if (flush_all_i && restore_valid_i && !restore_switch_i) begin
      restore_check_q <= 1'b1;
      restore_entry_q <= restore_ftq_i;
    end else if (!flush_all_i && dec_valid_i[0]) begin
      restore_check_q <= 1'b0;
    end
  end

  always_comb begin
    delivered_vsetvl = '0;
    for (int out = 0; out < DeliverWidth; out++) begin
      if (out_valid[out] && uq_ready_i && !flush_all_i && out_uop[out].vstate.unknown &&
          (out_uop[out].uop.cls == CLS_VSET) && (out_uop[out].uop.op == OP_VSETVL)) begin
        delivered_vsetvl[out_uop[out].vstate.tag] = 1'b1;
      end
    end
  end

  flu_seq_vtype u_vtype (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_all_i),
      .restore_valid_i (flush_all_i && restore_valid_i),
      .restore_vstate_i(restore_vstate_i),
      .restore_ftq_i   (restore_ftq_i),
      .return_valid_i  (vtype_return_valid_i),
      .return_tag_i    (vtype_return_tag_i),
      .return_vtype_i  (vtype_return_i),
      .retire_valid_i  (retire_valid_i),
      .retire_ftq_i    (retire_ftq_i),
      .set_valid_i     (advance && !engine_busy && (|take)),
      .set_vstate_i    (run_vstate),
      .alloc_valid_i   (advance && !engine_busy && run_alloc),
      .alloc_ftq_i     (run_alloc_ftq),
      .use_i           (advance ? new_use : '0),
      .ckpt_use_i      (advance ? new_ckpt_use : '0),
      .control_i       (advance ? new_control : '0),
      .control_young_i (advance ? new_control_young : '0),
      .use_ftq_i       (new_use_ftq),
      .use_older_ftq_i (new_uop[0].ftq),
      .delivered_i     (delivered_vsetvl),
      .drop_valid_i    (tag_drop),
      .uc_vstate_i     (uc_vstate_i),
      .uc_use_valid_i  (uc_use_valid_i),
      .uc_use_tag_i    (uc_use_tag_i),
      .uc_use_ftq_i    (uc_use_ftq_i),
      .vstate_o        (vstate),
      .free_valid_o    (tag_free),
      .free_tag_o      (tag_next)
  );

  // --------------------------------------------------------------------------
  // Decode position
  // --------------------------------------------------------------------------

  logic last_entry_end;

  always_comb begin
    last_entry_end = entry_start_q;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (take[slot]) begin
        last_entry_end = dec_i[slot].entry_end;
      end
    end
  end

  always_comb begin
    head_d        = head_q;
    entry_start_d = entry_start_q;
    if (flush_all_i) begin
      head_d        = '0;
      entry_start_d = 1'b1;
    end else if (advance) begin
      if (engine_busy) begin
        if (engine_done) begin
          head_d        = group_done ? '0 : engine_next;
          entry_start_d = engine_entry_end;
        end
      end else begin
        head_d        = group_done ? '0 : run_end;
        entry_start_d = last_entry_end;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      entry_start_q  <= 1'b1;
      engine_slot_q  <= '0;
      engine_start_q <= 1'b0;
      sp_delta_q     <= '0;
    end else begin
      head_q        <= head_d;
      entry_start_q <= entry_start_d;
      if (load) begin
        engine_slot_q  <= next_slot;
        engine_start_q <= next_start;
      end
      if (flush_all_i && restore_valid_i) begin
        sp_delta_q <= restore_sp_delta_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------

  // Nothing is taken while the block is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Halt after an illegal crack
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
    end else if (flush_all_i) begin
      halt_q <= 1'b0;
    end else if (advance && engine_fault) begin
      halt_q <= 1'b1;
    end
  end

  logic      ckpt_valid_q;
  ftq_ptr_t  ckpt_ftq_q;
  vstate_t   ckpt_vstate_q;
  sp_delta_t ckpt_sp_delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= '0;
      stage1_sp_q    <= '0;
      ckpt_valid_q   <= 1'b0;
    end else begin
      ckpt_valid_q <= advance && new_ckpt;
      if (flush_all_i) begin
        stage1_valid_q <= '0;
        stage1_sp_q    <= '0;
      end else if (stage1_ready) begin
        stage1_valid_q <= advance ? new_valid : '0;
        stage1_sp_q    <= advance ? new_sp : '0;
      end
    end
  end

  // Payload registers are qualified by their valid bits
  always_ff @(posedge clk_i) begin
    if (stage1_ready) begin
      stage1_q <= new_uop;
    end
    if (advance && new_ckpt) begin
      ckpt_ftq_q      <= new_ckpt_ftq;
      ckpt_vstate_q   <= new_ckpt_vstate;
      ckpt_sp_delta_q <= sp_delta_q;
    end
  end

  if (OutputStage) begin : g_output_stage
    logic    [DeliverWidth-1:0] stage2_valid_q;
    uq_uop_t                    stage2_q       [DeliverWidth];
    logic    [DeliverWidth-1:0] stage2_sp_q;

    assign stage2_ready = !(|stage2_valid_q) || uq_ready_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage2_valid_q <= '0;
        stage2_sp_q    <= '0;
      end else if (flush_all_i) begin
        stage2_valid_q <= '0;
        stage2_sp_q    <= '0;
      end else if (stage2_ready) begin
        stage2_valid_q <= stage1_valid_q;
        stage2_sp_q    <= stage1_sp_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage2_ready) begin
        stage2_q <= stage1_q;
      end
    end

    assign out_valid = stage2_valid_q;
    assign out_uop   = stage2_q;
    assign out_sp    = stage2_sp_q;
  end else begin : g_no_output_stage
    assign stage2_ready = uq_ready_i;
    assign out_valid    = stage1_valid_q;
    assign out_uop      = stage1_q;
    assign out_sp       = stage1_sp_q;
  end

  assign uq_valid_o          = out_valid;
  assign uq_o                = out_uop;
  assign uq_sp_o             = out_sp;
  assign seq_ckpt_valid_o    = ckpt_valid_q;
  assign seq_ckpt_ftq_o      = ckpt_ftq_q;
  assign seq_ckpt_vstate_o   = ckpt_vstate_q;
  assign seq_ckpt_sp_delta_o = ckpt_sp_delta_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  always_comb begin
    uops_rom_o = '0;
    for (int out = 0; out < DeliverWidth; out++) begin
      if (out_valid[out] && out_uop[out].from_rom && uq_ready_i) begin
        uops_rom_o = uops_rom_o + 4'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(DecValidContiguous_A, ((dec_valid_i + DecodeWidth'(1)) & dec_valid_i) == '0)
  `FLU_ASSERT(UqValidContiguous_A, ((uq_valid_o + DeliverWidth'(1)) & uq_valid_o) == '0)
  `FLU_ASSERT(UqHeldWhileStalled_A,
              ((|uq_valid_o) && !uq_ready_i && !flush_all_i) |=> (uq_valid_o == $past(uq_valid_o)))
  `FLU_ASSERT(DecStableWhileHeld_A,
              ((|dec_valid_i) && !dec_ready_o && !flush_all_i) |=> (flush_all_i || ($past
              (dec_valid_i) == dec_valid_i)))
  `FLU_ASSERT(HeadInGroup_A, (head_q != '0) |-> dec_valid_i[head_q[2:0]] || flush_all_i)
  `FLU_ASSERT(EngineSlotValid_A, engine_busy |-> dec_valid_i[engine_slot_q[2:0]] || flush_all_i)
  `FLU_ASSERT(RestoreWithFlush_A, restore_valid_i |-> flush_all_i)
  `FLU_ASSERT(DescSlotLoaded_A, load |-> (desc_pick == (DecodeWidth'(1) << next_slot)))
  `FLU_ASSERT(SwitchIsRestore_A, restore_switch_i |-> restore_valid_i)
  `FLU_ASSERT(HeadPathLoads_A, (advance && head_path) |-> load && (next_slot == head_q))
  `FLU_ASSERT(HeadSpMarked_A, (head_path && names_sp(head_uop)) |-> head_sp)
  for (genvar out = 0; out < SeqWidth; out++) begin : g_sp_check
    `FLU_ASSERT(EngineSpMarked_A, (engine_valid[out] && names_sp(engine_uop[out])) |-> engine_sp)
  end
  `FLU_ASSERT_KNOWN(UqValidKnown_A, uq_valid_o)
  `FLU_ASSERT_KNOWN(DecReadyKnown_A, dec_ready_o)

endmodule
