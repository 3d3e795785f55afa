// ============================================================================
// flu_ftq_loop.sv
// FTQ side of the loop buffer
// ============================================================================

module flu_ftq_loop
  import flu_pkg::*;
  import flu_uop_queue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // --------------------------------------------------------------------------
    // Queue state
    // --------------------------------------------------------------------------
    input ftq_ptr_t head_i,
    input ftq_ptr_t tail_i,
    input logic     restart_i,

    // --------------------------------------------------------------------------
    // Loop buffer
    // --------------------------------------------------------------------------
    input  logic                       lb_lock_valid_i,
    input  ftq_ptr_t                   lb_lock_ftq_i,
    input  vstate_t                    lb_lock_vstate_i,
    input  sp_delta_t                  lb_lock_sp_delta_i,
    output logic      [LoopStream-1:0] lb_entry_valid_o,
    output lb_entry_t                  lb_entry_o      [LoopStream],
    input  logic      [           1:0] lb_entry_take_i,
    input  logic                       lb_exit_valid_i,
    input  lb_exit_t                   lb_exit_i,
    input  logic                       lb_active_i,

    // --------------------------------------------------------------------------
    // Entry reads
    // --------------------------------------------------------------------------
    output ftq_ptr_t  info_ptr_o[LoopStream],
    input  ftq_info_t info_i    [LoopStream],

    // --------------------------------------------------------------------------
    // Delivery paths
    // --------------------------------------------------------------------------
    input  logic      fetch_busy_i,
    output logic      hold_o,
    output logic      follow_o,
    output ftq_ptr_t  base_o,
    output logic      flushed_o,
    output logic      lock_o,
    output ftq_ptr_t  lock_ftq_o,
    output logic      exit_o,
    output ftq_ptr_t  exit_ftq_o,
    output logic      restore_o,
    output vstate_t   restore_vstate_o,
    output sp_delta_t restore_sp_delta_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Stream
  // --------------------------------------------------------------------------

  logic     active_q;
  ftq_ptr_t base_q;

  // Allocated means between the head and the tail, by distance from the head
  function automatic logic allocated(ftq_ptr_t ptr, ftq_ptr_t head, ftq_ptr_t tail);
    logic [FtqIdxWidth:0] distance;
    logic [FtqIdxWidth:0] used;
    distance = {ptr.wrap, ptr.idx} - {head.wrap, head.idx};
    used     = {tail.wrap, tail.idx} - {head.wrap, head.idx};
    return distance < used;
  endfunction

  for (genvar index = 0; index < LoopStream; index++) begin : g_stream
    ftq_ptr_t ptr;
    logic     present;

    assign ptr               = ftq_inc(base_q, (FtqIdxWidth + 1)'(index));
    assign info_ptr_o[index] = ptr;
    assign present           = active_q && allocated(ptr, head_i, tail_i);

    if (index == 0) begin : g_first
      assign lb_entry_valid_o[index] = present;
    end else begin : g_rest
      assign lb_entry_valid_o[index] = present && lb_entry_valid_o[index-1];
    end

    always_comb begin
      lb_entry_o[index].ftq        = ptr;
      lb_entry_o[index].window     = info_i[index].window;
      lb_entry_o[index].start      = info_i[index].start;
      lb_entry_o[index].end_parcel = info_i[index].end_parcel;
      lb_entry_o[index].taken      = info_i[index].taken;
      lb_entry_o[index].target     = info_i[index].target;
      lb_entry_o[index].final_end  = info_i[index].final_end;
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  // The lock flushes the paths at once and restores their state to the lock
  // point, because a dropped vsetvl can leave the sequencer waiting for a
  // return that never comes. A request taken from the fetch request register
  // in the cycle of that flush still reaches the paths, so they are flushed
  // again once the register is empty, and only then does fetch follow the
  // stream.
  logic      lock_q;
  logic      lock_done_q;
  logic      flushed_q;
  ftq_ptr_t  lock_ptr_q;
  vstate_t   lock_vstate_q;
  sp_delta_t lock_sp_delta_q;
  logic      exit_q;
  lb_exit_t  exit_record_q;
  logic      flush_now;

  assign flush_now = (lb_lock_valid_i || (active_q && !flushed_q)) && !fetch_busy_i &&
                     !lb_exit_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      lock_q      <= 1'b0;
      lock_done_q <= 1'b0;
      flushed_q   <= 1'b0;
      exit_q      <= 1'b0;
    end else begin
      lock_q      <= (lb_lock_valid_i || flush_now) && !restart_i;
      lock_done_q <= lock_q && !restart_i;
      exit_q      <= lb_exit_valid_i && !restart_i;
      // The queue drops a lock that meets a back-end flush, and then shows
      // no replay
      if (restart_i || lb_exit_valid_i || (active_q && !lb_active_i)) begin
        active_q  <= 1'b0;
        flushed_q <= 1'b0;
      end else if (lb_lock_valid_i) begin
        active_q  <= 1'b1;
        flushed_q <= flush_now;
      end else if (flush_now) begin
        flushed_q <= 1'b1;
      end
    end
  end

  // Payload is qualified by active_q, lock_q and exit_q
  always_ff @(posedge clk_i) begin
    if (lb_lock_valid_i) begin
      lock_ptr_q      <= lb_lock_ftq_i;
      lock_vstate_q   <= lb_lock_vstate_i;
      lock_sp_delta_q <= lb_lock_sp_delta_i;
      base_q          <= lb_lock_ftq_i;
    end else if (active_q) begin
      base_q <= ftq_inc(base_q, (FtqIdxWidth + 1)'(lb_entry_take_i));
    end
    if (lb_exit_valid_i) begin
      exit_record_q <= lb_exit_i;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  // The exit's resume reaches fetch a cycle after exit_o, and fetch must not
  // step on its own before it
  assign hold_o             = lb_lock_valid_i || active_q || lb_active_i || exit_q;
  assign follow_o           = active_q && flushed_q;
  assign base_o             = base_q;
  // The path's flush is registered once more after lock_o
  assign flushed_o          = !active_q || (flushed_q && !lock_q && !lock_done_q);
  assign lock_o             = lock_q;
  assign lock_ftq_o         = lock_ptr_q;
  assign exit_o             = exit_q;
  assign exit_ftq_o         = exit_record_q.ftq;

  // The tracker and the merge take the lock point with the path flush that
  // follows each lock_o, and the exit record with exit_o. The path choice
  // reads the vtype state with lock_o and exit_o.
  assign restore_o          = lock_done_q || exit_q;
  assign restore_vstate_o   = exit_q ? exit_record_q.vstate : lock_vstate_q;
  assign restore_sp_delta_o = exit_q ? exit_record_q.sp_delta : lock_sp_delta_q;

  // A replay never ends after a carry-out, so the paths restart at an entry
  // start
  logic unused_carry;
  assign unused_carry = exit_record_q.carry_out;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(TakeOnlyPresent_A,
              (lb_entry_take_i != '0) |-> lb_entry_valid_o[int'(lb_entry_take_i)-1])
  `FLU_ASSERT(LockWhenIdle_A, lb_lock_valid_i |-> !active_q)
  `FLU_ASSERT(ExitWhenActive_A, lb_exit_valid_i |-> active_q || restart_i)
  `FLU_ASSERT(ExitNotCarried_A, lb_exit_valid_i |-> !lb_exit_i.carry_out)
  `FLU_ASSERT(FollowIdle_A, follow_o |-> !fetch_busy_i)
  `FLU_ASSERT(LockNotWithExit_A, !((lock_q || lock_done_q) && exit_q))

endmodule
