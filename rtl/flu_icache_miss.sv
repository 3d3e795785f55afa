// ============================================================================
// flu_icache_miss.sv
// Eight I-cache miss buffers and the AXI4 read master
// ============================================================================

module flu_icache_miss
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation, one per cycle
    input  logic       alloc_valid_i,
    input  line_addr_t alloc_line_i,
    input  logic       alloc_half_i,
    output logic       free_valid_o,
    output miss_id_t   free_id_o,
    output logic       prefetch_room_o,

    // Line lookups (demand, prefetch)
    input  line_addr_t lookup_line_i[2],
    output logic       lookup_hit_o [2],
    output miss_id_t   lookup_id_o  [2],

    // Invalidation
    input logic       kill_valid_i,
    input line_addr_t kill_line_i,
    input logic       kill_all_i,

    // Victim choice for the next read address
    output ic_set_t                    victim_set_o,
    input  logic    [      IcWays-1:0] victim_valid_i,
    input  plru_t                      victim_plru_i,
    input  logic                       evict_ready_i,
    input  logic    [             1:0] held_valid_i,
    input  ic_ref_t                    held_i        [           2],
    input  logic    [             1:0] guard_valid_i,
    input  logic    [             1:0] guard_next_i,
    input  ic_set_t                    guard_set_i   [           2],
    input  logic                       back_restart_i,
    input  logic    [RestartHolds-1:0] kept_valid_i,
    input  ic_ref_t                    kept_i        [RestartHolds],
    output logic                       evict_valid_o,
    output logic                       victim_take_o,
    output ic_way_t                    victim_way_o,

    // Restart read in F1, which a beat does not take its macro from
    input logic restart_read_i,

    // Fill writes and install
    output logic                      fill_valid_o,
    output ic_set_t                   fill_set_o,
    output ic_way_t                   fill_way_o,
    output logic                      fill_half_o,
    output logic     [WindowBits-1:0] fill_data_o,
    output logic                      install_valid_o,
    output miss_id_t                  install_id_o,
    output ic_set_t                   install_set_o,
    output ic_way_t                   install_way_o,
    output ic_tag_t                   install_tag_o,

    // Completion
    output logic [MissBuffers-1:0] wake_o,
    output logic [MissBuffers-1:0] wake_error_o,
    output logic                   release_o,

    // AXI4 read master
    output logic                   axi_ar_valid_o,
    input  logic                   axi_ar_ready_i,
    output logic [    PaWidth-1:0] axi_ar_addr_o,
    output logic [MissIdWidth-1:0] axi_ar_id_o,
    output logic [            7:0] axi_ar_len_o,
    output logic [            2:0] axi_ar_size_o,
    output logic [            1:0] axi_ar_burst_o,
    output logic [            3:0] axi_ar_cache_o,
    output logic [            2:0] axi_ar_prot_o,

    input  logic                    axi_r_valid_i,
    output logic                    axi_r_ready_o,
    input  logic [AxiDataWidth-1:0] axi_r_data_i,
    input  logic [ MissIdWidth-1:0] axi_r_id_i,
    input  logic [             1:0] axi_r_resp_i,
    input  logic                    axi_r_last_i
);

  `include "flu_assert.svh"

  localparam logic [1:0] BurstWrap = 2'b10;
  localparam int unsigned FreeWidth = $clog2(MissBuffers + 1);

  // --------------------------------------------------------------------------
  // Buffer state
  // --------------------------------------------------------------------------

  logic [MissBuffers-1:0] busy_q;

  logic [MissBuffers-1:0] busy_d;
  logic [MissBuffers-1:0] loaded_q;
  logic [MissBuffers-1:0] loaded_d;
  logic [MissBuffers-1:0] sent_q;
  logic [MissBuffers-1:0] sent_d;
  logic [MissBuffers-1:0] beat_q;
  logic [MissBuffers-1:0] beat_d;
  logic [MissBuffers-1:0] error_q;
  logic [MissBuffers-1:0] error_d;
  logic [MissBuffers-1:0] killed_q;
  logic [MissBuffers-1:0] killed_d;
  logic [MissBuffers-1:0] half_q;
  logic [MissBuffers-1:0] half_d;
  line_addr_t line_q[MissBuffers];
  line_addr_t line_d[MissBuffers];
  ic_way_t    way_q [MissBuffers];
  ic_way_t    way_d [MissBuffers];

  ic_set_t    buffer_set [MissBuffers];

  for (genvar b = 0; b < MissBuffers; b++) begin : g_set
    assign buffer_set[b] = line_q[b][IcSetWidth-1:0];
  end

  // --------------------------------------------------------------------------
  // Free buffers
  // --------------------------------------------------------------------------

  logic [FreeWidth-1:0] free_count;

  always_comb begin
    free_valid_o = 1'b0;
    free_id_o    = '0;
    free_count   = '0;
    for (int b = MissBuffers - 1; b >= 0; b--) begin
      if (!busy_q[b]) begin
        free_valid_o = 1'b1;
        free_id_o    = miss_id_t'(b);
        free_count   = free_count + 1'b1;
      end
    end
  end

  assign prefetch_room_o = free_count > FreeWidth'(DemandReserve);

  // --------------------------------------------------------------------------
  // Lookups and kills
  // --------------------------------------------------------------------------

  logic [MissBuffers-1:0] live;
  logic [MissBuffers-1:0] kill_now;

  assign live = busy_q & ~killed_q;

  for (genvar port = 0; port < 2; port++) begin : g_lookup
    logic [MissBuffers-1:0] match;

    always_comb begin
      lookup_id_o[port] = '0;
      for (int b = 0; b < MissBuffers; b++) begin
        match[b] = live[b] && (line_q[b] == lookup_line_i[port]);
        if (match[b]) begin
          lookup_id_o[port] = miss_id_t'(b);
        end
      end
    end

    assign lookup_hit_o[port] = |match;

    `FLU_ASSERT(LineOnce_A, $onehot0(match))
  end

  // A buffer whose read is in the AR register ignores a kill. The read
  // transfers after the invalidation, so the L2 returns new data for it,
  // and killing it would send a second burst of the line beside it.
  logic                       ar_valid_q;
  miss_id_t                   ar_id_q;
  logic     [MissBuffers-1:0] ar_held;

  always_comb begin
    ar_held = '0;
    if (ar_valid_q) begin
      ar_held[ar_id_q] = 1'b1;
    end
    for (int b = 0; b < MissBuffers; b++) begin
      kill_now[b] = live[b] && !ar_held[b] &&
          (kill_all_i || (kill_valid_i && (line_q[b] == kill_line_i)));
    end
  end

  // --------------------------------------------------------------------------
  // Read address and victim way
  // --------------------------------------------------------------------------

  logic     [    PaWidth-1:0] ar_addr_q;
  logic                       candidate_valid;
  miss_id_t                   candidate;
  logic                       load;
  logic     [     IcWays-1:0] reserved;
  logic     [     IcWays-1:0] open_ways;
  logic     [     IcWays-1:0] empty_ways;

  // The next buffer to send and its set are registered from the next state,
  // so that the victim read starts at a flop. Only the allocation arrives
  // late, and it picks between two precomputed choices.
  logic     [MissBuffers-1:0] waiting_base;
  logic                       base_valid;
  miss_id_t                   base_id;
  logic                       candidate_valid_d;
  miss_id_t                   candidate_d;
  ic_set_t                    victim_set_d;
  ic_set_t                    victim_set_q;
  ic_set_t                    victim_before_q;

  always_comb begin
    base_valid = 1'b0;
    base_id    = '0;
    for (int b = MissBuffers - 1; b >= 0; b--) begin
      if (waiting_base[b]) begin
        base_valid = 1'b1;
        base_id    = miss_id_t'(b);
      end
    end

    candidate_valid_d = base_valid;
    candidate_d       = base_id;
    victim_set_d      = buffer_set[base_id];
    if (alloc_valid_i && (!base_valid || (free_id_o < base_id))) begin
      candidate_valid_d = 1'b1;
      candidate_d       = free_id_o;
      victim_set_d      = alloc_line_i[IcSetWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid <= 1'b0;
      candidate       <= '0;
      victim_set_q    <= '0;
      victim_before_q <= '1;
    end else begin
      candidate_valid <= candidate_valid_d;
      candidate       <= candidate_d;
      victim_set_q    <= victim_set_d;
      victim_before_q <= victim_set_d - 1'b1;
    end
  end

  assign victim_set_o = victim_set_q;

  // Ways already promised to other fills of the same set, the ways of the
  // window waiting in F3, which a victim broadcast would send back to be
  // read again, and the lines held for a restart until it reads them
  logic [IcWays-1:0] fill_ways;
  logic [IcWays-1:0] window_ways;
  logic [IcWays-1:0] restart_ways;
  logic              restart_yield;

  always_comb begin
    fill_ways    = '0;
    window_ways  = '0;
    restart_ways = '0;
    for (int b = 0; b < MissBuffers; b++) begin
      if (busy_q[b] && loaded_q[b] && (buffer_set[b] == victim_set_o)) begin
        fill_ways[way_q[b]] = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (held_valid_i[k] && (held_i[k].set == victim_set_o)) begin
        window_ways[held_i[k].way] = 1'b1;
      end
    end
    for (int k = 0; k < RestartHolds; k++) begin
      if (kept_valid_i[k] && (kept_i[k].set == victim_set_o)) begin
        restart_ways[kept_i[k].way] = 1'b1;
      end
    end
  end

  // The held lines give way when they and the window in F3 would leave no
  // way of the set to the fills, so that a fill never waits on a restart
  // that waits on it. They take at most two ways of a set with the window,
  // so only a set of two ways needs the check, and a larger set keeps it
  // off the victim path.
  if (IcWays > 2) begin : g_hold_fits
    assign restart_yield = 1'b0;

    `FLU_ASSERT(HoldsLeaveWay_A, !(&(window_ways | restart_ways)))
  end else begin : g_hold_yields
    assign restart_yield = &(window_ways | restart_ways);
  end

  assign reserved   = fill_ways | window_ways | (restart_yield ? '0 : restart_ways);

  assign open_ways  = ~reserved;
  assign empty_ways = open_ways & ~victim_valid_i;

  always_comb begin
    victim_way_o = plru_victim(victim_plru_i, open_ways);
    for (int w = IcWays - 1; w >= 0; w--) begin
      if (empty_ways[w]) begin
        victim_way_o = ic_way_t'(w);
      end
    end
  end

  // A buffer waits while other fills and the window in F3 hold every way of
  // its set
  logic way_open;

  assign way_open = |open_ways;

  // No valid way is evicted in the set of a restart read in F1 or F2, or
  // in the set of the next line of a straddling redirect there, whose hit
  // way the broadcast could take from it before its window leaves. The
  // next set is matched as the victim set less one, from a register. Nor
  // is one evicted in the cycle in which a back-end restart transfers,
  // because its request reaches F1 only in the next cycle and no set of it
  // is known yet. A victim that is an empty way goes ahead.
  logic guard_hit;
  logic guarded;

  assign guard_hit = (guard_valid_i[0] && (guard_set_i[0] == victim_set_o)) ||
                     (guard_valid_i[1] && (guard_set_i[1] == victim_set_o)) ||
                     (guard_next_i[0] && (guard_set_i[0] == victim_before_q)) ||
                     (guard_next_i[1] && (guard_set_i[1] == victim_before_q));
  assign guarded = (guard_hit || back_restart_i) && (empty_ways == '0);

  // A buffer killed in this cycle is freed rather than sent. Its read would
  // leave after the kill, where the L2 takes it as a live burst of the line.
  assign load = candidate_valid && !kill_now[candidate] && way_open && !guarded &&
      (!ar_valid_q || axi_ar_ready_i) && evict_ready_i;
  assign victim_take_o = load;
  assign evict_valid_o = load && victim_valid_i[victim_way_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_id_q    <= '0;
    end else if (load) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= {line_q[candidate], half_q[candidate], {WindowLsb{1'b0}}};
      ar_id_q    <= candidate;
    end else if (axi_ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign axi_ar_valid_o = ar_valid_q;
  assign axi_ar_addr_o  = ar_addr_q;
  assign axi_ar_id_o    = ar_id_q;
  assign axi_ar_len_o   = 8'd1;
  assign axi_ar_size_o  = 3'($clog2(WindowBytes));
  assign axi_ar_burst_o = BurstWrap;
  assign axi_ar_cache_o = 4'b0010;
  assign axi_ar_prot_o  = 3'b100;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  localparam int unsigned HoldDepth = 2;

  logic                        r_take;
  logic                        held;
  logic                        drain;
  logic                        park;
  logic                        keep_valid;
  logic                        keep_second;
  logic     [   HoldDepth-1:0] hold_valid_q;
  miss_id_t                    hold_id_q    [HoldDepth];
  logic     [   HoldDepth-1:0] hold_error_q;
  logic     [AxiDataWidth-1:0] hold_data_q  [HoldDepth];
  logic                        beat_take;
  miss_id_t                    beat_id;
  logic                        beat_error;
  logic     [AxiDataWidth-1:0] beat_data;
  logic                        beat_last;
  logic                        beat_drop;

  // RREADY comes from the register alone, so it does not wait for the F1
  // select. It is low while both entries are full.
  assign axi_r_ready_o = rst_ni && !hold_valid_q[HoldDepth-1];
  assign r_take        = axi_r_valid_i && axi_r_ready_o;

  // No beat is written in a cycle with a restart read in F1, because the
  // read of the same macro would be lost and the restart read again. Beats
  // that arrive in such a cycle or behind a held one are held, and the
  // oldest is written in the next cycle without a restart read.
  assign held          = hold_valid_q[0];
  assign drain         = held && !restart_read_i;
  assign park          = r_take && (held || restart_read_i);

  // Entries left after the write, oldest first
  assign keep_valid    = drain ? hold_valid_q[1] : hold_valid_q[0];
  assign keep_second   = !drain && hold_valid_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_error_q <= '0;
      for (int i = 0; i < HoldDepth; i++) begin
        hold_id_q[i] <= '0;
      end
    end else begin
      hold_valid_q[0] <= keep_valid || park;
      hold_valid_q[1] <= keep_second || (keep_valid && park);
      if (drain || !held) begin
        hold_id_q[0]    <= (drain && hold_valid_q[1]) ? hold_id_q[1] : axi_r_id_i;
        hold_error_q[0] <= (drain && hold_valid_q[1]) ? hold_error_q[1] : axi_r_resp_i[1];
      end
      if (keep_valid && !keep_second) begin
        hold_id_q[1]    <= axi_r_id_i;
        hold_error_q[1] <= axi_r_resp_i[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park && (drain || !held)) begin
      hold_data_q[0] <= (drain && hold_valid_q[1]) ? hold_data_q[1] : axi_r_data_i;
    end else if (drain && hold_valid_q[1]) begin
      hold_data_q[0] <= hold_data_q[1];
    end
    if (park && keep_valid && !keep_second) begin
      hold_data_q[1] <= axi_r_data_i;
    end
  end

  assign beat_take    = drain || (r_take && !park);
  assign beat_id      = held ? hold_id_q[0] : axi_r_id_i;
  assign beat_error   = held ? hold_error_q[0] : axi_r_resp_i[1];
  assign beat_data    = held ? hold_data_q[0] : axi_r_data_i;
  assign beat_last    = beat_q[beat_id];
  assign beat_drop    = killed_q[beat_id] || kill_now[beat_id] || error_q[beat_id] || beat_error;

  assign fill_valid_o = beat_take && !beat_drop;
  assign fill_set_o   = buffer_set[beat_id];
  assign fill_way_o   = way_q[beat_id];
  assign fill_half_o  = half_q[beat_id] ^ beat_q[beat_id];

  // A window narrower than the bus arrives in the byte lanes of its address
  localparam int unsigned AxiLanes = AxiDataWidth / WindowBits;

  if (AxiLanes == 1) begin : g_beat_whole
    assign fill_data_o = beat_data;
  end else begin : g_beat_lane
    localparam int unsigned LaneWidth = $clog2(AxiLanes);

    logic [LaneWidth-1:0] fill_lane;

    assign fill_lane   = LaneWidth'({line_q[beat_id], fill_half_o});
    assign fill_data_o = beat_data[fill_lane*WindowBits+:WindowBits];
  end

  assign install_valid_o = fill_valid_o && beat_last;
  assign install_id_o    = beat_id;
  assign install_set_o   = fill_set_o;
  assign install_way_o   = fill_way_o;
  assign install_tag_o   = line_q[beat_id][LineAddrWidth-1:IcSetWidth];

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  always_comb begin
    busy_d       = busy_q;
    loaded_d     = loaded_q;
    sent_d       = sent_q;
    beat_d       = beat_q;
    error_d      = error_q;
    killed_d     = killed_q;
    half_d       = half_q;
    line_d       = line_q;
    way_d        = way_q;
    wake_o       = '0;
    wake_error_o = '0;
    release_o    = 1'b0;

    if (load) begin
      loaded_d[candidate] = 1'b1;
      way_d[candidate]    = victim_way_o;
    end

    if (ar_valid_q && axi_ar_ready_i) begin
      sent_d[ar_id_q] = 1'b1;
    end

    if (beat_take) begin
      beat_d[beat_id] = 1'b1;
      if (beat_error) begin
        error_d[beat_id] = 1'b1;
      end
      if (beat_last) begin
        busy_d[beat_id]   = 1'b0;
        loaded_d[beat_id] = 1'b0;
        sent_d[beat_id]   = 1'b0;
        beat_d[beat_id]   = 1'b0;
        error_d[beat_id]  = 1'b0;
        killed_d[beat_id] = 1'b0;
        release_o         = 1'b1;
        if (!killed_q[beat_id] && !kill_now[beat_id]) begin
          wake_o[beat_id]       = 1'b1;
          wake_error_o[beat_id] = error_q[beat_id] || beat_error;
        end
      end
    end

    // A killed buffer keeps its read in flight and drops the beats
    for (int b = 0; b < MissBuffers; b++) begin
      if (kill_now[b]) begin
        wake_o[b] = 1'b1;
        if (loaded_d[b]) begin
          killed_d[b] = 1'b1;
        end else begin
          busy_d[b] = 1'b0;
          release_o = 1'b1;
        end
      end
    end

    // Buffers that wait to send, before this cycle's allocation
    waiting_base = busy_d & ~killed_d & ~loaded_d;

    // A buffer's flags are cleared when it frees, so the allocation, which
    // arrives late, sets only its address
    if (alloc_valid_i) begin
      busy_d[free_id_o] = 1'b1;
      half_d[free_id_o] = alloc_half_i;
      line_d[free_id_o] = alloc_line_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      loaded_q <= '0;
      sent_q   <= '0;
      beat_q   <= '0;
      error_q  <= '0;
      killed_q <= '0;
      half_q   <= '0;
      for (int b = 0; b < MissBuffers; b++) begin
        line_q[b] <= '0;
        way_q[b]  <= '0;
      end
    end else begin
      busy_q   <= busy_d;
      loaded_q <= loaded_d;
      sent_q   <= sent_d;
      beat_q   <= beat_d;
      error_q  <= error_d;
      killed_q <= killed_d;
      half_q   <= half_d;
      line_q   <= line_d;
      way_q    <= way_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic unused_resp;
  assign unused_resp = axi_r_resp_i[0];

  `FLU_ASSERT_INIT(WindowIsBeat_A, WindowBits == AxiDataWidth)
  `FLU_ASSERT(AllocFree_A, alloc_valid_i |-> free_valid_o)
  `FLU_ASSERT(BeatHasRequest_A, axi_r_valid_i |-> busy_q[axi_r_id_i] && sent_q[axi_r_id_i])
  `FLU_ASSERT(
      BeatLast_A,
      axi_r_valid_i |-> (axi_r_last_i == (beat_q[axi_r_id_i] || (hold_valid_q[0] && (hold_id_q[0] == axi_r_id_i)) || (hold_valid_q[1] && (hold_id_q[1] == axi_r_id_i)))))
  `FLU_ASSERT(HoldInOrder_A, hold_valid_q[1] |-> hold_valid_q[0])
  `FLU_ASSERT(HoldRoom_A, park |-> !keep_second)
  `FLU_ASSERT(HoldWritten_A, held && !restart_read_i |-> beat_take && (beat_id == hold_id_q[0]))
  `FLU_ASSERT(NoFillAtRestart_A, restart_read_i |-> !beat_take)
  `FLU_ASSERT(HoldFullStalls_A, hold_valid_q[HoldDepth-1] |-> !axi_r_ready_o)
  `FLU_ASSERT(ArStable_A, axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable
                          (axi_ar_addr_o) && $stable(axi_ar_id_o))
  `FLU_ASSERT(FillWayFree_A, load |-> !reserved[victim_way_o])
  `FLU_ASSERT(GuardNoEvict_A, evict_valid_o |-> !guard_hit)
  `FLU_ASSERT(BackRestartNoEvict_A, evict_valid_o |-> !back_restart_i)
  `FLU_ASSERT(RestartHeld_A, load && !restart_yield |-> !restart_ways[victim_way_o])
  `FLU_ASSERT(VictimBefore_A, victim_before_q == victim_set_q - 1'b1)
  `FLU_ASSERT(KilledSent_A, (killed_q & ~sent_q) == '0)
  `FLU_ASSERT(KillAfterSend_A, (kill_now & loaded_q & ~sent_q) == '0)
  `FLU_ASSERT(FreeIsClear_A, ((loaded_q | sent_q | beat_q | error_q | killed_q) & ~busy_q) == '0)
  `FLU_ASSERT(CandidateValid_A, candidate_valid == |(live & ~loaded_q))
  `FLU_ASSERT(
      CandidateLowest_A,
      candidate_valid |-> (live[candidate] && !loaded_q[candidate] && ((live & ~loaded_q & ((MissBuffers'(1) << candidate) - 1'b1)) == '0)))
  `FLU_ASSERT(CandidateSet_A, candidate_valid |-> (victim_set_q == buffer_set[candidate]))
  `FLU_ASSERT_KNOWN(RValidKnown_A, axi_r_valid_i)
  `FLU_ASSERT_KNOWN(ArValidKnown_A, axi_ar_valid_o)

endmodule
