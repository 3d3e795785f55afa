// ============================================================================
// tb_icache_walker.sv
// Page-table walker model over the testbench tables
// ============================================================================

module tb_icache_walker
  import flu_pkg::*;
  import tb_icache_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       walk_req_valid_i,
    output logic       walk_req_ready_o,
    input  walk_req_t  walk_req_i,
    output logic       walk_resp_valid_o,
    input  logic       walk_resp_ready_i,
    output walk_resp_t walk_resp_o
);

  int unsigned min_latency = 2;
  int unsigned max_latency = 10;
  int unsigned walks = 0;

  logic        busy;
  int unsigned countdown;
  walk_resp_t  answer;

  // The answer is taken from the tables when the request transfers, so a
  // remap during the walk returns the old leaf
  function automatic walk_resp_t walk_answer(walk_req_t req);
    walk_result_t result;
    walk_resp_t   resp;
    vaddr_t       va;
    va                = {req.vpn, 12'h000};
    result            = table_walk(req.satp, va);
    resp              = '0;
    resp.page_fault   = result.page_fault;
    resp.access_fault = result.access_fault;
    resp.ppn          = result.ppn;
    resp.level        = result.level;
    resp.x            = result.flags[PteX];
    resp.u            = result.flags[PteU];
    resp.g            = result.flags[PteG];
    resp.a            = result.flags[PteA];
    return resp;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy              <= 1'b0;
      walk_req_ready_o  <= 1'b0;
      walk_resp_valid_o <= 1'b0;
      walk_resp_o       <= '0;
      countdown         <= 0;
    end else begin
      if (walk_resp_valid_o && walk_resp_ready_i) begin
        walk_resp_valid_o <= 1'b0;
        busy              <= 1'b0;
      end
      if (walk_req_valid_i && walk_req_ready_o) begin
        busy      <= 1'b1;
        answer    <= walk_answer(walk_req_i);
        countdown <= min_latency + ($urandom % (max_latency - min_latency + 1));
        walks     <= walks + 1;
      end else if (busy && !walk_resp_valid_o) begin
        if (countdown == 0) begin
          walk_resp_valid_o <= 1'b1;
          walk_resp_o       <= answer;
        end else begin
          countdown <= countdown - 1;
        end
      end
      walk_req_ready_o <= !busy && !(walk_req_valid_i && walk_req_ready_o) && ($urandom % 4 != 0);
    end
  end

endmodule
