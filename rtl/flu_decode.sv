// ============================================================================
// flu_decode.sv
// Decode stage with six decoders and early redirect
// ============================================================================

module flu_decode
  import flu_pkg::*;
  import flu_decode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Aligner
    input  logic       [DecodeWidth-1:0] slot_valid_i,
    input  inst_slot_t                   slot_i      [DecodeWidth],
    output logic                         slot_ready_o,

    // Sequencer
    output logic     [DecodeWidth-1:0] dec_valid_o,
    output dec_uop_t                   dec_o      [DecodeWidth],
    input  logic                       dec_ready_i,

    // FTQ
    output logic                            dec_redirect_valid_o,
    output dec_redirect_t                   dec_redirect_o,
    output logic          [DecodeWidth-1:0] dec_cf_valid_o,
    output dec_cf_t                         dec_cf_o            [DecodeWidth],

    // Flush and state
    input logic         flush_all_i,
    input fetch_flush_t fetch_flush_i,
    input context_t     context_i,
    input cfg_t         cfg_i
);

  `include "flu_assert.svh"

  // Only the privilege is read. Checks that need machine state stay with
  // the back end.
  logic unused_state;

  assign unused_state = ^{context_i.satp, context_i.single_step, cfg_i};

  // --------------------------------------------------------------------------
  // Decoders
  // --------------------------------------------------------------------------

  dec_uop_t     decoded[DecodeWidth];
  dec_cf_info_t cf_info[DecodeWidth];

  for (genvar i = 0; i < DecodeWidth; i++) begin : g_decoder
    flu_decoder u_decoder (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .slot_i   (slot_i[i]),
        .priv_i   (context_i.priv),
        .dec_o    (decoded[i]),
        .cf_info_o(cf_info[i])
    );
  end

  // --------------------------------------------------------------------------
  // Input filter
  // --------------------------------------------------------------------------

  logic                   squash_q;
  logic                   squash_d;
  logic [DecodeWidth-1:0] keep;

  // A partial flush drops a suffix of the group, because slots are in FTQ
  // order.
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      keep[i] = slot_valid_i[i] && !squash_q && !flush_all_i;
      if (fetch_flush_i.valid) begin
        if (fetch_flush_i.all || !ftq_older(slot_i[i].ftq, fetch_flush_i.from)) begin
          keep[i] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Early redirect
  // --------------------------------------------------------------------------

  logic [DecodeWidth-1:0] missed_jump;
  logic [DecodeWidth-1:0] wrong_target;
  logic [DecodeWidth-1:0] false_hit;
  logic [DecodeWidth-1:0] open_half;
  logic [DecodeWidth-1:0] redirect;
  logic [DecodeWidth-1:0] redirect_first;
  logic [DecodeWidth-1:0] older_redirect;

  // A predicted end on the first half of a 32-bit instruction is a false
  // hit whatever the instruction is. A slot at offset 15 with that mark is
  // only the first half. It is dropped, and the entry is cut ahead of it.
  // The conditions read the control-transfer facts of the encoding and the
  // fetch fault only, so an illegal instruction at a predicted end is a
  // false hit, and the select never waits for the legality decode.
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      logic predicted;
      logic split;
      logic faulted;
      split = slot_i[i].end_split;
      predicted = slot_i[i].entry_end && slot_i[i].pred_taken && !split;
      faulted = (slot_i[i].fault != FF_NONE);
      open_half[i] = split && !slot_i[i].rvc && (slot_i[i].offset == offset_t'(Parcels - 1));
      missed_jump[i] = cf_info[i].jump && !predicted && !open_half[i];
      wrong_target[i] = cf_info[i].direct && predicted && !cf_info[i].target_match;
      false_hit[i]    = open_half[i] ||
                        (predicted && !cf_info[i].transfer && !faulted) ||
                        (split && !cf_info[i].jump && !faulted);
      redirect[i] = keep[i] && (missed_jump[i] || wrong_target[i] || false_hit[i]);
    end

    for (int i = 0; i < DecodeWidth; i++) begin
      older_redirect[i] = |(redirect & DecodeWidth'((1 << i) - 1));
    end
    redirect_first = redirect & ~older_redirect;
  end

  // --------------------------------------------------------------------------
  // Fault stop
  // --------------------------------------------------------------------------

  // Nothing is delivered behind a fault uop until the back end redirects.
  // The slots behind it are dropped and the aligner is held. The stop reads
  // the legality of the whole decode and reaches only the valid bits, never
  // the redirect select.
  logic     [DecodeWidth-1:0] fault;
  logic     [DecodeWidth-1:0] older_fault;
  logic                       stop_q;
  logic                       stop_d;
  ftq_ptr_t                   stop_ftq_q;
  ftq_ptr_t                   stop_ftq_d;

  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      fault[i] = keep[i] && !older_redirect[i] && !open_half[i] &&
                 (decoded[i].uop.cls == CLS_FAULT);
    end
    for (int i = 0; i < DecodeWidth; i++) begin
      older_fault[i] = |(fault & DecodeWidth'((1 << i) - 1));
    end
  end

  // Every slot forms its own record, and the first redirecting slot picks
  // one by an AND-OR, which keeps the select from chaining through the slots
  dec_redirect_t slot_redirect [DecodeWidth];
  dec_redirect_t redirect_next;

  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      slot_redirect[i]             = '0;
      slot_redirect[i].ftq         = slot_i[i].ftq;
      slot_redirect[i].offset      = slot_i[i].offset;
      slot_redirect[i].end_parcel  = cf_info[i].end_parcel;
      slot_redirect[i].return_addr = cf_info[i].next_pc;
      if (open_half[i]) begin
        slot_redirect[i].kind        = DRD_FALSE_HIT;
        slot_redirect[i].end_parcel  = parcel_t'(Parcels - 2);
        slot_redirect[i].taken       = 1'b0;
        slot_redirect[i].cf          = CF_NONE;
        slot_redirect[i].target      = slot_i[i].pc;
        slot_redirect[i].stale_start = 1'b1;
      end else if (false_hit[i]) begin
        slot_redirect[i].kind   = DRD_FALSE_HIT;
        slot_redirect[i].taken  = 1'b0;
        slot_redirect[i].cf     = CF_NONE;
        slot_redirect[i].target = cf_info[i].next_pc;
      end else begin
        slot_redirect[i].kind   = missed_jump[i] ? DRD_MISSED_JUMP : DRD_WRONG_TARGET;
        slot_redirect[i].taken  = 1'b1;
        slot_redirect[i].cf     = decoded[i].uop.cf;
        slot_redirect[i].target = cf_info[i].target;
      end
    end

    redirect_next = '0;
    for (int i = 0; i < DecodeWidth; i++) begin
      redirect_next = redirect_next |
          (slot_redirect[i] & {$bits(dec_redirect_t) {redirect_first[i]}});
    end
  end

  // --------------------------------------------------------------------------
  // Stage register and skid
  // --------------------------------------------------------------------------

  // The aligner sees a ready taken from the skid register alone, so the
  // sequencer's group logic never reaches it in the same cycle. A group that
  // arrives while the stage register is held waits in the skid.
  logic     [DecodeWidth-1:0] dec_valid_q;
  logic     [DecodeWidth-1:0] dec_valid_d;
  dec_uop_t                   dec_q        [DecodeWidth];
  logic     [DecodeWidth-1:0] skid_valid_q;
  logic     [DecodeWidth-1:0] skid_valid_d;
  dec_uop_t                   skid_q       [DecodeWidth];
  dec_uop_t                   incoming     [DecodeWidth];
  logic                       stage_free;
  logic                       skid_full;
  logic                       capture;
  logic     [DecodeWidth-1:0] accepted;

  assign skid_full    = |skid_valid_q;
  assign slot_ready_o = !skid_full && !stop_q;
  assign stage_free   = !dec_valid_q[0] || dec_ready_i;
  assign capture      = slot_ready_o && slot_valid_i[0];
  assign accepted     = keep & ~older_redirect & ~open_half & ~older_fault;

  // Entry ends added by the redirect
  always_comb begin
    for (int i = 0; i < DecodeWidth; i++) begin
      incoming[i] = decoded[i];
      if (redirect_first[i]) incoming[i].entry_end = 1'b1;
    end

    // An open-half cut ends the entry at the instruction before it
    for (int i = 0; i < DecodeWidth - 1; i++) begin
      if (redirect_first[i+1] && open_half[i+1] && slot_i[i].ftq == slot_i[i+1].ftq) begin
        incoming[i].entry_end = 1'b1;
      end
    end
  end

  always_comb begin
    dec_valid_d  = dec_valid_q;
    skid_valid_d = skid_valid_q;
    if (fetch_flush_i.valid && !fetch_flush_i.all) begin
      for (int i = 0; i < DecodeWidth; i++) begin
        if (!ftq_older(dec_q[i].ftq, fetch_flush_i.from)) dec_valid_d[i] = 1'b0;
        if (!ftq_older(skid_q[i].ftq, fetch_flush_i.from)) skid_valid_d[i] = 1'b0;
      end
    end

    if (stage_free) begin
      if (skid_full) begin
        dec_valid_d  = skid_valid_d;
        skid_valid_d = '0;
      end else if (capture) begin
        dec_valid_d = accepted;
      end else begin
        dec_valid_d = '0;
      end
    end else if (capture) begin
      skid_valid_d = accepted;
    end

    if (flush_all_i) begin
      dec_valid_d  = '0;
      skid_valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q  <= '0;
      skid_valid_q <= '0;
    end else begin
      dec_valid_q  <= dec_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  // Datapath without reset. The skid is written on every capture, whether
  // the stage register takes the group or not, so the sequencer's late
  // ready reaches only the stage register and the valid bits. A skid write
  // that the stage register also takes is never read, because the skid is
  // then left empty.
  always_ff @(posedge clk_i) begin
    if (stage_free && skid_full) begin
      dec_q <= skid_q;
    end else if (stage_free && capture) begin
      dec_q <= incoming;
    end
    if (capture) begin
      skid_q <= incoming;
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign dec_o       = dec_q;

  // --------------------------------------------------------------------------
  // FTQ reports
  // --------------------------------------------------------------------------

  logic                            redirect_valid_q;
  dec_redirect_t                   redirect_q;
  logic          [DecodeWidth-1:0] cf_valid_q;
  dec_cf_t                         cf_q             [DecodeWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_valid_q <= 1'b0;
      cf_valid_q       <= '0;
      squash_q         <= 1'b0;
      stop_q           <= 1'b0;
      stop_ftq_q       <= '0;
    end else begin
      redirect_valid_q <= capture && (|redirect_first);
      for (int i = 0; i < DecodeWidth; i++) begin
        cf_valid_q[i] <= capture && accepted[i] && (decoded[i].uop.cf != CF_NONE);
      end
      squash_q   <= squash_d;
      stop_q     <= stop_d;
      stop_ftq_q <= stop_ftq_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      redirect_q <= redirect_next;
      for (int i = 0; i < DecodeWidth; i++) begin
        cf_q[i].ftq        <= slot_i[i].ftq;
        cf_q[i].end_parcel <= cf_info[i].end_parcel;
        cf_q[i].cf         <= decoded[i].uop.cf;
      end
    end
  end

  // Slots that arrive after a redirect and before the FTQ's flush are on the
  // wrong path and are dropped here.
  always_comb begin
    squash_d = squash_q;
    if (capture && (|redirect_first)) squash_d = 1'b1;
    if (flush_all_i || (fetch_flush_i.valid && fetch_flush_i.all)) squash_d = 1'b0;
  end

  // A partial flush that removes the faulting entry ends the stop. The fetch
  // flush of a decode redirect keeps it, because that flush leaves the stage
  // register and the fault uop in it. A fault captured in the cycle of a
  // partial flush is older than the flush, because the input filter drops
  // every younger slot, so the capture sets the stop whatever the flush.
  always_comb begin
    stop_d     = stop_q;
    stop_ftq_d = stop_ftq_q;
    if (fetch_flush_i.valid && !fetch_flush_i.all && !ftq_older(stop_ftq_q, fetch_flush_i.from)) begin
      stop_d = 1'b0;
    end
    if (capture && (|fault)) begin
      stop_d = 1'b1;
      for (int i = DecodeWidth - 1; i >= 0; i--) begin
        if (fault[i]) stop_ftq_d = slot_i[i].ftq;
      end
    end
    if (flush_all_i) stop_d = 1'b0;
  end

  assign dec_redirect_valid_o = redirect_valid_q;
  assign dec_redirect_o       = redirect_q;
  assign dec_cf_valid_o       = cf_valid_q;
  assign dec_cf_o             = cf_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic                   dec_stall;
  logic [DecodeWidth-1:0] dec_fault;

  for (genvar i = 0; i < DecodeWidth; i++) begin : g_dec_fault
    assign dec_fault[i] = dec_valid_q[i] && (dec_q[i].uop.cls == CLS_FAULT);
  end

  assign dec_stall = (dec_valid_o != '0) && !dec_ready_i && !flush_all_i && !fetch_flush_i.valid;

  `FLU_ASSERT(SlotValidContiguous_A, ((slot_valid_i + 1'b1) & slot_valid_i) == '0)
  `FLU_ASSERT(DecValidContiguous_A, ((dec_valid_o + 1'b1) & dec_valid_o) == '0)
  `FLU_ASSERT(DecHeldUntilReady_A, dec_stall |=> $stable(dec_valid_o))
  `FLU_ASSERT(RedirectPulse_A, dec_redirect_valid_o |=> !dec_redirect_valid_o)
  `FLU_ASSERT(CfOnlyWithGroup_A, (dec_cf_valid_o != '0) |-> $past(capture))
  `FLU_ASSERT(RedirectOneHot_A, $onehot0(redirect_first))
  `FLU_ASSERT(SkidValidContiguous_A, ((skid_valid_q + 1'b1) & skid_valid_q) == '0)
  `FLU_ASSERT(SkidBehindStage_A, skid_full |-> dec_valid_q[0])
  `FLU_ASSERT(FaultLastInGroup_A, ((dec_fault << 1) & dec_valid_q) == '0)
  `FLU_ASSERT(FaultCaptureStops_A, (capture && (|fault) && !flush_all_i) |=> stop_q)
  `FLU_ASSERT_KNOWN(DecValidKnown_A, dec_valid_o)

endmodule
