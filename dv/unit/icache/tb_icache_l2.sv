// ============================================================================
// tb_icache_l2.sv
// AXI4 L2 read model, out of order across IDs
// ============================================================================

module tb_icache_l2
  import flu_pkg::*;
  import tb_icache_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    axi_ar_valid_i,
    output logic                    axi_ar_ready_o,
    input  logic [     PaWidth-1:0] axi_ar_addr_i,
    input  logic [ MissIdWidth-1:0] axi_ar_id_i,
    input  logic [             7:0] axi_ar_len_i,
    input  logic [             2:0] axi_ar_size_i,
    input  logic [             1:0] axi_ar_burst_i,
    output logic                    axi_r_valid_o,
    input  logic                    axi_r_ready_i,
    output logic [AxiDataWidth-1:0] axi_r_data_o,
    output logic [ MissIdWidth-1:0] axi_r_id_o,
    output logic [             1:0] axi_r_resp_o,
    output logic                    axi_r_last_o
);

  typedef struct {
    logic [MissIdWidth-1:0] id;
    logic [PaWidth-1:0]     addr;
    int unsigned            beat;
    longint unsigned        due;
    int unsigned            error_beat;
  } burst_t;

  int unsigned     min_latency = 3;
  int unsigned     max_latency = 20;
  bit              hold = 0;
  bit              hold_address = 0;
  bit              hold_last = 0;
  bit              steady = 0;
  int unsigned     bursts = 0;
  longint unsigned now = 0;
  burst_t          pending          [$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      axi_ar_ready_o <= 1'b0;
      axi_r_valid_o  <= 1'b0;
      axi_r_data_o   <= '0;
      axi_r_id_o     <= '0;
      axi_r_resp_o   <= '0;
      axi_r_last_o   <= 1'b0;
    end else begin
      now <= now + 1;

      if (axi_ar_valid_i && axi_ar_ready_o) begin
        burst_t      burst;
        int unsigned wait_cycles;
        if ((axi_ar_len_i != 8'd1) || (axi_ar_size_i != 3'd5) || (axi_ar_burst_i != 2'b10) ||
            (axi_ar_addr_i[4:0] != 5'd0)) begin
          $error("L2: malformed read address %h", axi_ar_addr_i);
        end
        foreach (pending[i]) begin
          if (pending[i].id == axi_ar_id_i) begin
            $error("L2: read ID %0d used while busy", axi_ar_id_i);
          end
        end
        burst.id         = axi_ar_id_i;
        burst.addr       = axi_ar_addr_i;
        burst.beat       = 0;
        wait_cycles      = min_latency + ($urandom % (max_latency - min_latency + 1));
        burst.due        = now + 64'(wait_cycles);
        burst.error_beat = error_line.exists(axi_ar_addr_i[PaWidth-1:6]) ? ($urandom % 2) : 2;
        if (line_latency.exists(axi_ar_addr_i[PaWidth-1:6])) begin
          burst.due = now + 64'(line_latency[axi_ar_addr_i[PaWidth-1:6]]);
        end
        pending.push_back(burst);
        bursts <= bursts + 1;
      end
      axi_ar_ready_o <= !hold_address && (($urandom % 4) != 0);

      // One beat per cycle from any burst that is due
      if (!axi_r_valid_o || axi_r_ready_i) begin
        int ready_list[$];
        ready_list.delete();
        axi_r_valid_o <= 1'b0;
        foreach (pending[i]) begin
          if ((pending[i].due <= now) && !(hold_last && (pending[i].beat == 1))) begin
            ready_list.push_back(i);
          end
        end
        // A steady L2 leaves no random gap between beats, so that a case can
        // place an event against a released beat to the cycle
        if (!hold && (ready_list.size() > 0) && (steady || ($urandom % 8 != 0))) begin
          int         pick;
          half_addr_t half;
          pick = ready_list[$urandom%ready_list.size()];
          half = pending[pick].addr[PaWidth-1:5];
          if (pending[pick].beat == 1) begin
            half[5] = !half[5];
          end
          axi_r_valid_o <= 1'b1;
          axi_r_id_o    <= pending[pick].id;
          axi_r_data_o  <= current_half(half);
          axi_r_resp_o  <= (pending[pick].error_beat == pending[pick].beat) ? 2'b10 : 2'b00;
          axi_r_last_o  <= pending[pick].beat == 1;
          if (pending[pick].beat == 1) begin
            pending.delete(pick);
          end else begin
            pending[pick].beat = 1;
          end
        end
      end
    end
  end

endmodule
