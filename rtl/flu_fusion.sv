// ============================================================================
// flu_fusion.sv
// Macro-op fusion of adjacent decoded pairs
// ============================================================================

module flu_fusion
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Decode
    // --------------------------------------------------------------------------
    input  logic     [DecodeWidth-1:0] dec_valid_i,
    input  dec_uop_t                   dec_i      [DecodeWidth],
    output logic                       dec_ready_o,

    // --------------------------------------------------------------------------
    // Sequencer
    // --------------------------------------------------------------------------
    output logic     [DecodeWidth-1:0] dec_valid_o,
    output dec_uop_t                   dec_o      [DecodeWidth],
    input  logic                       dec_ready_i,

    // --------------------------------------------------------------------------
    // Control
    // --------------------------------------------------------------------------
    input cfg_t     cfg_i,
    input context_t context_i,
    input logic     fuse_suppress_i,
    input logic     flush_all_i
);

  `include "flu_assert.svh"

  localparam int unsigned Pairs = DecodeWidth - 1;
  localparam int unsigned CountWidth = $clog2(FuseMax + 1);
  localparam int unsigned KindCount = 7;

  typedef logic [CountWidth-1:0] count_t;

  // --------------------------------------------------------------------------
  // Configuration in force
  // --------------------------------------------------------------------------

  // The disable bits are sampled only when the next group starts an FTQ
  // entry and no group is held, so one entry is fused under one value and a
  // held group never changes at the output. The configuration is registered
  // every cycle and picked in the following one by registered flags, which
  // keeps the sequencer's late ready off the sampled bits.
  logic                 boundary_d;
  logic                 boundary_q;
  logic                 held_q;
  logic                 fresh;
  logic                 fusion_off;
  logic [KindCount-1:0] pair_off;
  logic                 fusion_off_q;
  logic [KindCount-1:0] pair_off_q;
  logic                 cfg_fusion_off_q;
  logic [KindCount-1:0] cfg_pair_off_q;
  logic                 suppress_q;
  logic                 transfer;
  logic                 hold;
  logic                 last_entry_end;

  assign transfer = dec_valid_i[0] && dec_ready_i && !flush_all_i;
  assign hold     = dec_valid_i[0] && !dec_ready_i && !flush_all_i;

  always_comb begin
    last_entry_end = 1'b0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (dec_valid_i[slot]) begin
        last_entry_end = dec_i[slot].entry_end;
      end
    end
  end

  always_comb begin
    boundary_d = boundary_q;
    if (flush_all_i) begin
      boundary_d = 1'b1;
    end else if (transfer) begin
      boundary_d = last_entry_end;
    end
  end

  assign fresh      = boundary_q && !held_q;
  assign fusion_off = fresh ? cfg_fusion_off_q : fusion_off_q;
  assign pair_off   = fresh ? cfg_pair_off_q : pair_off_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_q       <= 1'b1;
      held_q           <= 1'b0;
      fusion_off_q     <= 1'b0;
      pair_off_q       <= '0;
      cfg_fusion_off_q <= 1'b0;
      cfg_pair_off_q   <= '0;
      suppress_q       <= 1'b0;
    end else begin
      boundary_q       <= boundary_d;
      held_q           <= hold;
      fusion_off_q     <= fusion_off;
      pair_off_q       <= pair_off;
      cfg_fusion_off_q <= cfg_i.fusion_off;
      cfg_pair_off_q   <= cfg_i.fuse_pair_off;

      if (fuse_suppress_i) begin
        suppress_q <= 1'b1;
      end else if (transfer) begin
        suppress_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pair match
  // --------------------------------------------------------------------------

  // Indexed by fuse_kind_e, bit 0 unused
  logic       [KindCount:0] pair_disable;
  logic       [  Pairs-1:0] candidate;
  fuse_kind_e               kind         [Pairs];
  uop_t                     fused        [Pairs];

  assign pair_disable = {pair_off, 1'b0};

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    dec_uop_t        head;
    dec_uop_t        tail;
    uop_t            first;
    uop_t            second;
    reg_t            rd;
    logic            plain;
    logic            upper;
    logic            shift;
    logic            add;
    logic            tail_addi;
    logic            tail_jalr;
    logic            tail_ld;
    logic            tail_srli;
    logic            tail_add;
    logic            add_first;
    reg_t            add_other;
    logic     [19:0] upper_sum;
    logic            upper_overflow;
    logic            allowed;
    logic            unused_fields;

    assign head = dec_i[pair];
    assign tail = dec_i[pair+1];
    assign first = head.uop;
    assign second = tail.uop;
    assign rd = first.dst;

    // Only some fields of the second instruction take part in the match, and
    // the crack class of neither
    assign unused_fields = ^{tail, second, head.crack};

    // Both from one FTQ entry, neither a fault, ROM or vector uop
    assign plain = dec_valid_i[pair] && dec_valid_i[pair+1] && (head.ftq == tail.ftq) &&
        !head.entry_end && !head.rom && !tail.rom && !head.vec_crack && !tail.vec_crack &&
        !head.vset && !tail.vset && (first.cls != CLS_FAULT) && (second.cls != CLS_FAULT) &&
        (rd.rclass == RC_INT) && (second.dst == rd);

    // First instruction
    assign upper = (first.cls == CLS_ALU) && ((first.op == OP_LUI) || (first.op == OP_AUIPC));
    assign shift = (first.cls == CLS_ALU) && (first.op == OP_SLL) && (first.src[1].rclass == RC_NONE);
    assign add = (first.cls == CLS_ALU) && (first.op == OP_ADD) && (first.src[1].rclass != RC_NONE);

    // Second instruction
    assign tail_addi = (second.cls == CLS_ALU) && (second.op == OP_ADD) &&
        (second.src[1].rclass == RC_NONE) && (second.src[0] == rd);
    assign tail_jalr = (second.cls == CLS_JUMP) && (second.op == OP_JALR) && (second.src[0] == rd);
    assign tail_ld = (second.cls == CLS_LOAD) && (second.op == OpWidth'(3)) && (second.src[0] == rd);
    assign tail_srli = (second.cls == CLS_ALU) && (second.op == OP_SRL) &&
        (second.src[1].rclass == RC_NONE) && (second.src[0] == rd);

    // The other add operand must be a register other than rd, because the
    // fused uop reads it before rd is written and RC_NONE in src[1] of an
    // ALU uop reads the immediate.
    // The compares with rd are shared, so the other operand is judged
    // without a select ahead of a second compare.
    logic src1_rd;

    assign add_first = (second.src[0] == rd);
    assign src1_rd = (second.src[1] == rd);
    assign add_other = add_first ? second.src[1] : second.src[0];
    assign tail_add = (second.cls == CLS_ALU) && (second.op == OP_ADD) &&
        (second.src[1].rclass != RC_NONE) &&
        ((add_first && !src1_rd) || (!add_first && src1_rd && (second.src[0].rclass != RC_NONE)));

    // Upper immediate adjust and 33-bit check. The second immediate of every
    // upper pair is a sign-extended 12-bit one, so its upper 20 bits are all
    // zeros or all ones and the sum is U or U - 1. The check then needs no
    // carry: only U = 0x80000 with a negative I leaves 32 signed bits, which
    // keeps the adder off the pair select.
    logic second_negative;

    assign second_negative = second.imm[11];
    assign upper_sum = first.imm[31:12] - 20'(second_negative);
    assign upper_overflow = second_negative && (first.imm[31:12] == 20'h80000);

    // The kinds exclude each other, so each is matched on its own and the
    // disable bits mask the matches directly rather than through the kind
    logic [KindCount:0] kind_hit;

    always_comb begin
      kind_hit                  = '0;
      kind_hit[FUSE_LUI_ADDI]   = upper && (first.op == OP_LUI) && tail_addi;
      kind_hit[FUSE_AUIPC_ADDI] = upper && (first.op == OP_AUIPC) && tail_addi;
      kind_hit[FUSE_AUIPC_JALR] = upper && (first.op == OP_AUIPC) && tail_jalr;
      kind_hit[FUSE_AUIPC_LD]   = upper && (first.op == OP_AUIPC) && tail_ld;
      kind_hit[FUSE_SLLI_SRLI]  = shift && tail_srli;
      kind_hit[FUSE_SLLI_ADD]   = shift && tail_add;
      kind_hit[FUSE_ADD_LD]     = add && tail_ld;
    end

    always_comb begin
      kind[pair] = FUSE_NONE;
      for (int value = 1; value <= KindCount; value++) begin
        if (kind_hit[value]) kind[pair] = fuse_kind_e'(value);
      end
    end

    assign allowed = (|(kind_hit & ~pair_disable)) && !fusion_off && !context_i.single_step &&
        !(upper && upper_overflow);

    `FLU_ASSERT(KindOneHot_A, $onehot0(kind_hit))

    if (pair == 0) begin : g_head
      assign candidate[pair] = plain && allowed && !suppress_q;
    end else begin : g_rest
      assign candidate[pair] = plain && allowed;
    end

    // Fused uop
    always_comb begin
      fused[pair]           = first;
      fused[pair].offset2   = second.offset;
      fused[pair].len32_2   = second.len32;
      fused[pair].fuse      = kind[pair];
      fused[pair].cf        = second.cf;
      fused[pair].last      = 1'b1;
      fused[pair].crack_idx = '0;
      fused[pair].crack_cnt = CrackWidth'(1);
      fused[pair].mf_store  = 1'b0;
      fused[pair].tval_sel  = TVAL_ZERO;

      unique case (kind[pair])
        FUSE_LUI_ADDI: begin
          fused[pair].op  = OP_LI;
          fused[pair].imm = {upper_sum, second.imm[11:0]};
        end
        FUSE_AUIPC_ADDI: begin
          fused[pair].op  = OP_AUIPC;
          fused[pair].imm = {upper_sum, second.imm[11:0]};
        end
        FUSE_AUIPC_JALR: begin
          fused[pair].cls = CLS_JUMP;
          fused[pair].op  = OP_AUIPC_JALR;
          fused[pair].imm = {upper_sum, second.imm[11:0]};
        end
        FUSE_AUIPC_LD: begin
          fused[pair].cls = CLS_LOAD;
          fused[pair].op  = OP_MEM_PCREL | OpWidth'(3);
          fused[pair].imm = {upper_sum, second.imm[11:0]};
        end
        FUSE_SLLI_SRLI: begin
          fused[pair].op  = OP_SHIFT_EXT;
          fused[pair].imm = {20'b0, second.imm[5:0], first.imm[5:0]};
        end
        FUSE_SLLI_ADD: begin
          fused[pair].op     = OP_SHIFT_ADD;
          fused[pair].src[1] = add_other;
          fused[pair].imm    = {26'b0, first.imm[5:0]};
        end
        FUSE_ADD_LD: begin
          fused[pair].cls = CLS_LOAD;
          fused[pair].op  = OP_MEM_INDEXED | OpWidth'(3);
          fused[pair].imm = second.imm;
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Pair select
  // --------------------------------------------------------------------------

  // Pairs are taken from slot 0 upward, so a slot that could pair with both
  // neighbours goes with the older one.
  logic   [      Pairs-1:0] start;
  logic   [DecodeWidth-1:0] second;
  count_t                   taken_before[DecodeWidth];
  count_t                   pair_count;

  // Pairs never overlap, so a group holds at most DecodeWidth / 2 of them,
  // and the limit is left out where it cannot bind
  localparam bit LimitBinds = (FuseMax < DecodeWidth / 2);

  always_comb begin
    logic previous;
    previous        = 1'b0;
    taken_before[0] = '0;
    for (int slot = 0; slot < Pairs; slot++) begin
      start[slot] = candidate[slot] && !previous &&
          (!LimitBinds || (taken_before[slot] < count_t'(FuseMax)));
      previous = start[slot];
      taken_before[slot+1] = taken_before[slot] + count_t'(start[slot]);
    end
    pair_count = taken_before[Pairs];
  end

  assign second = {start, 1'b0};

  // --------------------------------------------------------------------------
  // Compaction
  // --------------------------------------------------------------------------

  logic     [DecodeWidth-1:0] keep;
  dec_uop_t                   merged[DecodeWidth];

  assign keep = dec_valid_i & ~second;

  always_comb begin
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      merged[slot] = dec_i[slot];
    end
    for (int slot = 0; slot < Pairs; slot++) begin
      if (start[slot]) begin
        merged[slot].uop       = fused[slot];
        merged[slot].entry_end = dec_i[slot+1].entry_end;
      end
    end
  end

  // Output slot k takes input slot k + (pairs before it), at most FuseMax on
  always_comb begin
    for (int out = 0; out < DecodeWidth; out++) begin
      dec_valid_o[out] = 1'b0;
      dec_o[out]       = dec_i[out];
      for (int slot = out; slot < DecodeWidth && slot <= out + FuseMax; slot++) begin
        if (keep[slot] && (taken_before[slot] == count_t'(slot - out))) begin
          dec_valid_o[out] = 1'b1;
          dec_o[out]       = merged[slot];
        end
      end
    end
  end

  assign dec_ready_o = dec_ready_i;

  // Fusion reads only its own disable bits and single-step
  logic unused_control;
  assign unused_control = ^{cfg_i, context_i};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT_INIT(FuseMaxFits_A, FuseMax >= 1)
  `FLU_ASSERT(InValidContiguous_A, ((dec_valid_i + DecodeWidth'(1)) & dec_valid_i) == '0)
  `FLU_ASSERT(OutValidContiguous_A, ((dec_valid_o + DecodeWidth'(1)) & dec_valid_o) == '0)
  `FLU_ASSERT(OutCount_A, $countones(dec_valid_o) + int'(pair_count) == $countones(dec_valid_i))
  `FLU_ASSERT(ConfigHeld_A, hold |=> (fusion_off == $past(fusion_off)) && (pair_off == $past
                            (pair_off)))
  `FLU_ASSERT(ReadyPass_A, dec_ready_o == dec_ready_i)
  `FLU_ASSERT_KNOWN(OutValidKnown_A, dec_valid_o)
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_imm_check
    `FLU_ASSERT(UpperTailImmediate_A,
                (dec_valid_i[pair+1] && (kind[pair] inside {FUSE_LUI_ADDI, FUSE_AUIPC_ADDI,
                                                            FUSE_AUIPC_JALR, FUSE_AUIPC_LD}))
                |-> (dec_i[pair+1].uop.imm[31:11] inside {21'h0, 21'h1fffff}))
  end
  `FLU_COVER(ThreePairs_C, pair_count == count_t'(FuseMax))
  `FLU_COVER(SuppressUsed_C, suppress_q && transfer && (|candidate))

endmodule
