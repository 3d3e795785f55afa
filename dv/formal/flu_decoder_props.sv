// ============================================================================
// flu_decoder_props.sv
// One uop per instruction at the slot's place
// ============================================================================

module flu_decoder_props
  import flu_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input inst_slot_t slot_i,
    input dec_uop_t   dec_o
);

  `include "flu_formal.svh"

  // Every slot, compressed or not and faulting or not, gives one unfused uop
  // with its FTQ entry, parcel offset, length and entry end
  `FLU_PROVE(
      DecoderPlace_P,
      (dec_o.ftq == slot_i.ftq) && (dec_o.uop.offset == slot_i.offset) && (dec_o.uop.len32 == !slot_i.rvc) && (dec_o.entry_end == slot_i.entry_end) && (dec_o.uop.fuse == FUSE_NONE))

endmodule
