// ============================================================================
// tb_l2.sv
// AXI4 L2 memory model for instruction line fills
// ============================================================================

module tb_l2
  import flu_pkg::*;
  import tb_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,

  input  logic                    ar_valid_i,
  output logic                    ar_ready_o,
  input  logic [PaWidth-1:0]      ar_addr_i,
  input  logic [MissIdWidth-1:0]  ar_id_i,
  input  logic [7:0]              ar_len_i,
  input  logic [2:0]              ar_size_i,
  input  logic [1:0]              ar_burst_i,
  input  logic [3:0]              ar_cache_i,
  input  logic [2:0]              ar_prot_i,

  output logic                    r_valid_o,
  input  logic                    r_ready_i,
  output logic [AxiDataWidth-1:0] r_data_o,
  output logic [MissIdWidth-1:0]  r_id_o,
  output logic [1:0]              r_resp_o,
  output logic                    r_last_o
);

  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay  = 2'b00;
  localparam logic [1:0] RespSlave = 2'b10;

  // --------------------------------------------------------------------------
  // Outstanding reads
  // --------------------------------------------------------------------------

  // Data is taken when the request is accepted, so a burst requested
  // before a store to its line returns the old bytes.
  class tb_l2_read;
    longint unsigned address;
    int unsigned     id;
    longint unsigned ready_cycle;
    int unsigned     beats_sent;
    logic [255:0]    data [2];
    bit              error [2];
    bit              killed;
  endclass

  tb_l2_read       pending[$];
  tb_l2_read       active;
  tb_l2_read       outstanding[$];
  int unsigned     duplicate_requests;
  bit              busy_id     [MissBuffers];
  longint unsigned cycle;
  int unsigned     requests;
  int unsigned     error_count;
  int unsigned     error_responses;
  int unsigned     r_stall_cycles;
  int unsigned     outside_reads;
  int unsigned     max_outstanding;

  // A test can hold back the bursts of one line, or only their last beats
  bit              hold_valid;
  bit              hold_last_valid;
  longint unsigned hold_address;

  // With strict_line_kill set, an invalidation kills only bursts whose AR
  // has transferred. A request still waiting at the port transfers after
  // the invalidation and reads the new bytes, so a second burst of its
  // line while it is outstanding is a duplicate. +lenient_line_kill clears it.
  bit              strict_line_kill;

  initial begin
    active          = null;
    cycle           = 0;
    requests        = 0;
    error_count     = 0;
    error_responses = 0;
    r_stall_cycles  = 0;
    outside_reads   = 0;
    max_outstanding = 0;
    duplicate_requests = 0;
    hold_valid      = 0;
    hold_last_valid = 0;
    hold_address    = 0;
    kill_waiting    = 0;
    strict_line_kill = !$test$plusargs("lenient_line_kill");
  end

  function automatic bit same_line(longint unsigned a, longint unsigned b);
    return (a >> LineLsb) == (b >> LineLsb);
  endfunction

  // An invalidation or fence.i kills the bursts of the lines it names, so a
  // second request of such a line is allowed
  function automatic void kill_line(longint unsigned address);
    foreach (outstanding[i]) begin
      if ((outstanding[i].address >> LineLsb) == (address >> LineLsb)) outstanding[i].killed = 1;
    end
  endfunction

  function automatic void kill_all();
    foreach (outstanding[i]) outstanding[i].killed = 1;
  endfunction

  // A request valid at the AR port when its line is killed is killed as
  // well. It is the next request accepted, since a valid request holds.
  bit              kill_waiting;

  function automatic void kill_waiting_request();
    kill_waiting = 1;
  endfunction

  function automatic bit line_outstanding(longint unsigned address);
    foreach (outstanding[i]) begin
      if ((outstanding[i].address >> LineLsb) == (address >> LineLsb)) return 1;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Request checks
  // --------------------------------------------------------------------------

  function automatic void check_request();
    if (ar_burst_i != BurstWrap) begin
      $error("l2: ARBURST %0d, expected WRAP", ar_burst_i);
      error_count++;
    end
    if (ar_len_i != 8'd1) begin
      $error("l2: ARLEN %0d, expected 1 (two beats)", ar_len_i);
      error_count++;
    end
    if (ar_size_i != 3'd5) begin
      $error("l2: ARSIZE %0d, expected 5 (32 bytes)", ar_size_i);
      error_count++;
    end
    if (ar_addr_i[4:0] != 5'd0) begin
      $error("l2: ARADDR %h not aligned to a half line", ar_addr_i);
      error_count++;
    end
    if (busy_id[ar_id_i]) begin
      $error("l2: ARID %0d reused while its read is outstanding", ar_id_i);
      error_count++;
    end
    // A read outside memory is legal on a wrong path (a predicted target of
    // zero, for example); it gets a decode error, which is counted
    if (!memory_h.backed(ar_addr_i)) begin
      outside_reads++;
    end
    if (ar_cache_i != 4'b0010 || ar_prot_i != 3'b100) begin
      $error("l2: ARCACHE %b ARPROT %b, expected 0010 and 100", ar_cache_i, ar_prot_i);
      error_count++;
    end
    foreach (outstanding[i]) begin
      if ((outstanding[i].address >> LineLsb) == (64'(ar_addr_i) >> LineLsb) && !outstanding[i].killed) begin
        $error("l2: cycle %0d: line %h requested again while its burst is outstanding", cycle, ar_addr_i);
        error_count++;
        duplicate_requests++;
      end
    end
    if (outstanding.size() >= MissBuffers) begin
      $error("l2: more than %0d bursts outstanding", MissBuffers);
      error_count++;
    end
  endfunction

  // Run of bursts being sent and the count that opens the next one
  bit              run_open;
  int unsigned     run_bursts;

  initial begin
    run_open   = 0;
    run_bursts = 0;
  end

  // Oldest ready read of a free response slot. Reads of one ID stay in
  // order because an ID has one read at a time.
  function automatic int pick_ready();
    int candidates[$];
    longint unsigned oldest;
    oldest = cycle;
    foreach (pending[i]) begin
      if (pending[i].ready_cycle <= cycle && !(hold_valid && same_line(pending[i].address, hold_address)) &&
          !(hold_last_valid && pending[i].beats_sent == 1 && same_line(pending[i].address, hold_address))) begin
        candidates.push_back(i);
        if (pending[i].ready_cycle < oldest) oldest = pending[i].ready_cycle;
      end
    end
    if (candidates.size() == 0) begin
      run_open = 0;
      return -1;
    end

    // Held bursts open a run
    if (config_h.l2_run_max != 0 && !run_open) begin
      if (run_bursts == 0) run_bursts = config_h.pick(StreamL2Order, config_h.l2_run_min, config_h.l2_run_max);
      if (candidates.size() < run_bursts && cycle - oldest < config_h.l2_run_wait) return -1;
      run_open   = 1;
      run_bursts = 0;
    end
    return candidates[config_h.next(StreamL2Order) % candidates.size()];
  endfunction

  // --------------------------------------------------------------------------
  // Channel process
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      outstanding.delete();
      active       = null;
      kill_waiting = 0;
      foreach (busy_id[i]) busy_id[i] = 0;
      ar_ready_o <= 1'b0;
      r_valid_o  <= 1'b0;
      r_data_o   <= '0;
      r_id_o     <= '0;
      r_resp_o   <= RespOkay;
      r_last_o   <= 1'b0;
    end else begin
      cycle++;

      // Accept
      if (ar_valid_i && ar_ready_o) begin
        tb_l2_read read;
        check_request();
        read             = new();
        read.address     = ar_addr_i;
        read.id          = ar_id_i;
        read.ready_cycle = cycle + config_h.pick(StreamL2Latency, config_h.l2_latency_min, config_h.l2_latency_max);
        read.beats_sent  = 0;
        read.killed      = kill_waiting;
        kill_waiting     = 0;
        for (int beat = 0; beat < 2; beat++) begin
          longint unsigned beat_address;
          beat_address     = 64'(ar_addr_i) ^ (64'(beat) << 5);
          read.data[beat]  = memory_h.read_half_line(beat_address);
          read.error[beat] = memory_h.line_error(beat_address) || !memory_h.backed(beat_address);
        end
        busy_id[ar_id_i] = 1;
        pending.push_back(read);
        outstanding.push_back(read);
        requests++;
        if (pending.size() > max_outstanding) max_outstanding = pending.size();
      end

      // Beat taken. A beat that RREADY holds back is driven again unchanged.
      if (r_valid_o && !r_ready_i) begin
        r_stall_cycles++;
      end
      if (r_valid_o && r_ready_i) begin
        if (r_resp_o == RespSlave) error_responses++;
        active.beats_sent++;
        if (active.beats_sent == 2) begin
          busy_id[active.id] = 0;
          foreach (outstanding[i]) begin
            if (outstanding[i] == active) begin
              outstanding.delete(i);
              break;
            end
          end
          active = null;
        end else if (config_h.l2_interleave) begin
          pending.push_back(active);
          active = null;
        end
      end

      // Next beat
      if (active == null) begin
        int index;
        index = pick_ready();
        if (index >= 0) begin
          active = pending[index];
          pending.delete(index);
        end
      end
      if (active != null) begin
        r_valid_o <= 1'b1;
        r_data_o  <= active.data[active.beats_sent];
        r_id_o    <= MissIdWidth'(active.id);
        r_last_o  <= (active.beats_sent == 1);
        r_resp_o  <= active.error[active.beats_sent] ? RespSlave : RespOkay;
      end else begin
        r_valid_o <= 1'b0;
        r_last_o  <= 1'b0;
      end

      ar_ready_o <= config_h.chance(StreamL2Ready, config_h.l2_ar_ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  r_ready_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(r_ready_i))
    else begin
      error_count++;
      $error("l2: RREADY unknown");
    end

  property ar_stable_until_ready;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_addr_i) && $stable(ar_id_i);
  endproperty
  ar_stable: assert property (ar_stable_until_ready)
    else begin
      error_count++;
      $error("l2: AR request changed before it was accepted");
    end

  ar_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ar_valid_i))
    else begin
      error_count++;
      $error("l2: ARVALID unknown");
    end

endmodule
