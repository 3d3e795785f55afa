// ============================================================================
// flu_seq_props.sv
// Sequencer instruction order and uop count
// ============================================================================

module flu_seq_props
  import flu_pkg::*;
  import flu_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     [DecodeWidth-1:0] dec_valid_i,
    input dec_uop_t                   dec_i      [DecodeWidth],
    input logic                       dec_ready_o,

    input logic    [DeliverWidth-1:0] uq_valid_o,
    input uq_uop_t                    uq_o       [DeliverWidth],
    input logic                       uq_ready_i,

    input logic flush_all_i,

    // Engine load, read to take the length of a vector crack from the
    // descriptor that the engine loads
    input logic              load,
    input logic        [2:0] next_slot,
    input crack_desc_t       next_desc,

    // Decode position and engine slot, read by the invariants that relate
    // the reference counts to the sequencer's state
    input logic            [2:0] head_q,
    input logic            [2:0] engine_slot_q,
    input logic                  engine_busy,
    input logic [CountWidth-1:0] engine_pos,
    input logic [CountWidth-1:0] engine_total
);

  `include "flu_formal.svh"

  localparam int unsigned SlotWidth = $clog2(DecodeWidth);

  typedef logic signed [4:0] count_t;
  typedef logic [CountWidth-1:0] length_t;

  // --------------------------------------------------------------------------
  // Count rules
  // --------------------------------------------------------------------------

  // ROM sequence lengths by the decoded op
  function automatic length_t rom_length(logic [OpWidth-1:0] op);
    unique case (op)
      OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_CSRRWI, OP_CSRRSI, OP_CSRRCI, OP_ECALL, OP_EBREAK,
      OP_MRET, OP_SRET, OP_WFI, OP_FENCE_I, OP_SFENCE_VMA:
      return length_t'(2);
      default: return length_t'(1);
    endcase
  endfunction

  // A faulting crack is one uop, and a crack otherwise has the descriptor's
  // length
  function automatic length_t desc_length(crack_desc_t desc);
    if (desc.fault) begin
      return length_t'(1);
    end
    if (desc.shape == SH_ROM) begin
      return rom_length(desc.base.op);
    end
    return desc.total;
  endfunction

  function automatic logic is_special(dec_uop_t uop);
    return uop.rom || is_vector(uop.uop);
  endfunction

  // --------------------------------------------------------------------------
  // Input rules
  // --------------------------------------------------------------------------

  // Fusion sends a contiguous group and holds it until the sequencer takes
  // it whole. Each slot is one uop as the decoder forms it: a single uop,
  // with the ROM class on a ROM uop and a nonzero field count on a vector
  // uop. The held group is compared on the fields that decide the place,
  // the kind and the sequence length of each instruction.
  typedef struct packed {
    ftq_ptr_t   ftq;
    logic       entry_end;
    logic       rom;
    logic       vector;
    logic       two_uops;
    logic       vsetvl;
    logic       sets_vtype;
    offset_t    offset;
    logic       len32;
    fuse_kind_e fuse;
    offset_t    offset2;
    logic       len32_2;
  } key_t;

  function automatic key_t key_of(dec_uop_t uop);
    crack_class_t class_of;
    class_of = crack_class_t'(uop.crack);
    return '{
        ftq: uop.ftq,
        entry_end: uop.entry_end,
        rom: uop.rom,
        vector: is_vector(uop.uop),
        two_uops: rom_length(uop.uop.op) == length_t'(2),
        vsetvl: class_of.vsetvl,
        sets_vtype: class_of.sets_vtype,
        offset: uop.uop.offset,
        len32: uop.uop.len32,
        fuse: uop.uop.fuse,
        offset2: uop.uop.offset2,
        len32_2: uop.uop.len32_2
    };
  endfunction

  logic                   held_q;
  logic [DecodeWidth-1:0] held_valid_q;
  key_t                   held_key_q   [DecodeWidth];
  logic                   same_group;
  logic                   single;
  logic                   classed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= (|dec_valid_i) && !dec_ready_o && !flush_all_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_valid_q <= dec_valid_i;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      held_key_q[slot] <= key_of(dec_i[slot]);
    end
  end

  always_comb begin
    same_group = (dec_valid_i == held_valid_q);
    single     = 1'b1;
    classed    = 1'b1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      crack_class_t class_of;
      class_of = crack_class_t'(dec_i[slot].crack);
      if (held_valid_q[slot] && (key_of(dec_i[slot]) != held_key_q[slot])) begin
        same_group = 1'b0;
      end
      if (dec_valid_i[slot]) begin
        if (!dec_i[slot].uop.last || (dec_i[slot].uop.crack_idx != '0) ||
            (dec_i[slot].uop.crack_cnt != CrackWidth'(1))) begin
          single = 1'b0;
        end
        if (dec_i[slot].rom && ((dec_i[slot].uop.cls != CLS_SYSTEM) || (class_of.shape != SH_ROM))) begin
          classed = 1'b0;
        end
        if (!dec_i[slot].rom && is_vector(dec_i[slot].uop) &&
            ((class_of.shape == SH_ROM) || (class_of.field_uops == '0))) begin
          classed = 1'b0;
        end
      end
    end
  end

  `FLU_REQUIRE(SeqInContiguous_M, ((dec_valid_i + DecodeWidth'(1)) & dec_valid_i) == '0)
  `FLU_REQUIRE(SeqInHeld_M, (held_q && !flush_all_i) -> same_group)
  `FLU_REQUIRE(SeqInSingle_M, single)
  `FLU_REQUIRE(SeqInClass_M, classed)

  // --------------------------------------------------------------------------
  // Transfers
  // --------------------------------------------------------------------------

  // A uop leaves when the queue is ready outside a flush. The uop with last
  // set ends its instruction.
  logic   [DeliverWidth-1:0] leave;
  count_t                    done_before[DeliverWidth+1];
  count_t                    stage_before[DeliverWidth+1];
  count_t                    in_count;

  always_comb begin
    done_before[0]  = '0;
    stage_before[0] = '0;
    for (int out = 0; out < DeliverWidth; out++) begin
      leave[out]          = uq_valid_o[out] && uq_ready_i && !flush_all_i;
      done_before[out+1]  = done_before[out] + count_t'(leave[out] && uq_o[out].uop.last);
      stage_before[out+1] = stage_before[out] + count_t'(uq_valid_o[out] && uq_o[out].uop.last);
    end
    in_count = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      in_count = in_count + count_t'(dec_valid_i[slot]);
    end
  end

  // Instructions of taken groups that have not ended at the output. The
  // group on offer is counted when it is taken, so the count goes below
  // zero while its first instructions leave ahead of that.
  count_t owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (flush_all_i) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (dec_ready_o ? in_count : count_t'(0)) - done_before[DeliverWidth];
    end
  end

  // --------------------------------------------------------------------------
  // Tracked instruction
  // --------------------------------------------------------------------------

  // The proof follows one instruction of a group in the first cycle that the
  // group is offered, chosen freely, and counts the instructions that must
  // end ahead of it. The simulator takes a random slot of every group that
  // comes while no instruction is followed.
  logic                 pick;
  logic [SlotWidth-1:0] pick_slot;

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    pick      <= 1'b1;
    pick_slot <= SlotWidth'($urandom_range(DecodeWidth - 1));
  end
`endif

  typedef struct packed {
    ftq_ptr_t   ftq;
    offset_t    offset;
    logic       len32;
    fuse_kind_e fuse;
    offset_t    offset2;
    logic       len32_2;
  } place_t;

  function automatic place_t place_of(uop_t uop, ftq_ptr_t ftq);
    return '{
        ftq: ftq,
        offset: uop.offset,
        len32: uop.len32,
        fuse: uop.fuse,
        offset2: (uop.fuse != FUSE_NONE) ? uop.offset2 : '0,
        len32_2: (uop.fuse != FUSE_NONE) ? uop.len32_2 : 1'b0
    };
  endfunction

  logic                 chosen;
  dec_uop_t             picked;
  logic                 tracked_q;
  logic                 group_q;
  logic [SlotWidth-1:0] slot_q;
  count_t               ahead_q;
  place_t               place_q;
  logic                 special_q;
  logic                 vector_q;
  count_t               size_q;
  logic                 length_known_q;
  length_t              length_q;
  length_t              sent_q;

  assign chosen = pick && !held_q && !tracked_q && !flush_all_i && (int'(pick_slot) < DecodeWidth) &&
      dec_valid_i[pick_slot];

  always_comb begin
    picked = dec_i[0];
    for (int slot = 1; slot < DecodeWidth; slot++) begin
      if (int'(pick_slot) == slot) begin
        picked = dec_i[slot];
      end
    end
  end

  // The engine loads the tracked instruction while its group is on offer,
  // in the cycle of the choice at the earliest
  logic tracked_load;

  assign tracked_load = load && !flush_all_i &&
      ((chosen && (next_slot == 3'(pick_slot))) ||
       (tracked_q && group_q && (next_slot == 3'(slot_q))));

  // Uops of the tracked instruction in the output stage, whether they leave
  // in this cycle or wait, and their checks
  logic    ended;
  logic    place_ok;
  logic    count_ok;
  length_t sent;
  length_t position;

  always_comb begin
    ended    = 1'b0;
    place_ok = 1'b1;
    count_ok = 1'b1;
    position = sent_q;
    for (int out = 0; out < DeliverWidth; out++) begin
      if (tracked_q && uq_valid_o[out] && (stage_before[out] == ahead_q)) begin
        if (place_of(uq_o[out].uop, uq_o[out].ftq) != place_q) begin
          place_ok = 1'b0;
        end
        if (!length_known_q || (uq_o[out].uop.crack_idx != position[CrackWidth-1:0]) ||
            (uq_o[out].uop.crack_cnt !=
             ((length_q < length_t'(32)) ? length_q[CrackWidth-1:0] : CrackWidth'(0))) ||
            (uq_o[out].uop.last != (position == length_q - length_t'(1)))) begin
          count_ok = 1'b0;
        end
        if (leave[out] && uq_o[out].uop.last) begin
          ended = 1'b1;
        end
        position = position + length_t'(1);
      end
    end
    sent = (uq_ready_i && !flush_all_i) ? position : sent_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      group_q   <= 1'b0;
    end else if (flush_all_i) begin
      tracked_q <= 1'b0;
      group_q   <= 1'b0;
    end else if (chosen) begin
      tracked_q <= 1'b1;
      group_q   <= !dec_ready_o;
    end else begin
      if (ended) begin
        tracked_q <= 1'b0;
      end
      if (dec_ready_o) begin
        group_q <= 1'b0;
      end
    end
  end

  // A vector crack takes its length from the descriptor that the engine
  // loads, and every other instruction from its ROM op or as one uop
  logic vector_tracked;

  assign vector_tracked = chosen ? (is_vector(picked.uop) && !picked.rom) : vector_q;

  always_ff @(posedge clk_i) begin
    if (chosen) begin
      slot_q         <= pick_slot;
      size_q         <= in_count;
      ahead_q        <= owed_q + count_t'(pick_slot) - done_before[DeliverWidth];
      place_q        <= place_of(picked.uop, picked.ftq);
      special_q      <= is_special(picked);
      vector_q       <= is_vector(picked.uop) && !picked.rom;
      length_known_q <= !is_vector(picked.uop) || picked.rom;
      length_q       <= picked.rom ? rom_length(picked.uop.op) : length_t'(1);
      sent_q         <= '0;
    end else if (tracked_q) begin
      ahead_q <= ahead_q - done_before[DeliverWidth];
      sent_q  <= sent;
    end
    if (tracked_load && vector_tracked) begin
      length_known_q <= 1'b1;
      length_q       <= desc_length(next_desc);
    end
  end

  // Loads of the tracked instruction
  logic [1:0] loads_q;

  always_ff @(posedge clk_i) begin
    if (chosen) begin
      loads_q <= 2'(tracked_load);
    end else if (tracked_load && (loads_q != 2'd3)) begin
      loads_q <= loads_q + 2'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The uops leaving at the tracked position carry the tracked instruction's
  // FTQ entry, offset and length, and those of its fused second half. They
  // number 0 up to the length that the instruction's rule gives, with last on
  // the final one only, so every instruction ends once and in order.
  `FLU_PROVE(SeqInOrder_P, place_ok)
  `FLU_PROVE(SeqCount_P, count_ok)
  `FLU_PROVE(SeqNotSkipped_P, !tracked_q || (ahead_q >= count_t'(0)))
  `FLU_PROVE(SeqNoneInvented_P, flush_all_i || (done_before[DeliverWidth] <= owed_q + in_count))
  `FLU_PROVE(SeqLoadOnce_P, !tracked_q || (loads_q <= 2'(special_q)))

  // Invariants. The instructions owed and the decode position together
  // equal the instructions that end in the output stage, and the tracked
  // instruction's distance follows from them. While the engine runs the
  // tracked instruction, its position counts the tracked uops that have
  // left or wait in the output stage.
  count_t stage_ends;
  count_t stage_uops;
  count_t stage_open;
  logic   stage_scalar;

  always_comb begin
    stage_ends = '0;
    stage_uops = '0;
    stage_open = '0;
    stage_scalar = 1'b1;
    for (int out = 0; out < DeliverWidth; out++) begin
      if (uq_valid_o[out] && (!uq_o[out].uop.last || (uq_o[out].uop.crack_idx != '0) ||
                              (uq_o[out].uop.crack_cnt != CrackWidth'(1)))) begin
        stage_scalar = 1'b0;
      end
      stage_ends = stage_ends + count_t'(uq_valid_o[out] && uq_o[out].uop.last);
      stage_uops = stage_uops + count_t'(uq_valid_o[out]);
      if (uq_valid_o[out]) begin
        stage_open = uq_o[out].uop.last ? count_t'(0) : stage_open + count_t'(1);
      end
    end
  end

  // A one-uop instruction at the head of an idle engine leaves from the
  // head step and is still loaded, so the engine holds it for one cycle with
  // nothing left to send while its uop waits in the output stage
  logic in_engine;
  logic drained;

  assign in_engine = tracked_q && group_q && engine_busy && (engine_slot_q == 3'(slot_q));
  assign drained   = engine_busy && (engine_pos == engine_total);

  `FLU_PROVE(SeqOutContiguous_P, ((uq_valid_o + DeliverWidth'(1)) & uq_valid_o) == '0)
  `FLU_PROVE(SeqEngineInRange_P,
             !engine_busy || (engine_pos < engine_total) || (drained && (engine_pos == length_t'(1))))
  `FLU_PROVE(SeqSlotInGroup_P,
             !tracked_q || ((count_t'(slot_q) < size_q) && (size_q <= count_t'(DecodeWidth))))
  `FLU_PROVE(SeqStageOpen_P,
             (engine_busy && (engine_pos != '0) && !drained) ?
             ((stage_ends == '0) && (length_t'(stage_uops) <= engine_pos)) :
             ((stage_open == '0) && (!drained || (stage_uops == stage_ends) && (stage_ends <= count_t'(1)))))
  `FLU_PROVE(SeqStageOneSource_P,
             stage_scalar || ((stage_uops <= count_t'(SeqWidth)) && (stage_ends <= count_t'(1))))
  `FLU_PROVE(SeqOwedStage_P, owed_q + count_t'(head_q) + count_t'(drained) == stage_ends)
  `FLU_PROVE(SeqHeadHeld_P, (engine_busy || (head_q != '0)) -> held_q)
  `FLU_PROVE(SeqHeadInGroup_P,
             !(engine_busy || (head_q != '0)) || flush_all_i || (count_t'(head_q) < in_count))
  `FLU_PROVE(SeqEngineAtHead_P, engine_busy -> (head_q == engine_slot_q))
  `FLU_PROVE(SeqGroupHeld_P, (tracked_q && group_q) -> (held_q && (flush_all_i || (size_q == in_count))))
  `FLU_PROVE(SeqAheadOwed_P,
             !tracked_q || (ahead_q == owed_q + count_t'(slot_q) - (group_q ? count_t'(0) : size_q)))
  `FLU_PROVE(SeqNoneSentAhead_P, !tracked_q || (ahead_q == count_t'(0)) || (sent_q == '0))
  `FLU_PROVE(SeqLengthKnown_P,
             !tracked_q || (group_q && (3'(slot_q) > head_q)) || (group_q && (3'(slot_q) == head_q) && !engine_busy) ||
             length_known_q)
  `FLU_PROVE(SeqEngineLength_P, !in_engine || (special_q && (length_q == engine_total)))
  `FLU_PROVE(SeqEnginePos_P,
             !in_engine || (engine_pos == sent_q + ((ahead_q == count_t'(0)) ? length_t'(stage_uops) : length_t'(0))))

  `FLU_REACH(LongCrack_R, tracked_q && ended && vector_q && (length_q > length_t'(4)))
  `FLU_REACH(RomEnds_R, tracked_q && ended && special_q && !vector_q && (length_q == length_t'(2)))
  `FLU_REACH(EndsBehind_R, tracked_q && ended && (ahead_q > count_t'(2)))

endmodule
