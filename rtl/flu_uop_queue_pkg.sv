// ============================================================================
// flu_uop_queue_pkg.sv
// Loop-buffer types shared with the FTQ
// ============================================================================

package flu_uop_queue_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // Entries with uops. An entry without uops is kept as a flag of the
  // entry after it, so a body of LoopMaxUops uops fits whatever it spans.
  localparam int unsigned LoopEntries = LoopMaxUops;
  localparam int unsigned LoopEntryWidth = $clog2(LoopEntries);
  localparam int unsigned LoopStream = 3;

  // Locked entries in banks of consecutive entries, and the first entries,
  // which a stream that wraps reads directly
  localparam int unsigned TableBanks = 8;
  localparam int unsigned TableHead = LoopStream;
  localparam int unsigned LoopUopWidth = $clog2(LoopMaxUops);
  localparam int unsigned LoopLenWidth = LoopUopWidth + 1;

  // Fusion disable bits, one per fuse_kind_e value after FUSE_NONE
  localparam int unsigned LoopFusePairs = 7;
  typedef logic [LoopFusePairs-1:0] lb_fuse_off_t;

  // A fused pair whose fusion is off
  function automatic logic lb_fuse_off(fuse_kind_e kind, lb_fuse_off_t off);
    logic [LoopFusePairs:0] by_kind;
    by_kind = {off, 1'b0};
    return by_kind[kind];
  endfunction

  // Storage of eight banks, position p in bank p mod 8
  localparam int unsigned UqPtrWidth = $clog2(UqDepth);
  localparam int unsigned UqBankLog = $clog2(DeliverWidth);
  localparam int unsigned UqRowWidth = UqPtrWidth - UqBankLog;

  // Row of the given bank in a read of consecutive positions from base. The
  // row increment is a carry chain rather than an add, so that synthesis
  // does not share one adder behind the select of several rows.
  function automatic logic [UqRowWidth-1:0] bank_row(logic [UqPtrWidth-1:0] base,
                                                     logic [UqBankLog-1:0] bank);
    logic [UqRowWidth-1:0] row;
    logic                  carry;
    carry = bank < base[UqBankLog-1:0];
    for (int i = 0; i < UqRowWidth; i++) begin
      row[i] = base[UqBankLog+i] ^ carry;
      carry  = carry && base[UqBankLog+i];
    end
    return row;
  endfunction

  // --------------------------------------------------------------------------
  // FTQ entry stream
  // --------------------------------------------------------------------------

  // One new FTQ entry as the loop buffer compares it with a locked window
  typedef struct packed {
    ftq_ptr_t     ftq;
    window_addr_t window;
    offset_t      start;
    parcel_t      end_parcel;
    logic         taken;
    vaddr_t       target;
    logic         final_end;
  } lb_entry_t;

  // First entry not replayed and the delivery state after the last one
  typedef struct packed {
    ftq_ptr_t  ftq;
    logic      carry_out;
    vstate_t   vstate;
    sp_delta_t sp_delta;
  } lb_exit_t;

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------

  // Fields of a held uop rebuilt from its FTQ entry
  typedef struct packed {
    vaddr_t pc;
    logic   entry_end;
    logic   pred_taken;
    vaddr_t pred_target;
  } uq_rebuilt_t;

  // --------------------------------------------------------------------------
  // Locked entry
  // --------------------------------------------------------------------------

  typedef struct packed {
    window_addr_t window;
    offset_t      start;
    parcel_t      end_parcel;
    logic         taken;
    vaddr_t       target;
  } lb_window_t;

  typedef struct packed {
    lb_window_t window;
    logic       carry_out;
    logic       after_empty;
    vstate_t    vstate;
    sp_delta_t  sp_delta;
  } lb_locked_t;

  // The entry without uops before a locked entry holds only the first half
  // of the instruction that the locked entry carries in
  function automatic lb_window_t empty_window(window_addr_t next_window);
    lb_window_t implied;
    implied.window     = next_window - window_addr_t'(1);
    implied.start      = offset_t'(Parcels - 1);
    implied.end_parcel = parcel_t'(Parcels - 1);
    implied.taken      = 1'b0;
    implied.target     = vaddr_t'({next_window, {WindowLsb{1'b0}}});
    return implied;
  endfunction

endpackage
