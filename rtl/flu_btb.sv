// ============================================================================
// flu_btb.sv
// Main BTB, four banks of 256 sets by 4 ways
// ============================================================================

module flu_btb
  import flu_pkg::*;
  import flu_bpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Prediction read in BP0, sets in BP1
    input  logic                       read_i,
    input  window_addr_t               read_window_i[PredWindows],
    output btb_set_t                   set_o        [PredWindows],
    output logic         [BtbWays-1:0] hit_o        [PredWindows],

    // Update engine read and merged-set write
    input logic      upd_read_i,
    input logic      upd_write_i,
    input bp_train_t upd_train_i,

    // Clear after reset
    input logic                  sweep_i,
    input logic [SweepWidth-1:0] sweep_row_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Bank requests
  // --------------------------------------------------------------------------

  window_addr_t                   upd_window;
  logic         [  BankWidth-1:0] upd_bank;
  logic         [  BankWidth-1:0] read_base;

  logic                           bank_req   [BtbBanks];
  logic                           bank_we    [BtbBanks];
  logic         [BtbSetWidth-1:0] bank_addr  [BtbBanks];
  btb_set_t                       bank_wdata [BtbBanks];
  btb_set_t                       bank_rdata [BtbBanks];
  btb_set_t                       merged_q;

  assign upd_window = upd_train_i.pc[VaWidth-1:WindowLsb];
  assign upd_bank   = window_bank(upd_window);
  assign read_base  = window_bank(read_window_i[0]);

  for (genvar bank = 0; bank < BtbBanks; bank++) begin : g_bank
    logic [BankWidth-1:0] slot;
    window_addr_t         read_window;
    logic                 read_hit;
    logic                   upd_hit;

    assign slot     = BankWidth'(bank) - read_base;
    assign read_hit = read_i && (slot < BankWidth'(PredWindows));
    assign upd_hit  = (upd_read_i || upd_write_i) && (upd_bank == BankWidth'(bank));

    // Window of this bank, by a select that cannot read past the array
    always_comb begin
      read_window = read_window_i[0];
      for (int unsigned index = 1; index < PredWindows; index++) begin
        if (slot == BankWidth'(index)) begin
          read_window = read_window_i[index];
        end
      end
    end

    always_comb begin
      bank_req[bank]   = read_hit || upd_hit || sweep_i;
      bank_we[bank]    = sweep_i || (upd_write_i && (upd_bank == BankWidth'(bank)));
      bank_wdata[bank] = sweep_i ? '0 : merged_q;
      if (sweep_i) begin
        bank_addr[bank] = sweep_row_i[BtbSetWidth-1:0];
      end else if (upd_hit) begin
        bank_addr[bank] = btb_index(upd_window);
      end else begin
        bank_addr[bank] = btb_index(read_window);
      end
    end

    flu_ram_sp #(
        .Depth(BtbSets),
        .Width($bits(btb_set_t))
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Tag compare in BP1
  // --------------------------------------------------------------------------

  // The bank of each window is registered one-hot and on its own, so that
  // the read data is selected by an AND-OR from a register of its own
  logic [   BtbBanks-1:0] bank_q[PredWindows];
  logic [BtbTagWidth-1:0] tag_q [PredWindows];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned window = 0; window < PredWindows; window++) begin
        bank_q[window] <= '0;
        tag_q[window]  <= '0;
      end
    end else if (read_i) begin
      for (int unsigned window = 0; window < PredWindows; window++) begin
        bank_q[window] <= BtbBanks'(1) << (read_base + BankWidth'(window));
        tag_q[window]  <= btb_tag(read_window_i[window]);
      end
    end
  end

  for (genvar window = 0; window < PredWindows; window++) begin : g_window
    always_comb begin
      set_o[window] = '0;
      for (int bank = 0; bank < BtbBanks; bank++) begin
        set_o[window] |= {$bits(btb_set_t) {bank_q[window][bank]}} & bank_rdata[bank];
      end
    end

    for (genvar way = 0; way < BtbWays; way++) begin : g_way
      assign hit_o[window][way] = set_o[window][way].valid
          && (set_o[window][way].tag == tag_q[window]);
    end
  end

  // --------------------------------------------------------------------------
  // Update merge
  // --------------------------------------------------------------------------

  logic                       calc_q;
  logic     [BtbWayWidth-1:0] victim_q;
  logic     [BtbWayWidth-1:0] victim_d;
  btb_set_t                   merged_d;

  always_comb begin
    btb_set_t                   old_set;
    logic     [BtbTagWidth-1:0] tag;
    parcel_t                    start;
    parcel_t                    last;
    logic     [    Parcels-1:0] cf_seen;
    logic     [    Parcels-1:0] in_range;
    logic                       record;
    logic                       end_found;
    logic                       free_found;
    logic     [BtbWayWidth-1:0] end_way;
    logic     [BtbWayWidth-1:0] free_way;

    old_set       = bank_rdata[upd_bank];
    tag           = btb_tag(upd_window);
    start         = upd_train_i.pc[WindowLsb-1:1];
    last          = upd_train_i.end_parcel;
    record        = upd_train_i.taken && (upd_train_i.cf != CF_NONE);
    cf_seen       = upd_train_i.branch_mask;
    cf_seen[last] = cf_seen[last] | record;
    in_range      = parcel_range(start, last);
    merged_d      = old_set;
    victim_d      = victim_q;

    // Ways naming a parcel where decode found no control transfer
    for (int unsigned way = 0; way < BtbWays; way++) begin
      if (old_set[way].valid && (old_set[way].tag == tag) && in_range[old_set[way].parcel]
          && !cf_seen[old_set[way].parcel]) begin
        merged_d[way].valid = 1'b0;
      end
    end

    end_found  = 1'b0;
    end_way    = '0;
    free_found = 1'b0;
    free_way   = '0;
    for (int way = BtbWays - 1; way >= 0; way--) begin
      if (merged_d[way].valid && (merged_d[way].tag == tag) && (merged_d[way].parcel == last)) begin
        end_found = 1'b1;
        end_way   = BtbWayWidth'(way);
      end
      if (!merged_d[way].valid) begin
        free_found = 1'b1;
        free_way   = BtbWayWidth'(way);
      end
    end

    // Taken control transfer at the end
    if (record) begin
      if (!end_found) begin
        end_way = free_found ? free_way : victim_q;
        if (!free_found) begin
          victim_d = victim_q + 1'b1;
        end
      end
      merged_d[end_way] = '{
          valid: 1'b1,
          tag: tag,
          parcel: last,
          cf: upd_train_i.cf,
          target: upd_train_i.target[VaWidth-1:1]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_q   <= 1'b0;
      victim_q <= '0;
    end else begin
      calc_q <= upd_read_i;
      if (calc_q) begin
        victim_q <= victim_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (calc_q) begin
      merged_q <= merged_d;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{upd_train_i.mispredict, upd_train_i.mispredict_parcel,
                           upd_train_i.ghist, upd_train_i.meta, sweep_row_i};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(UpdateOneOp_A, !(upd_read_i && upd_write_i))
  `FLU_ASSERT(
      UpdateBankFree_A,
      (read_i && (upd_read_i || upd_write_i)) |-> ((upd_bank - read_base) >= BankWidth'(PredWindows)))
  `FLU_ASSERT(SweepAlone_A, sweep_i |-> !(read_i || upd_read_i || upd_write_i))
  `FLU_ASSERT(WindowsConsecutive_A, read_i |-> (read_window_i[1] == read_window_i[0] + 1'b1))
  `FLU_ASSERT(MergeKnown_A, calc_q |-> !$isunknown(merged_d))

endmodule
