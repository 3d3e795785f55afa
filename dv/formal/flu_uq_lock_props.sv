// ============================================================================
// flu_uq_lock_props.sv
// Loop-buffer lock timing at the uop queue
// ============================================================================

module flu_uq_lock_props (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_all_i,
    input logic lb_lock_valid_o,
    input logic lb_active_o
);

  `include "flu_formal.svh"

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= lb_active_o;
    end
  end

  // The FTQ takes this as LoopLockIdle_M. A decode restart is not seen here
  // and may show in the lock cycle.
  `FLU_PROVE(LockIdle_P, lb_lock_valid_o -> (lb_active_o && !active_q && !flush_all_i))

  `FLU_REACH(Lock_R, lb_lock_valid_o)

endmodule
