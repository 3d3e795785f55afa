// ============================================================================
// flu_uop_queue_table.sv
// Loop-buffer locked entries in eight banks
// ============================================================================

module flu_uop_queue_table
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
#(
    localparam int unsigned Closes = RenameWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Record and compare, consecutive entries from the base
    // --------------------------------------------------------------------------
    input  logic                         write_i,
    input  logic       [LoopEntryWidth:0] base_i,
    input  logic       [      Closes-1:0] entry_valid_i,
    input  logic       [LoopEntryWidth:0] entry_idx_i  [Closes],
    input  lb_locked_t                    entry_i      [Closes],
    output logic       [      Closes-1:0] entry_match_o,

    // --------------------------------------------------------------------------
    // Reads
    // --------------------------------------------------------------------------
    input  logic       [LoopEntryWidth-1:0] read_base_i,
    output lb_locked_t                      row_o        [TableBanks],
    output lb_locked_t                      head_o       [ TableHead],
    output logic       [   LoopEntries-1:0] after_empty_o,
    input  logic       [LoopEntryWidth-1:0] pick_idx_i,
    output lb_locked_t                      pick_o
);

  `include "flu_assert.svh"

  localparam int unsigned BankLog = $clog2(TableBanks);
  localparam int unsigned Rows = LoopEntries / TableBanks;
  localparam int unsigned RowWidth = $clog2(Rows);

  typedef logic [BankLog-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;

  // Entry e is row e / 8 of bank e mod 8, so that eight consecutive entries
  // lie in eight different banks
  lb_locked_t table_q[TableBanks][Rows];

  // Row of each bank among the eight entries from a base
  function automatic row_t base_row(logic [LoopEntryWidth-1:0] base, bank_t bank);
    return row_t'(base[LoopEntryWidth-1:BankLog]) + row_t'(bank < base[BankLog-1:0]);
  endfunction

  // --------------------------------------------------------------------------
  // Bank inputs
  // --------------------------------------------------------------------------

  // The entries of one group lie in consecutive places from the base, so
  // each bank takes at most one of them
  logic       [      Closes-1:0] bank_sel  [TableBanks];
  lb_locked_t                    bank_entry[TableBanks];
  logic       [TableBanks-1:0]   bank_we;
  row_t                          write_row [TableBanks];
  row_t                          read_row  [TableBanks];
  logic       [TableBanks-1:0]   bank_match;

  always_comb begin
    for (int bank = 0; bank < TableBanks; bank++) begin
      bank_entry[bank] = '0;
      for (int index = 0; index < Closes; index++) begin
        bank_sel[bank][index] = entry_valid_i[index] &&
                                (bank_t'(entry_idx_i[index]) == bank_t'(bank));
        bank_entry[bank] |= {$bits(lb_locked_t) {bank_sel[bank][index]}} & entry_i[index];
      end
      bank_we[bank]   = |bank_sel[bank];
      write_row[bank] = base_row(base_i[LoopEntryWidth-1:0], bank_t'(bank));
      read_row[bank]  = base_row(read_base_i, bank_t'(bank));
      row_o[bank]     = table_q[bank][read_row[bank]];
    end
  end

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------

  // In compare the rows are read from the same base as the entries, so each
  // bank compares its own entry
  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_match
    assign bank_match[bank] = row_o[bank] == bank_entry[bank];
  end

  for (genvar index = 0; index < Closes; index++) begin : g_entry_match
    assign entry_match_o[index] = bank_match[bank_t'(entry_idx_i[index])];
  end

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------

  // Payload is qualified by the locked count
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      for (int bank = 0; bank < TableBanks; bank++) begin
        for (int row = 0; row < Rows; row++) begin
          if (bank_we[bank] && (write_row[bank] == row_t'(row))) begin
            table_q[bank][row] <= bank_entry[bank];
          end
        end
      end
    end
  end

  for (genvar index = 0; index < TableHead; index++) begin : g_head
    assign head_o[index] = table_q[index][0];
  end

  for (genvar index = 0; index < LoopEntries; index++) begin : g_after_empty
    assign after_empty_o[index] = table_q[index%TableBanks][index/TableBanks].after_empty;
  end

  assign pick_o = table_q[bank_t'(pick_idx_i)][pick_idx_i[LoopEntryWidth-1:BankLog]];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar index = 0; index < Closes; index++) begin : g_check
    `FLU_ASSERT(EntryInWindow_A,
                entry_valid_i[index] |-> (entry_idx_i[index] < (LoopEntryWidth + 1)'(LoopEntries)) &&
                                         (entry_idx_i[index] - base_i < (LoopEntryWidth + 1)'(Closes)))
  end

  for (genvar bank = 0; bank < TableBanks; bank++) begin : g_bank_check
    `FLU_ASSERT(OneEntryPerBank_A, $onehot0(bank_sel[bank]))
  end

endmodule
