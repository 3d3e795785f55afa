// ============================================================================
// flu_ftq_store.sv
// Fetch target queue entry storage and read ports
// ============================================================================

// The entries are flops with per-slot write enables instead of the flop
// wrapper, which has one write port, because up to eight writers land in one
// cycle. Data fields are not reset, because every slot is written by its
// allocation before a read can be taken as valid. The final flag is checked
// against the whole pointer, because a stale pointer can share its slot with
// a live entry.
module flu_ftq_store
  import flu_pkg::*;
  import flu_ftq_pkg::*;
#(
  parameter int unsigned InfoPorts = 1
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  input  logic                         alloc_write_i,
  input  ftq_slot_t                    alloc_ftq_i,
  input  bp_window_t                   alloc_i          [PredWindows],

  input  logic [UpdatePorts-1:0]       update_take_i,
  input  logic [UpdatePorts-1:0]       update_valid_i,
  input  bp_update_t                   update_i         [UpdatePorts],

  input  logic                         cut_valid_i,
  input  ftq_cut_t                     cut_i,

  input  logic [DecodeWidth-1:0]       branch_valid_i,
  input  dec_cf_t                      branch_i         [DecodeWidth],

  input  logic                         seq_valid_i,
  input  ftq_slot_t                    seq_ftq_i,
  input  vstate_t                      seq_vstate_i,
  input  sp_delta_t                    seq_sp_delta_i,

  input  logic                         untrain_valid_i,
  input  ftq_slot_t                    untrain_ftq_i,

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  input  ftq_ptr_t                     head_i,
  input  ftq_ptr_t                     tail_i,

  input  ftq_ptr_t                     info_ptr_i       [InfoPorts],
  output ftq_info_t                    info_o           [InfoPorts],

  output ftq_mask_t                    train_o,
  input  ftq_slot_t                    train_ftq_i,
  output bp_train_t                    train_record_o,

  input  ftq_slot_t                    ckpt_ftq_i,
  output bp_ckpt_t                     ckpt_o,

  input  ftq_slot_t                    branch_ftq_i,
  output window_addr_t                 branch_window_o,

  input  ftq_slot_t                    refetch_ftq_i,
  output vstate_t                      refetch_vstate_o,
  output sp_delta_t                    refetch_sp_delta_o
);

