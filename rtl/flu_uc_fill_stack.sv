// ============================================================================
// flu_uc_fill_stack.sv
// Stack-delta classes and sums of a legacy group
// ============================================================================

module flu_uc_fill_stack
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    [DeliverWidth-1:0] valid_i,
    input uq_uop_t                    uops_i [DeliverWidth],
    input logic    [DeliverWidth-1:0] sp_i,

    output logic        [DeliverWidth-1:0] reset_o,
    output logic        [DeliverWidth-1:0] abs_in_o,
    output logic        [DeliverWidth-1:0] abs_out_o,
    output logic signed [SpDeltaWidth+1:0] in_o       [DeliverWidth],
    output logic signed [SpDeltaWidth+1:0] in_carry_o [DeliverWidth],
    output logic signed [SpDeltaWidth+1:0] out_o      [DeliverWidth],
    output logic signed [SpDeltaWidth+1:0] out_carry_o[DeliverWidth]
);

  `include "flu_assert.svh"

  // Each uop is classified as the stack tracker classifies it, and its delta
  // before and after it is summed, as a carry-save pair, from the first uop
  // of its entry in the group or from the last reset point before it. The
  // sums are formed modulo 2^14 (see flu_uc_fill_port).
  localparam int unsigned RelWidth = SpDeltaWidth + 2;
  localparam reg_t StackReg = '{rclass: RC_INT, idx: RegIdxWidth'(2)};

  typedef logic signed [RelWidth-1:0] rel_t;

  // Nine terms reduced to a carry-save pair. The pair is registered with the
  // group and added to the entry's running delta in the next cycle, so the
  // take cycle holds no carry-propagate add.
  function automatic void carry_save(input rel_t x, input rel_t y, input rel_t z, output rel_t sum,
                                     output rel_t carry);
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic void compress_nine(input rel_t terms[DeliverWidth+1], output rel_t left,
                                        output rel_t right);
    rel_t level1[6];
    rel_t level2[4];
    rel_t level3[3];
    for (int k = 0; k < 3; k++) begin
      carry_save(terms[3*k], terms[3*k+1], terms[3*k+2], level1[2*k], level1[2*k+1]);
    end
    for (int k = 0; k < 2; k++) begin
      carry_save(level1[3*k], level1[3*k+1], level1[3*k+2], level2[2*k], level2[2*k+1]);
    end
    carry_save(level2[0], level2[1], level2[2], level3[0], level3[1]);
    level3[2] = level2[3];
    carry_save(level3[0], level3[1], level3[2], left, right);
  endfunction

  if (DeliverWidth != 8) begin : g_width_check
    $error("flu_uc_fill_stack: the stack sums are written for eight slots");
  end

  always_comb begin
    logic [DeliverWidth-1:0] touch;
    logic [DeliverWidth-1:0] adjust_form;
    logic [DeliverWidth-1:0] rebase_form;
    logic [DeliverWidth-1:0] inst_touch;
    logic [DeliverWidth-1:0] uop_last;
    rel_t                    adjustment  [DeliverWidth];

    // Classes
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      logic       single;
      logic       immediate_add;
      logic       base_sp;
      logic       other_sp;
      logic       dst_sp;
      uop_class_e cls;
      cls = uops_i[slot].uop.cls;
      single = (uops_i[slot].uop.crack_idx == '0) && uops_i[slot].uop.last;
      immediate_add     = (cls == CLS_ALU) && (uops_i[slot].uop.op == OP_ADD) &&
                          (uops_i[slot].uop.src[1].rclass == RC_NONE);
      base_sp = (uops_i[slot].uop.src[0] == StackReg);
      other_sp = (uops_i[slot].uop.src[1] == StackReg) || (uops_i[slot].uop.src[2] == StackReg);
      dst_sp = (uops_i[slot].uop.dst == StackReg);
      touch[slot] = dst_sp || base_sp || other_sp;
      adjust_form[slot] = single && immediate_add && dst_sp && base_sp;
      rebase_form[slot] = single && ((cls == CLS_LOAD) || (cls == CLS_STORE) || immediate_add) &&
                          base_sp && !other_sp && !dst_sp;
      uop_last[slot] = uops_i[slot].uop.last;
      adjustment[slot] = (valid_i[slot] && adjust_form[slot]) ?
          rel_t'($signed(uops_i[slot].uop.imm[SpDeltaWidth-1:0])) : '0;
    end

    // The first uop of a multi-uop instruction resets when the sequencer
    // marks it, because a later uop that touches sp can arrive in a later
    // group. A fault uop of a marked instruction has last set.
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      inst_touch[slot] = touch[slot] || (sp_i[slot] && !uop_last[slot]);
      reset_o[slot] = valid_i[slot] && inst_touch[slot] && !adjust_form[slot] && !rebase_form[slot];
    end

    // Sums from the entry's first uop in the group or its last reset point.
    // The sum after a uop is a tree of its own, so that both take one
    // carry-propagate add.
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      rel_t terms[DeliverWidth+1];
      abs_in_o[slot] = 1'b0;
      for (int earlier = 0; earlier <= DeliverWidth; earlier++) begin
        terms[earlier] = '0;
      end
      for (int earlier = 0; earlier < slot; earlier++) begin
        logic [DeliverWidth-1:0] between;
        between = DeliverWidth'((1 << slot) - (1 << (earlier + 1)));
        if (uops_i[earlier].ftq == uops_i[slot].ftq) begin
          if ((reset_o & between) == '0) begin
            terms[earlier] = adjustment[earlier];
          end
          if (reset_o[earlier]) begin
            abs_in_o[slot] = 1'b1;
          end
        end
      end
      compress_nine(terms, in_o[slot], in_carry_o[slot]);
      terms[DeliverWidth] = adjustment[slot];
      compress_nine(terms, out_o[slot], out_carry_o[slot]);
      if (reset_o[slot]) begin
        out_o[slot]       = '0;
        out_carry_o[slot] = '0;
      end
      abs_out_o[slot] = abs_in_o[slot] || reset_o[slot];
    end
  end

  // Fields of the uops that the classes do not read
  logic unused_fields;

  always_comb begin
    unused_fields = 1'b0;
    for (int slot = 0; slot < DeliverWidth; slot++) begin
      unused_fields = unused_fields ^ (^uops_i[slot].uop.imm[31:SpDeltaWidth]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(ResetIsAbsolute_A, (reset_o & ~abs_out_o) == '0)
  `FLU_ASSERT(ResetOnlyValid_A, (reset_o & ~valid_i) == '0)

endmodule
