// ============================================================================
// flu_ind_pred.sv
// Indirect jump target table indexed with history
// ============================================================================

module flu_ind_pred
  import flu_pkg::*;
  import flu_bpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup in BP1, target in BP2
    input  logic         read_i,
    input  window_addr_t read_window_i,
    input  parcel_t      read_parcel_i,
    input  ghist_t       read_ghist_i,
    output logic         hit_o,
    output vaddr_t       target_o,

    // Training write, only in a cycle without lookup
    input logic      write_i,
    input bp_train_t write_train_i,

    // Clear after reset
    input logic                  sweep_i,
    input logic [SweepWidth-1:0] sweep_row_i
);

  `include "flu_assert.svh"

  logic         [IndRowWidth-1:0] addr;
  ind_entry_t                     wdata;
  ind_entry_t                     rdata;
  window_addr_t                   write_window;
  logic         [IndTagWidth-1:0] tag_q;

  assign write_window = write_train_i.pc[VaWidth-1:WindowLsb];

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------

  always_comb begin
    if (sweep_i) begin
      addr  = sweep_row_i[IndRowWidth-1:0];
      wdata = '0;
    end else if (write_i) begin
      addr = ind_index(write_window, write_train_i.end_parcel, write_train_i.ghist);
      wdata = '{
          valid: 1'b1,
          tag: ind_tag(write_window, write_train_i.end_parcel, write_train_i.ghist),
          target: write_train_i.target[VaWidth-1:1]
      };
    end else begin
      addr  = ind_index(read_window_i, read_parcel_i, read_ghist_i);
      wdata = '0;
    end
  end

  flu_ram_sp #(
      .Depth(IndRows),
      .Width($bits(ind_entry_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (read_i || write_i || sweep_i),
      .we_i   (write_i || sweep_i),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // --------------------------------------------------------------------------
  // Tag compare
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (read_i) begin
      tag_q <= ind_tag(read_window_i, read_parcel_i, read_ghist_i);
    end
  end

  assign hit_o    = rdata.valid && (rdata.tag == tag_q);
  assign target_o = target_to_vaddr(rdata.target);

  logic unused_fields;
  assign unused_fields = ^{write_train_i.taken, write_train_i.cf, write_train_i.branch_mask,
                           write_train_i.mispredict, write_train_i.mispredict_parcel,
                           write_train_i.meta, write_train_i.target[0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(ReadWriteExclusive_A, !(read_i && (write_i || sweep_i)))
  `FLU_ASSERT(WriteKnown_A, write_i |-> !$isunknown(write_train_i.target))

endmodule
