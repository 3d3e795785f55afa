// ============================================================================
// tb_walker.sv
// Page-table walker model over the testbench memory
// ============================================================================

module tb_walker
  import flu_pkg::*;
  import tb_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,

  input  logic       req_valid_i,
  output logic       req_ready_o,
  input  walk_req_t  req_i,

  output logic       resp_valid_o,
  input  logic       resp_ready_i,
  output walk_resp_t resp_o
);

  localparam int unsigned FaultPage   = 1;
  localparam int unsigned FaultAccess = 2;

  // Faults forced by a test, by VPN
  int unsigned     forced_fault [longint unsigned];
  bit              busy;
  walk_resp_t      result;
  longint unsigned ready_cycle;
  longint unsigned cycle;
  int unsigned     walks;
  int unsigned     error_count;

  initial begin
    busy        = 0;
    cycle       = 0;
    walks       = 0;
    error_count = 0;
  end

  function automatic void force_fault(longint unsigned vpn, int unsigned kind);
    forced_fault[vpn] = kind;
  endfunction

  function automatic void clear_faults();
    forced_fault.delete();
  endfunction

  function automatic void clear_fault(longint unsigned vpn);
    forced_fault.delete(vpn);
  endfunction

  // --------------------------------------------------------------------------
  // Walk
  // --------------------------------------------------------------------------

  function automatic walk_resp_t walk(walk_req_t request);
    walk_resp_t      response;
    int              levels;
    longint unsigned table_address;
    longint unsigned pte_address;
    logic [63:0]     pte;
    longint unsigned vpn;
    int unsigned     used_bits;
    response = '0;
    vpn      = 64'(request.vpn);
    if (request.satp.mode == SATP_SV48) levels = 4;
    else if (request.satp.mode == SATP_SV39) levels = 3;
    else begin
      $error("walker: request with satp mode %0d", request.satp.mode);
      error_count++;
      response.page_fault = 1'b1;
      return response;
    end

    if (forced_fault.exists(vpn)) begin
      response.page_fault   = (forced_fault[vpn] == FaultPage);
      response.access_fault = (forced_fault[vpn] == FaultAccess);
      return response;
    end

    // Upper VPN bits must repeat the top translated bit
    used_bits = 9 * levels;
    if (used_bits < VaWidth - 12) begin
      logic [VaWidth-13:0] extended;
      extended = request.vpn;
      for (int unsigned i = used_bits; i < VaWidth - 12; i++) begin
        if (extended[i] != extended[used_bits-1]) begin
          response.page_fault = 1'b1;
          return response;
        end
      end
    end

    table_address = 64'(request.satp.ppn) << 12;
    for (int i = levels - 1; i >= 0; i--) begin
      pte_address = table_address + 8 * ((vpn >> (9 * i)) & 511);
      if (!memory_h.backed(pte_address)) begin
        response.access_fault = 1'b1;
        return response;
      end
      pte = memory_h.read64(pte_address);
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 10'h0) begin
        response.page_fault = 1'b1;
        return response;
      end
      if (pte[1] || pte[3]) begin
        if (i > 0 && (pte[10+:27] & ((64'd1 << (9 * i)) - 1)) != 0) begin
          response.page_fault = 1'b1;
          return response;
        end
        response.ppn   = pte[53:10];
        response.level = 2'(i);
        response.x     = pte[3];
        response.u     = pte[4];
        response.g     = pte[5];
        response.a     = pte[6];
        return response;
      end
      table_address = {pte[53:10], 12'h0};
    end
    response.page_fault = 1'b1;
    return response;
  endfunction

  // --------------------------------------------------------------------------
  // Port process
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy         = 0;
      req_ready_o  <= 1'b0;
      resp_valid_o <= 1'b0;
      resp_o       <= '0;
    end else begin
      cycle++;
      if (resp_valid_o && resp_ready_i) begin
        busy = 0;
        resp_valid_o <= 1'b0;
      end
      if (busy && req_valid_i) begin
        $error("walker: request valid while a walk is outstanding");
        error_count++;
      end
      if (req_valid_i && req_ready_o) begin
        if (busy) begin
          $error("walker: second request while a walk is outstanding");
          error_count++;
        end
        busy        = 1;
        result      = walk(req_i);
        ready_cycle = cycle + config_h.pick(StreamWalkLatency, config_h.walk_latency_min, config_h.walk_latency_max);
        walks++;
      end
      if (busy && !resp_valid_o && cycle >= ready_cycle) begin
        resp_valid_o <= 1'b1;
        resp_o       <= result;
      end
      req_ready_o <= !busy && !(req_valid_i && req_ready_o) && config_h.chance(StreamWalkReady, config_h.walk_req_ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
    else begin
      error_count++;
      $error("walker: request changed before it was accepted");
    end

  req_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_valid_i))
    else begin
      error_count++;
      $error("walker: request valid unknown");
    end

endmodule
