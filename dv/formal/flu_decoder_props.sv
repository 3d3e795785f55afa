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

  // Every uop is a single uop. A ROM uop is a system uop with the ROM crack
  // shape, and a vector uop has another shape and a nonzero field count, so
  // that the sequencer finds a sequence of at least one uop for each.
  flu_seq_pkg::crack_class_t class_of;

  assign class_of = flu_seq_pkg::crack_class_t'(dec_o.crack);

  `FLU_PROVE(DecoderSingle_P, dec_o.uop.last && (dec_o.uop.crack_idx == '0) &&
                              (dec_o.uop.crack_cnt == CrackWidth'(1)))
  `FLU_PROVE(DecoderClass_P,
             (!dec_o.rom || ((dec_o.uop.cls == CLS_SYSTEM) && (class_of.shape == flu_seq_pkg::SH_ROM))) &&
             (dec_o.rom || !flu_seq_pkg::is_vector(dec_o.uop) ||
              ((class_of.shape != flu_seq_pkg::SH_ROM) && (class_of.field_uops != '0))))

endmodule
