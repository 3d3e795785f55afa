// ============================================================================
// flu_seq_crack.sv
// Vector crack and ROM sequence engine
// ============================================================================

module flu_seq_crack
  import flu_pkg::*;
  import flu_seq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flush_i,

    input logic         load_i,
    input crack_desc_t  load_desc_i,
    input crack_state_t load_state_i,

    output logic                busy_o,
    output logic                first_o,
    output logic                sp_o,
    output logic                fault_o,
    output logic [SeqWidth-1:0] out_valid_o,
    output uop_t                out_uop_o  [SeqWidth],
    input  logic                advance_i,
    output logic                done_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Engine state
  // --------------------------------------------------------------------------

  crack_desc_t  desc_q;
  logic         desc_load;
  crack_state_t state_q;
  crack_state_t state_d;
  logic         busy_q;
  logic         busy_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      state_q <= '0;
      desc_q  <= '0;
    end else begin
      busy_q  <= busy_d;
      state_q <= state_d;
      if (desc_load) begin
        desc_q <= load_desc_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // ROM
  // --------------------------------------------------------------------------

  logic [2:0] rom_index[SeqWidth];
  rom_uop_t rom_uop[SeqWidth];
  logic [2:0] rom_count;

  for (genvar slot = 0; slot < SeqWidth; slot++) begin : g_rom_index
    assign rom_index[slot] = 3'(state_q.pos) + 3'(slot);
  end

  flu_seq_rom #(
      .ReadPorts(SeqWidth)
  ) u_rom_run (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op_i   (desc_q.base.op),
      .index_i(rom_index),
      .count_o(rom_count),
      .uop_o  (rom_uop)
  );

  // --------------------------------------------------------------------------
  // Sequence length
  // --------------------------------------------------------------------------

  // Vector lengths come with the descriptor, found before the load, and a
  // faulting crack is one uop
  logic [CountWidth-1:0] total;

  always_comb begin
    if (desc_q.fault) begin
      total = CountWidth'(1);
    end else if (desc_q.shape == SH_ROM) begin
      total = CountWidth'(rom_count);
    end else begin
      total = desc_q.total;
    end
  end

  // --------------------------------------------------------------------------
  // Four steps per cycle
  // --------------------------------------------------------------------------

  crack_state_t step_state[SeqWidth+1];

  assign step_state[0] = state_q;

  for (genvar slot = 0; slot < SeqWidth; slot++) begin : g_step
    flu_seq_step u_step (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .desc_i (desc_q),
        .total_i(total),
        .state_i(step_state[slot]),
        .rom_i  (rom_uop[slot]),
        .uop_o  (out_uop_o[slot]),
        .next_o (step_state[slot+1])
    );

    assign out_valid_o[slot] = busy_q && ((state_q.pos + CountWidth'(slot)) < total);
  end

  // The descriptor is written whenever the engine can take a new one, not
  // only on a load, because the load decision comes late in the cycle. A
  // descriptor written without a load is never used.
  assign desc_load = !busy_q || done_o;

  assign busy_o = busy_q;
  assign first_o = busy_q && (state_q.pos == '0);
  assign sp_o = names_sp(desc_q.base);
  assign fault_o = busy_q && desc_q.fault;
  assign done_o = busy_q && advance_i && ((state_q.pos + CountWidth'(SeqWidth)) >= total);

  always_comb begin
    busy_d  = busy_q;
    state_d = state_q;
    if (flush_i) begin
      busy_d = 1'b0;
    end else if (load_i) begin
      busy_d  = 1'b1;
      state_d = load_state_i;
    end else if (busy_q && advance_i) begin
      state_d = step_state[SeqWidth];
      if (done_o) begin
        busy_d = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(LoadWhenIdle_A, load_i |-> (!busy_q || done_o))
  `FLU_ASSERT(OutValidContiguous_A, ((out_valid_o + SeqWidth'(1)) & out_valid_o) == '0)
  `FLU_ASSERT(TotalNonZero_A, busy_q |-> (total != '0))
  `FLU_ASSERT(FirstHasOutput_A, first_o |-> out_valid_o[0])

endmodule