`include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  window_addr_t        window_q      [FtqDepth];
  parcel_t             start_q       [FtqDepth];
  ftq_pred_t           pred_q        [FtqDepth];
  bp_ckpt_t            ckpt_q        [FtqDepth];
  bp_meta_t            meta_q        [FtqDepth];
  vstate_t             vstate_q      [FtqDepth];
  sp_delta_t           sp_delta_q    [FtqDepth];
  logic [Parcels-1:0]  branch_q      [FtqDepth];
  logic                mispredict_q  [FtqDepth];
  parcel_t             mis_parcel_q  [FtqDepth];
  ftq_mask_t           final_q;
  ftq_mask_t           train_q;

  // --------------------------------------------------------------------------
  // Write select per slot
  // --------------------------------------------------------------------------

  logic                alloc_we      [FtqDepth];
  bp_window_t          alloc_data    [FtqDepth];
  logic [UpdatePorts-1:0] update_hit   [FtqDepth];
  logic [UpdatePorts-1:0] update_match [FtqDepth];
  logic                update_we     [FtqDepth];
  logic                update_final  [FtqDepth];
  bp_update_t          update_data   [FtqDepth];
  logic                cut_we        [FtqDepth];
  logic [Parcels-1:0]  branch_set    [FtqDepth];
  logic                seq_we        [FtqDepth];
  logic                untrain_we    [FtqDepth];

  always_comb begin
    for (int e = 0; e < FtqDepth; e++) begin
      ftq_slot_t alloc_rank;

      // Allocation rank of this slot counted from the tail. The slots past
      // the tail are free, so they are written whenever there is room for a
      // whole group, because the allocation valid bits wait for the
      // overrides. A slot written without an allocation is never read as live.
      alloc_rank    = ftq_slot_t'(e) - alloc_ftq_i;
      alloc_we[e]   = 1'b0;
      alloc_data[e] = alloc_i[0];
      for (int k = 0; k < PredWindows; k++) begin
        if (alloc_write_i && (alloc_rank == ftq_slot_t'(k))) begin
          alloc_we[e]   = 1'b1;
          alloc_data[e] = alloc_i[k];
        end
      end

      // Valid updates name distinct entries, so the data is selected by the
      // slot alone and the take, which waits for the cuts, enters only the
      // write enable
      update_final[e] = 1'b0;
      update_data[e]  = '0;
      for (int k = 0; k < UpdatePorts; k++) begin
        update_hit[e][k]   = update_valid_i[k] && (update_i[k].ftq.idx == ftq_slot_t'(e));
        update_match[e][k] = update_hit[e][k] && update_take_i[k];
        update_final[e]    = update_final[e] || (update_match[e][k] && (k != 0));
        update_data[e]     = update_data[e] | ({$bits(bp_update_t){update_hit[e][k]}}
                                               & update_i[k]);
      end
      update_we[e] = |update_match[e];

      cut_we[e] = cut_valid_i && (cut_i.ftq.idx == ftq_slot_t'(e));

      branch_set[e] = '0;
      for (int k = 0; k < DecodeWidth; k++) begin
        if (branch_valid_i[k] && (branch_i[k].ftq.idx == ftq_slot_t'(e))) begin
          branch_set[e][branch_i[k].end_parcel] = 1'b1;
        end
      end

      seq_we[e]     = seq_valid_i && (seq_ftq_i == ftq_slot_t'(e));
      untrain_we[e] = untrain_valid_i && (untrain_ftq_i == ftq_slot_t'(e));
    end
  end

  // --------------------------------------------------------------------------
  // Data fields
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < FtqDepth; e++) begin
      if (alloc_we[e]) begin
        window_q[e] <= alloc_data[e].pc[VaWidth-1:WindowLsb];
        start_q[e]  <= alloc_data[e].pc[WindowLsb-1:1];
      end

      // An allocation never meets a cut or correction in its slot, so its
      // late data takes the last select.
      if (alloc_we[e]) begin
        pred_q[e] <= '{
          end_parcel: alloc_data[e].end_parcel,
          taken:      alloc_data[e].taken,
          cf:         alloc_data[e].cf,
          target:     alloc_data[e].target
        };
      end else if (cut_we[e]) begin
        pred_q[e] <= cut_i.pred;
      end else if (update_we[e]) begin
        pred_q[e] <= '{
          end_parcel: update_data[e].window.end_parcel,
          taken:      update_data[e].window.taken,
          cf:         update_data[e].window.cf,
          target:     update_data[e].window.target
        };
      end

      if (update_we[e]) begin
        ckpt_q[e] <= update_data[e].ckpt;
        meta_q[e] <= update_data[e].meta;
      end

      if (seq_we[e]) begin
        vstate_q[e]   <= seq_vstate_i;
        sp_delta_q[e] <= seq_sp_delta_i;
      end

      if (alloc_we[e]) begin
        branch_q[e] <= '0;
      end else begin
        branch_q[e] <= branch_q[e] | branch_set[e];
      end

      if (alloc_we[e]) begin
        mispredict_q[e] <= 1'b0;
      end else if (cut_we[e] && cut_i.mispredict) begin
        mispredict_q[e] <= 1'b1;
        mis_parcel_q[e] <= cut_i.pred.end_parcel;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control bits
  // --------------------------------------------------------------------------

  ftq_mask_t final_d;
  ftq_mask_t train_d;

  always_comb begin
    for (int e = 0; e < FtqDepth; e++) begin
      final_d[e] = final_q[e];
      train_d[e] = train_q[e];

      if (update_we[e]) begin
        final_d[e] = final_d[e] || update_final[e];
        train_d[e] = train_d[e] || update_data[e].window.taken
                     || (update_data[e].window.cf != CF_NONE);
      end

      if (cut_we[e]) begin
        final_d[e] = 1'b1;
        train_d[e] = 1'b1;
      end

      if (branch_set[e] != '0) begin
        train_d[e] = 1'b1;
      end

      if (untrain_we[e]) begin
        train_d[e] = 1'b0;
      end

      if (alloc_we[e]) begin
        final_d[e] = 1'b0;
        train_d[e] = alloc_data[e].taken || (alloc_data[e].cf != CF_NONE);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
      train_q <= '0;
    end else begin
      final_q <= final_d;
      train_q <= train_d;
    end
  end

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  for (genvar port = 0; port < InfoPorts; port++) begin : g_info
    ftq_slot_t slot;

    assign slot = info_ptr_i[port].idx;

    assign info_o[port] = '{
      window:     window_q[slot],
      start:      offset_t'({1'b0, start_q[slot]}),
      end_parcel: pred_q[slot].end_parcel,
      final_end:  final_q[slot] && ftq_in_range(info_ptr_i[port], head_i, tail_i),
      taken:      pred_q[slot].taken,
      cf:         pred_q[slot].cf,
      target:     pred_q[slot].target
    };
  end

  assign train_o = train_q;

  always_comb begin
    ftq_slot_t slot;

    slot = train_ftq_i;
    train_record_o = '{
      pc:                {window_q[slot], start_q[slot], 1'b0},
      end_parcel:        pred_q[slot].end_parcel,
      taken:             pred_q[slot].taken,
      cf:                pred_q[slot].cf,
      target:            pred_q[slot].target,
      branch_mask:       branch_q[slot],
      mispredict:        mispredict_q[slot],
      mispredict_parcel: mis_parcel_q[slot],
      ghist:             ckpt_q[slot].ghist,
      meta:              meta_q[slot]
    };
  end

  assign ckpt_o             = ckpt_q[ckpt_ftq_i];
  assign branch_window_o    = window_q[branch_ftq_i];
  assign refetch_vstate_o   = vstate_q[refetch_ftq_i];
  assign refetch_sp_delta_o = sp_delta_q[refetch_ftq_i];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Each slot takes at most one allocation, correction or cut per cycle
  for (genvar e = 0; e < FtqDepth; e++) begin : g_check
    `FLU_ASSERT(OneWriterPerSlot_A,
                $onehot0({alloc_we[e], update_we[e], cut_we[e]}))
    `FLU_ASSERT(OneCorrectionPerSlot_A, $onehot0(update_hit[e]))
    `FLU_ASSERT(AllocSlotFree_A, alloc_we[e] |-> ((branch_set[e] == '0) && !untrain_we[e]))
  end

endmodule
