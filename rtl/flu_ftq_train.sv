// ============================================================================
// flu_ftq_train.sv
// Training pick and head pointer of the queue
// ============================================================================

module flu_ftq_train
  import flu_pkg::*;
  import flu_ftq_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  input  ftq_ptr_t                     head_i,
  input  ftq_ptr_t                     retire_i,
  input  logic                         src_decode_i,
  input  ftq_ptr_t                     decode_tail_i,
  input  logic [UpdatePorts-1:0]       override_pick_i,
  input  ftq_ptr_t                     override_tail_i     [UpdatePorts],
  input  ftq_ptr_t                     override_pick_tail_i,
  output ftq_ptr_t                     head_step_o,
  output ftq_ptr_t                     head_next_o,

  // --------------------------------------------------------------------------
  // Entry storage
  // --------------------------------------------------------------------------
  input  ftq_mask_t                    train_flags_i,
  output ftq_slot_t                    pick_o,
  input  bp_train_t                    train_record_i,

  // --------------------------------------------------------------------------
  // Predictor
  // --------------------------------------------------------------------------
  output logic                         bp_train_valid_o,
  output bp_train_t                    bp_train_o,
  input  logic                         bp_train_ready_i
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Training and freeing
  // --------------------------------------------------------------------------

  logic       pick_valid_q;
  logic       pick_valid_d;
  ftq_slot_t  pick_q;
  logic       train_valid_q;
  logic       train_valid_d;
  bp_train_t  train_q;

  ftq_mask_t  train_pending;
  ftq_ptr_t   train_ptr;
  logic       pick_wanted;
  logic       pick_free;
  logic       train_free;
  ftq_ptr_t   head_step;
  ftq_ptr_t   head_d;

  // The oldest retired entry with something to train is picked in one cycle
  // and its record is read in the next, so the search sees only registers.
  // The picked entry stays at the head until the read, so that its slot
  // cannot be allocated while it waits for the training register. A trap
  // that names it in the pick cycle clears its train flag, and the read
  // cycle then frees it without training.
  assign train_pending = train_flags_i & ftq_range_mask(head_i, retire_i)
                         & ~ftq_onehot(pick_valid_q, head_i.idx);
  assign train_ptr     = ftq_first(train_pending, head_i);
  assign pick_wanted   = train_flags_i[pick_q];
  assign train_free    = !train_valid_q || bp_train_ready_i;
  assign pick_free     = !pick_valid_q || train_free || !pick_wanted;

  always_comb begin
    train_valid_d = train_valid_q && !bp_train_ready_i;
    if (pick_valid_q && pick_wanted && train_free) begin
      train_valid_d = 1'b1;
    end

    pick_valid_d = 1'b0;
    if (!pick_free) begin
      head_step    = head_i;
      pick_valid_d = 1'b1;
    end else if (train_pending != '0) begin
      head_step    = train_ptr;
      pick_valid_d = 1'b1;
    end else begin
      head_step = retire_i;
    end
  end

  // Head clamped to the new tail of a cut among retired entries. Whether a
  // cut lies before the step is found from the pending mask in parallel with
  // the search, so that the clamp does not wait for the picked pointer.
  function automatic logic head_cut(ftq_ptr_t cut_tail, logic free, ftq_mask_t pending,
                                    ftq_ptr_t head, ftq_ptr_t retire);
    if (!free) begin
      return 1'b0;
    end else if (pending != '0) begin
      return (pending & ftq_range_mask(head, cut_tail)) == '0;
    end
    return ftq_before(cut_tail, retire, head);
  endfunction

  logic [UpdatePorts-1:0]  override_clamp;
  logic                    head_clamp;

  for (genvar port = 0; port < UpdatePorts; port++) begin : g_override_head
    assign override_clamp[port] = head_cut(override_tail_i[port], pick_free, train_pending, head_i,
                                           retire_i);
  end

  always_comb begin
    if (src_decode_i) begin
      head_clamp = head_cut(decode_tail_i, pick_free, train_pending, head_i, retire_i);
      head_d     = head_clamp ? decode_tail_i : head_step;
    end else begin
      head_clamp = |(override_pick_i & override_clamp);
      head_d     = head_clamp ? override_pick_tail_i : head_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= 1'b0;
      train_valid_q <= 1'b0;
    end else begin
      pick_valid_q  <= pick_valid_d;
      train_valid_q <= train_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else if (pick_free && (train_pending != '0)) begin
      pick_q <= train_ptr.idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid_q && pick_wanted && train_free) begin
      train_q <= train_record_i;
    end
  end

  assign pick_o           = pick_q;
  assign head_step_o      = head_step;
  assign head_next_o      = head_d;
  assign bp_train_valid_o = train_valid_q;
  assign bp_train_o       = train_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Handshakes
  `FLU_ASSERT(TrainStable_A,
              (bp_train_valid_o && !bp_train_ready_i)
              |=> (bp_train_valid_o && $stable(bp_train_o)))

  // A decode cut or a BP2 override names an entry that has not retired, so
  // its new tail never lies before the head step
  `FLU_ASSERT(CutTailLive_A, !head_clamp)

endmodule
