// ============================================================================
// flu_ras.sv
// Return address stack with checkpoint repair
// ============================================================================

module flu_ras
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Final calls and returns from BP2
    input logic   push_i,
    input vaddr_t push_addr_i,
    input logic   pop_i,

    // State before this cycle's operation, and the top after it
    output logic   [RasPtrWidth-1:0] ptr_o,
    output vaddr_t                   top_o,
    output vaddr_t                   next_top_o,

    // Repair from a restart
    input logic                     restore_i,
    input logic   [RasPtrWidth-1:0] restore_ptr_i,
    input vaddr_t                   restore_top_i,
    input logic                     restore_push_i,
    input vaddr_t                   restore_push_addr_i,
    input logic                     restore_pop_i
);

  `include "flu_assert.svh"

  logic   [RasPtrWidth-1:0] ptr_q;
  logic   [RasPtrWidth-1:0] ptr_d;
  vaddr_t                   stack_q[RasDepth];
  vaddr_t                   stack_d[RasDepth];

  vaddr_t                   top_q;
  vaddr_t                   top_d;
  vaddr_t                   below_q;
  vaddr_t                   below_d;

  // The top and the entry below it are kept in registers of their own, so
  // that the predictor's target compares do not wait for a read by pointer.
  assign ptr_o = ptr_q;
  assign top_o = top_q;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  always_comb begin
    stack_d = stack_q;
    ptr_d   = ptr_q;
    top_d   = top_q;
    below_d = below_q;

    if (restore_i) begin
      stack_d[restore_ptr_i] = restore_top_i;
      ptr_d                  = restore_ptr_i;
      top_d                  = restore_top_i;
      below_d                = stack_q[restore_ptr_i-1'b1];
      if (restore_push_i) begin
        ptr_d          = restore_ptr_i + 1'b1;
        stack_d[ptr_d] = restore_push_addr_i;
        top_d          = restore_push_addr_i;
        below_d        = restore_top_i;
      end else if (restore_pop_i) begin
        ptr_d   = restore_ptr_i - 1'b1;
        top_d   = stack_q[restore_ptr_i-1'b1];
        below_d = stack_q[restore_ptr_i-RasPtrWidth'(2)];
      end
    end else if (push_i) begin
      ptr_d          = ptr_q + 1'b1;
      stack_d[ptr_d] = push_addr_i;
      top_d          = push_addr_i;
      below_d        = top_q;
    end else if (pop_i) begin
      ptr_d   = ptr_q - 1'b1;
      top_d   = below_q;
      below_d = stack_q[ptr_q-RasPtrWidth'(2)];
    end
  end

  assign next_top_o = push_i ? push_addr_i : pop_i ? below_q : top_q;

  // Entries are reset as well, so that a return before any call predicts a
  // known address.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      top_q   <= '0;
      below_q <= '0;
      for (int unsigned entry = 0; entry < RasDepth; entry++) begin
        stack_q[entry] <= '0;
      end
    end else begin
      ptr_q   <= ptr_d;
      top_q   <= top_d;
      below_q <= below_d;
      stack_q <= stack_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(PushPopExclusive_A, !(push_i && pop_i))
  `FLU_ASSERT(RestorePushPopExclusive_A, restore_i |-> !(restore_push_i && restore_pop_i))
  `FLU_ASSERT(PtrKnown_A, !$isunknown(ptr_q))
  `FLU_ASSERT(TopCopy_A, (top_q == stack_q[ptr_q]) && (below_q == stack_q[ptr_q-1'b1]))

endmodule
