// ============================================================================
// flu_uop_cache_records.sv
// Lookup records of the FTQ entries
// ============================================================================

module flu_uop_cache_records
  import flu_pkg::*;
  import flu_uop_cache_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic     [UcLookupPorts-1:0]   write_valid_i,
    input  ftq_ptr_t                       write_ftq_i    [UcLookupPorts],
    input  uc_rec_t                        write_rec_i    [UcLookupPorts],
    input  uc_kill_t                       kill_i,
    input  ftq_ptr_t                       read_ftq_i     [   UcReqPorts],
    output uc_rec_t                        read_rec_o     [   UcReqPorts],
    output logic     [FtqDepth-1:0]        live_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // One record per FTQ slot, written by the lookup response of the entry.
  // Only the hit flags are reset, and a request reads a record only after
  // its own lookup responded.
  logic    [FtqDepth-1:0] hit_q;
  logic    [FtqDepth-1:0] hit_d;
  uc_rec_t                rec_q[FtqDepth];

  // --------------------------------------------------------------------------
  // Failures and writes
  // --------------------------------------------------------------------------

  always_comb begin
    for (int entry = 0; entry < FtqDepth; entry++) begin
      hit_d[entry] = hit_q[entry] && !uc_killed(kill_i, rec_q[entry], 1'b1);
    end
    for (int port = 0; port < UcLookupPorts; port++) begin
      if (write_valid_i[port]) begin
        hit_d[write_ftq_i[port].idx] = write_rec_i[port].hit;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      hit_q <= hit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < UcLookupPorts; port++) begin
      if (write_valid_i[port]) begin
        rec_q[write_ftq_i[port].idx] <= write_rec_i[port];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------

  assign live_o = hit_q;

  always_comb begin
    for (int port = 0; port < UcReqPorts; port++) begin
      read_rec_o[port]     = rec_q[read_ftq_i[port].idx];
      read_rec_o[port].hit = hit_q[read_ftq_i[port].idx];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < UcLookupPorts; port++) begin : g_write_check
    for (genvar other = port + 1; other < UcLookupPorts; other++) begin : g_other
      `FLU_ASSERT(WritesDistinct_A, (write_valid_i[port] && write_valid_i[other]) |->
                                    (write_ftq_i[port].idx != write_ftq_i[other].idx))
    end
  end

endmodule
