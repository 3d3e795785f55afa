// ============================================================================
// flu_tracker_props.sv
// Stack tracker uop order, count and sync placement
// ============================================================================

module flu_tracker_props
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    [DeliverWidth-1:0] uq_valid_i,
    input uq_uop_t                    uq_i       [DeliverWidth],
    input logic                       uq_ready_o,
    input logic    [DeliverWidth-1:0] uq_valid_o,
    input uq_uop_t                    uq_o       [DeliverWidth],
    input logic                       uq_ready_i,
    input logic                       flush_all_i,
    input logic                       restore_valid_i,
    input logic                       cut_valid_i
);

  `include "flu_formal.svh"

  localparam int unsigned SlotWidth  = $clog2(DeliverWidth);
  localparam int unsigned CountWidth = 6;

  typedef logic [CountWidth-1:0] count_t;

  function automatic logic is_sync(uq_uop_t uop);
    return (uop.uop.cls == CLS_ALU) && (uop.uop.op == OP_SP_SYNC);
  endfunction

  // Fields that the tracker passes unchanged on every uop it does not insert
  typedef struct packed {
    ftq_ptr_t                ftq;
    offset_t                 offset;
    logic                    len32;
    uop_class_e              cls;
    logic [CrackWidth-1:0]   crack_idx;
    logic                    last;
    logic                    from_rom;
    logic                    from_uop_cache;
  } tag_t;

  function automatic tag_t tag_of(uq_uop_t uop);
    return '{
        ftq: uop.ftq,
        offset: uop.uop.offset,
        len32: uop.uop.len32,
        cls: uop.uop.cls,
        crack_idx: uop.uop.crack_idx,
        last: uop.uop.last,
        from_rom: uop.from_rom,
        from_uop_cache: uop.from_uop_cache
    };
  endfunction

  // --------------------------------------------------------------------------
  // Transfers
  // --------------------------------------------------------------------------

  // A group is taken whole. Nothing is taken or leaves in a flush cycle, and
  // a cut drops the group taken in its cycle after the output group leaves.
  logic   in_take;
  logic   out_take;
  logic   drop;
  count_t in_count;
  count_t out_count;
  count_t ahead_of  [DeliverWidth];

  assign in_take  = uq_valid_i[0] && uq_ready_o && !flush_all_i && !cut_valid_i;
  assign out_take = (uq_valid_o != '0) && uq_ready_i && !flush_all_i;
  assign drop     = flush_all_i || cut_valid_i;

  always_comb begin
    in_count  = '0;
    out_count = '0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      ahead_of[slot] = out_count;
      if (in_take && uq_valid_i[slot]) begin
        in_count = in_count + count_t'(1);
      end
      if (out_take && uq_valid_o[slot] && !is_sync(uq_o[slot])) begin
        out_count = out_count + count_t'(1);
      end
    end
  end

  // Uops taken and not yet left, syncs not counted
  count_t owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (drop) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + in_count - out_count;
    end
  end

  // --------------------------------------------------------------------------
  // Input rules
  // --------------------------------------------------------------------------

  // The merge sends contiguous groups of sequencer or uop-cache uops, and
  // neither source forms a sync uop, which only the tracker inserts
  logic in_no_sync;

  always_comb begin
    in_no_sync = 1'b1;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (uq_valid_i[slot] && is_sync(uq_i[slot])) begin
        in_no_sync = 1'b0;
      end
    end
  end

  `FLU_REQUIRE(InContiguous_M, ((uq_valid_i + DeliverWidth'(1)) & uq_valid_i) == '0)
  `FLU_REQUIRE(InNoSync_M, in_no_sync)

  // --------------------------------------------------------------------------
  // Tracked uop
  // --------------------------------------------------------------------------

  // The proof follows one uop taken, chosen freely, and counts the uops that
  // must leave ahead of it. The simulator chooses at random.
  logic                 pick;
  logic [SlotWidth-1:0] pick_slot;

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    pick      <= ($urandom_range(3) == 0);
    pick_slot <= SlotWidth'($urandom_range(DeliverWidth - 1));
  end
`endif

  logic    chosen;
  logic    tracked_q;
  count_t  ahead_q;
  tag_t    tag_q;
  uq_uop_t picked;
  logic    at_position;
  logic    position_ok;

  assign chosen = pick && !tracked_q && in_take && uq_valid_i[pick_slot];

  always_comb begin
    picked = uq_i[0];
    for (int slot = 1; slot < DeliverWidth; slot++) begin
      if (int'(pick_slot) == slot) begin
        picked = uq_i[slot];
      end
    end
  end

  always_comb begin
    at_position = 1'b0;
    position_ok = 1'b1;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (tracked_q && out_take && uq_valid_o[slot] && !is_sync(uq_o[slot]) &&
          (ahead_of[slot] == ahead_q)) begin
        at_position = 1'b1;
        if (tag_of(uq_o[slot]) != tag_q) begin
          position_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
    end else if (drop || at_position) begin
      tracked_q <= 1'b0;
    end else if (chosen) begin
      tracked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chosen) begin
      ahead_q <= owed_q - out_count + count_t'(pick_slot);
      tag_q   <= tag_of(picked);
    end else if (tracked_q) begin
      ahead_q <= ahead_q - out_count;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The uop leaving at the tracked position is the tracked one, no uop leaves
  // that was not taken, and the tracked uop is still owed, so every uop
  // leaves once and in order until a flush or a cut drops it.
  `FLU_PROVE(TrackInOrder_P, position_ok)
  `FLU_PROVE(TrackNoneInvented_P, out_count <= owed_q)
  `FLU_PROVE(TrackNotSkipped_P, !tracked_q || (ahead_q < owed_q))

  // A sync uop sits right ahead of the uop it is for, in the same group
  logic sync_placed;
  logic sync_out;

  always_comb begin
    sync_placed = 1'b1;
    sync_out    = 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      if (uq_valid_o[slot] && is_sync(uq_o[slot])) begin
        sync_out = 1'b1;
        if (slot == DeliverWidth - 1) begin
          sync_placed = 1'b0;
        end else if (!uq_valid_o[slot+1] || is_sync(uq_o[slot+1]) ||
                     (uq_o[slot+1].ftq != uq_o[slot].ftq) ||
                     (uq_o[slot+1].uop.offset != uq_o[slot].uop.offset) ||
                     (uq_o[slot+1].from_uop_cache != uq_o[slot].from_uop_cache)) begin
          sync_placed = 1'b0;
        end
      end
    end
  end

  `FLU_PROVE(SyncAhead_P, sync_placed)

  `FLU_REACH(TrackedLeaves_R, at_position && (ahead_q > count_t'(2)))
  `FLU_REACH(SyncLeaves_R, out_take && sync_out)

endmodule
