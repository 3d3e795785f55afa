// ============================================================================
// flu_fusion_props.sv
// Instruction order through fusion, counting fused pairs
// ============================================================================

module flu_fusion_props
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     [DecodeWidth-1:0] dec_valid_i,
    input dec_uop_t                   dec_i      [DecodeWidth],
    input logic                       dec_ready_o,
    input logic     [DecodeWidth-1:0] dec_valid_o,
    input dec_uop_t                   dec_o      [DecodeWidth],
    input logic                       dec_ready_i
);

  `include "flu_formal.svh"

  localparam int unsigned IndexWidth = $clog2(DecodeWidth + 2);

  typedef logic [IndexWidth-1:0] index_t;

  // --------------------------------------------------------------------------
  // Input rules
  // --------------------------------------------------------------------------

  // Decode sends a contiguous group of unfused uops, one per instruction
  logic in_unfused;

  always_comb begin
    in_unfused = 1'b1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      if (dec_valid_i[slot] && (dec_i[slot].uop.fuse != FUSE_NONE)) begin
        in_unfused = 1'b0;
      end
    end
  end

  `FLU_REQUIRE(FuseInContiguous_M, ((dec_valid_i + DecodeWidth'(1)) & dec_valid_i) == '0)
  `FLU_REQUIRE(FuseInUnfused_M, in_unfused)

  // --------------------------------------------------------------------------
  // Output walk
  // --------------------------------------------------------------------------

  // Output slot k starts at input slot source[k]. A fused uop covers two
  // input slots, and every other uop covers one.
  index_t source         [DecodeWidth+1];
  logic   slot_ok        [  DecodeWidth];
  index_t in_count;
  logic   out_contiguous;

  function automatic logic same_place(dec_uop_t out, dec_uop_t in);
    return (out.ftq == in.ftq) && (out.uop.offset == in.uop.offset) &&
        (out.uop.len32 == in.uop.len32);
  endfunction

  always_comb begin
    source[0] = '0;
    for (int out = 0; out < DecodeWidth; out++) begin
      logic   fused;
      index_t first;
      fused         = dec_o[out].uop.fuse != FUSE_NONE;
      first         = source[out];
      source[out+1] = dec_valid_o[out] ? (first + index_t'(fused) + index_t'(1)) : first;
      slot_ok[out]  = 1'b1;
      if (dec_valid_o[out]) begin
        if (first >= index_t'(DecodeWidth) || !dec_valid_i[first] || !same_place(
                dec_o[out], dec_i[first]
            )) begin
          slot_ok[out] = 1'b0;
        end else if (fused) begin
          if (first + 1 >= index_t'(DecodeWidth) || !dec_valid_i[first+1] ||
              (dec_i[first+1].ftq != dec_o[out].ftq) ||
              (dec_o[out].uop.offset2 != dec_i[first+1].uop.offset) ||
              (dec_o[out].uop.len32_2 != dec_i[first+1].uop.len32) ||
              (dec_o[out].entry_end != dec_i[first+1].entry_end)) begin
            slot_ok[out] = 1'b0;
          end
        end else if (dec_o[out].entry_end != dec_i[first].entry_end) begin
          slot_ok[out] = 1'b0;
        end
      end
    end
    in_count = '0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      in_count = in_count + index_t'(dec_valid_i[slot]);
    end
    out_contiguous = ((dec_valid_o + DecodeWidth'(1)) & dec_valid_o) == '0;
  end

  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int out = 0; out < DecodeWidth; out++) begin
      order_ok = order_ok && slot_ok[out];
    end
  end

  // Every input instruction leaves in one output uop, in input order, alone
  // or as the second half of a fused pair from the same FTQ entry, and the
  // group transfers as a whole
  `FLU_PROVE(FuseInOrder_P, order_ok)
  `FLU_PROVE(FuseNoneLost_P, source[DecodeWidth] == in_count)
  `FLU_PROVE(FuseOutContiguous_P, out_contiguous)
  `FLU_PROVE(FuseReadyPass_P, dec_ready_o == dec_ready_i)

  `FLU_REACH(ThreeFused_R, in_count == index_t'(DecodeWidth) && dec_valid_o[2] && !dec_valid_o[3])

endmodule
