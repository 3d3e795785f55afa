// ============================================================================
// flu_tage.sv
// Bimodal base and six tagged direction tables
// ============================================================================

module flu_tage
  import flu_pkg::*;
  import flu_bpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Prediction read in BP0, directions in BP1
    input  logic                       read_i,
    input  window_addr_t               read_window_i[PredWindows],
    input  ghist_t                     read_ghist_i,
    output logic         [Parcels-1:0] bim_taken_o  [PredWindows],
    output logic         [Parcels-1:0] tage_taken_o [PredWindows],
    output logic         [Parcels-1:0] tage_hit_o   [PredWindows],
    output logic         [Parcels-1:0] bim_strong_o [PredWindows],
    output logic         [Parcels-1:0] tage_strong_o[PredWindows],

    // Update engine read and merged-row write
    input logic      upd_read_i,
    input logic      upd_write_i,
    input bp_train_t upd_train_i,

    // Clear after reset
    input logic                  sweep_i,
    input logic [SweepWidth-1:0] sweep_row_i
);

  `include "flu_assert.svh"

  typedef logic [TageTagWidth-1:0] tag_t;
  typedef logic [TageRowWidth-1:0] row_addr_t;

  // --------------------------------------------------------------------------
  // Indices and tags
  // --------------------------------------------------------------------------

  // Every window before window w ended not taken, so its history is the
  // group history with w zeros shifted in.
  ghist_t                       window_ghist[PredWindows];
  row_addr_t                    read_index  [PredWindows] [TageTables];
  tag_t                         read_tag    [PredWindows] [TageTables];
  window_addr_t                 upd_window;
  logic         [BankWidth-1:0] upd_bank;
  logic         [BankWidth-1:0] read_base;
  row_addr_t                    upd_index   [ TageTables];
  tag_t                         upd_tag     [ TageTables];

  assign upd_window = upd_train_i.pc[VaWidth-1:WindowLsb];
  assign upd_bank   = window_bank(upd_window);
  assign read_base  = window_bank(read_window_i[0]);

  for (genvar window = 0; window < PredWindows; window++) begin : g_read_hash
    assign window_ghist[window] = read_ghist_i << window;
    for (genvar table_id = 0; table_id < TageTables; table_id++) begin : g_table
      assign read_index[window][table_id] = tage_index(
          table_id, read_window_i[window], window_ghist[window]
      );
      assign read_tag[window][table_id] = tage_tag(
          table_id, read_window_i[window], window_ghist[window]
      );
    end
  end

  for (genvar table_id = 0; table_id < TageTables; table_id++) begin : g_upd_hash
    assign upd_index[table_id] = tage_index(table_id, upd_window, upd_train_i.ghist);
    assign upd_tag[table_id]   = tage_tag(table_id, upd_window, upd_train_i.ghist);
  end

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  tage_row_t tage_rdata  [BtbBanks][TageTables];
  bim_row_t  bim_rdata   [BtbBanks];
  tage_row_t tage_merged_q [TageTables];
  bim_row_t  bim_merged_q;

  for (genvar bank = 0; bank < BtbBanks; bank++) begin : g_bank
    logic [  BankWidth-1:0] slot;
    logic [WinIdxWidth-1:0] window;
    logic                   read_hit;
    logic                   upd_hit;
    logic                   req;
    logic                   we;

    assign slot     = BankWidth'(bank) - read_base;
    assign window   = (slot < BankWidth'(PredWindows)) ? WinIdxWidth'(slot) : '0;
    assign read_hit = read_i && (slot < BankWidth'(PredWindows));
    assign upd_hit  = (upd_read_i || upd_write_i) && (upd_bank == BankWidth'(bank));
    assign req      = read_hit || upd_hit || sweep_i;
    assign we       = sweep_i || (upd_write_i && (upd_bank == BankWidth'(bank)));

    for (genvar table_id = 0; table_id < TageTables; table_id++) begin : g_table
      row_addr_t addr;

      always_comb begin
        if (sweep_i) begin
          addr = sweep_row_i[TageRowWidth-1:0];
        end else if (upd_hit) begin
          addr = upd_index[table_id];
        end else begin
          addr = read_index[0][table_id];
          for (int unsigned other = 1; other < PredWindows; other++) begin
            if (window == WinIdxWidth'(other)) addr = read_index[other][table_id];
          end
        end
      end

      flu_ram_sp #(
          .Depth(TageRows),
          .Width($bits(tage_row_t))
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (req),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(sweep_i ? '0 : tage_merged_q[table_id]),
          .rdata_o(tage_rdata[bank][table_id])
      );
    end

    row_addr_t bim_addr;

    always_comb begin
      if (sweep_i) begin
        bim_addr = sweep_row_i[TageRowWidth-1:0];
      end else if (upd_hit) begin
        bim_addr = bim_index(upd_window);
      end else begin
        bim_addr = bim_index(read_window_i[0]);
        for (int unsigned other = 1; other < PredWindows; other++) begin
          if (window == WinIdxWidth'(other)) bim_addr = bim_index(read_window_i[other]);
        end
      end
    end

    // Counters clear to weakly not taken
    flu_ram_sp #(
        .Depth(TageRows),
        .Width($bits(bim_row_t))
    ) u_bim_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (bim_addr),
        .wdata_i(sweep_i ? {BimCounters{2'b01}} : bim_merged_q),
        .rdata_o(bim_rdata[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Lookup in BP1
  // --------------------------------------------------------------------------

  // The bank of each window is registered one-hot and on its own, so that
  // the read data is selected by an AND-OR from a register of its own
  logic [BtbBanks-1:0] bank_q    [PredWindows];
  tag_t                tag_q     [PredWindows] [TageTables];
  logic                bim_high_q[PredWindows];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned window = 0; window < PredWindows; window++) begin
        bank_q[window]     <= '0;
        bim_high_q[window] <= 1'b0;
        for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
          tag_q[window][table_id] <= '0;
        end
      end
    end else if (read_i) begin
      for (int unsigned window = 0; window < PredWindows; window++) begin
        bank_q[window]     <= BtbBanks'(1) << (read_base + BankWidth'(window));
        bim_high_q[window] <= read_window_i[window][BankWidth+TageRowWidth];
        for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
          tag_q[window][table_id] <= read_tag[window][table_id];
        end
      end
    end
  end

  for (genvar window = 0; window < PredWindows; window++) begin : g_lookup
    bim_row_t  bim_row;
    tage_row_t tage_row[TageTables];

    always_comb begin
      bim_row = '0;
      for (int bank = 0; bank < BtbBanks; bank++) begin
        bim_row |= {$bits(bim_row_t) {bank_q[window][bank]}} & bim_rdata[bank];
      end
      for (int table_id = 0; table_id < TageTables; table_id++) begin
        tage_row[table_id] = '0;
        for (int bank = 0; bank < BtbBanks; bank++) begin
          tage_row[table_id] |= {$bits(tage_row_t) {bank_q[window][bank]}} &
              tage_rdata[bank][table_id];
        end
      end
    end

    for (genvar parcel = 0; parcel < Parcels; parcel++) begin : g_parcel
      always_comb begin
        logic [             1:0] counter;
        logic [TageCtrWidth-1:0] ctr;
        logic                    hit;

        counter = bim_row[{bim_high_q[window], ParcelWidth'(parcel)}];
        ctr     = {counter[1], {(TageCtrWidth - 1) {counter[0]}}};
        hit     = 1'b0;
        for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
          if (tage_row[table_id][parcel%TageSlots].valid
              && (tage_row[table_id][parcel%TageSlots].tag
                  == tage_slot_tag(
                  tag_q[window][table_id], parcel_t'(parcel)
              ))) begin
            ctr = tage_row[table_id][parcel%TageSlots].ctr;
            hit = 1'b1;
          end
        end
        bim_taken_o[window][parcel]   = counter[1];
        bim_strong_o[window][parcel]  = (counter == 2'b00) || (counter == 2'b11);
        tage_taken_o[window][parcel]  = ctr[TageCtrWidth-1];
        tage_strong_o[window][parcel] = (ctr == '0) || (ctr == '1);
        tage_hit_o[window][parcel]    = hit;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Update merge
  // --------------------------------------------------------------------------

  logic            calc_q;
  tage_row_t       tage_merged_d[TageTables];
  bim_row_t        bim_merged_d;
  bp_meta_fields_t upd_meta;

  assign upd_meta = bp_meta_fields_t'(upd_train_i.meta);

  // Record facts of the merge, registered in the read cycle. The head of
  // the update buffer stays in place until the write, so these equal the
  // facts of the merge cycle, and the merge starts at flops instead of the
  // buffer read and the tag hash.
  window_addr_t                 calc_window_q;
  logic         [BankWidth-1:0] calc_bank_q;
  tag_t                         calc_tag_q         [TageTables];
  logic         [  Parcels-1:0] calc_conditional_q;
  logic         [  Parcels-1:0] calc_outcome_q;
  logic                         calc_tage_on_q;

  always_ff @(posedge clk_i) begin
    if (upd_read_i) begin
      calc_window_q      <= upd_window;
      calc_bank_q        <= upd_bank;
      calc_tag_q         <= upd_tag;
      calc_conditional_q <= conditional_mask(upd_train_i);
      calc_outcome_q     <= Parcels'(upd_train_i.taken) << upd_train_i.end_parcel;
      calc_tage_on_q     <= upd_meta.tage_on;
    end
  end

  always_comb begin
    tage_row_t                     old_rows    [TageTables];
    bim_row_t                      old_bim;
    logic        [    Parcels-1:0] conditional;
    logic        [    Parcels-1:0] outcome;
    logic        [    Parcels-1:0] no_provider;
    logic        [BimColWidth-1:0] column;
    logic                          slot_valid;
    parcel_t                       slot_parcel;
    logic        [TageIdWidth-1:0] provider;
    logic                          pred;
    logic                          alt;
    logic                          allocated;
    tage_entry_t                   entry;
    tag_t                          slot_tag;

    allocated = 1'b0;
    slot_tag  = '0;
    old_bim   = bim_rdata[calc_bank_q];
    for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
      old_rows[table_id] = tage_rdata[calc_bank_q][table_id];
    end
    tage_merged_d = old_rows;
    bim_merged_d = old_bim;

    // Conditional branches of the entry and their outcomes
    conditional = calc_conditional_q;
    outcome = calc_outcome_q;

    // Which parcels have a tagged provider
    for (int unsigned parcel = 0; parcel < Parcels; parcel++) begin
      no_provider[parcel] = 1'b1;
      for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
        entry = old_rows[table_id][parcel%TageSlots];
        if (entry.valid && (entry.tag == tage_slot_tag(
                calc_tag_q[table_id], parcel_t'(parcel)
            ))) begin
          no_provider[parcel] = 1'b0;
        end
      end
    end

    // Bimodal counters of branches without a provider
    for (int unsigned parcel = 0; parcel < Parcels; parcel++) begin
      column = bim_column(calc_window_q, parcel_t'(parcel));
      if (conditional[parcel] && (no_provider[parcel] || !calc_tage_on_q)) begin
        if (outcome[parcel] && (old_bim[column] != 2'b11)) begin
          bim_merged_d[column] = old_bim[column] + 2'b01;
        end else if (!outcome[parcel] && (old_bim[column] != 2'b00)) begin
          bim_merged_d[column] = old_bim[column] - 2'b01;
        end
      end
    end

    // Tagged tables, last branch of each slot
    for (int unsigned slot = 0; slot < TageSlots; slot++) begin
      slot_valid  = 1'b0;
      slot_parcel = '0;
      for (int unsigned parcel = slot; parcel < Parcels; parcel += TageSlots) begin
        if (conditional[parcel]) begin
          slot_valid  = 1'b1;
          slot_parcel = parcel_t'(parcel);
        end
      end

      provider = '0;
      pred     = old_bim[bim_column(calc_window_q, slot_parcel)][1];
      alt      = pred;
      for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
        entry = old_rows[table_id][slot];
        if (entry.valid && (entry.tag == tage_slot_tag(calc_tag_q[table_id], slot_parcel))) begin
          alt      = pred;
          pred     = entry.ctr[TageCtrWidth-1];
          provider = TageIdWidth'(table_id + 1);
        end
      end

      if (slot_valid && calc_tage_on_q) begin
        // Provider counter and useful bits
        if (provider != '0) begin
          for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
            if (provider == TageIdWidth'(table_id + 1)) entry = old_rows[table_id][slot];
          end
          if (outcome[slot_parcel] && (entry.ctr != '1)) begin
            entry.ctr = entry.ctr + 1'b1;
          end else if (!outcome[slot_parcel] && (entry.ctr != '0)) begin
            entry.ctr = entry.ctr - 1'b1;
          end
          if (pred != alt) begin
            if ((pred == outcome[slot_parcel]) && (entry.useful != '1)) begin
              entry.useful = entry.useful + 1'b1;
            end else if ((pred != outcome[slot_parcel]) && (entry.useful != '0)) begin
              entry.useful = entry.useful - 1'b1;
            end
          end
          for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
            if (provider == TageIdWidth'(table_id + 1)) tage_merged_d[table_id][slot] = entry;
          end
        end

        // Allocation above the provider on a wrong prediction
        if (pred != outcome[slot_parcel]) begin
          allocated = 1'b0;
          for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
            if ((table_id >= provider) && !allocated
                && (old_rows[table_id][slot].useful == '0)) begin
              allocated = 1'b1;
              slot_tag = tage_slot_tag(calc_tag_q[table_id], slot_parcel);
              tage_merged_d[table_id][slot] = '{
                  valid: 1'b1,
                  tag: slot_tag,
                  ctr: outcome[slot_parcel] ? 3'd4 : 3'd3,
                  useful: '0
              };
            end
          end
          if (!allocated) begin
            for (int unsigned table_id = 0; table_id < TageTables; table_id++) begin
              if ((table_id >= provider) && (old_rows[table_id][slot].useful != '0)) begin
                tage_merged_d[table_id][slot].useful = old_rows[table_id][slot].useful - 1'b1;
              end
            end
          end
        end
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{upd_train_i.target, upd_train_i.mispredict,
                           upd_train_i.mispredict_parcel, upd_meta, sweep_row_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_q <= 1'b0;
    end else begin
      calc_q <= upd_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc_q) begin
      tage_merged_q <= tage_merged_d;
      bim_merged_q  <= bim_merged_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(UpdateOneOp_A, !(upd_read_i && upd_write_i))
  `FLU_ASSERT(
      CalcRecordHeld_A,
      calc_q |-> ((calc_window_q == upd_window) && (calc_outcome_q == (Parcels'(upd_train_i.taken) << upd_train_i.end_parcel))))
  `FLU_ASSERT(
      UpdateBankFree_A,
      (read_i && (upd_read_i || upd_write_i)) |-> ((upd_bank - read_base) >= BankWidth'(PredWindows)))
  `FLU_ASSERT(SweepAlone_A, sweep_i |-> !(read_i || upd_read_i || upd_write_i))
  `FLU_ASSERT(MergeKnown_A, calc_q |-> !$isunknown(bim_merged_d))

endmodule
