// ============================================================================
// flu_uop_queue_pkg.sv
// Loop-buffer types shared with the FTQ
// ============================================================================

package flu_uop_queue_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned LoopEntries = 16;
  localparam int unsigned LoopEntryWidth = $clog2(LoopEntries);
  localparam int unsigned LoopStream = 3;
  localparam int unsigned LoopUopWidth = $clog2(LoopMaxUops);
  localparam int unsigned LoopLenWidth = LoopUopWidth + 1;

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
    vstate_t    vstate;
    sp_delta_t  sp_delta;
  } lb_locked_t;

endpackage
