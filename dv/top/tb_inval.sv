// ============================================================================
// tb_inval.sv
// Physical line-invalidate driver
// ============================================================================

module tb_inval
  import flu_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,

  output logic       valid_o,
  input  logic       ready_i,
  output line_addr_t line_o
);

  line_addr_t  queue[$];
  int unsigned sent;
  int unsigned gap_cycles;

  initial begin
    sent       = 0;
    gap_cycles = 0;
  end

  function automatic void push(longint unsigned address);
    queue.push_back(line_addr_t'(address >> LineLsb));
  endfunction

  function automatic bit idle();
    return queue.size() == 0 && !valid_o;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue.delete();
      valid_o <= 1'b0;
      line_o  <= '0;
    end else begin
      if (valid_o && ready_i) begin
        sent++;
        void'(queue.pop_front());
      end
      if (queue.size() > 0 && !(valid_o && !ready_i)) begin
        valid_o <= 1'b1;
        line_o  <= queue[0];
      end else if (queue.size() == 0) begin
        valid_o <= 1'b0;
      end
    end
  end

  hold_until_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && !ready_i |=> valid_o && $stable(line_o))
    else $error("inval: request dropped before it was accepted");

endmodule
