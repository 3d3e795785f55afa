// ============================================================================
// flu_icache_order_props.sv
// I-cache window order against accepted requests
// ============================================================================

module flu_icache_order_props
  import flu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         fetch_req_valid_i,
    input logic         fetch_req_ready_o,
    input fetch_req_t   fetch_req_i,
    input logic         fetch_resp_valid_o,
    input logic         fetch_resp_ready_i,
    input fetch_resp_t  fetch_resp_o,
    input fetch_flush_t fetch_flush_i,
    input logic         fence_i_i
);

  `include "flu_formal.svh"

  localparam int unsigned ModelDepth = 6;
  localparam int unsigned CountWidth = $clog2(ModelDepth + 1);
  localparam int unsigned SlotWidth  = $clog2(ModelDepth);
  localparam int unsigned PtrWidth   = FtqIdxWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [PtrWidth-1:0]   distance_t;

  // Fields that identify a window among its neighbours
  typedef struct packed {
    ftq_ptr_t ftq;
    parcel_t  start;
    logic     redirect;
  } tag_t;

  // Distance from a to b along the FTQ, modulo twice its depth
  function automatic distance_t distance(ftq_ptr_t a, ftq_ptr_t b);
    return distance_t'({b.wrap, b.idx} - {a.wrap, a.idx});
  endfunction

  // a is older than b, for pointers less than FtqDepth apart
  function automatic logic is_older(ftq_ptr_t a, ftq_ptr_t b);
    distance_t d;
    d = distance(a, b);
    return (d != '0) && (d < distance_t'(FtqDepth));
  endfunction


  logic flush_all;
  logic flush_part;
  logic accept;
  logic resp_fire;
  logic resp_fault;
  tag_t req_tag;
  tag_t resp_tag;

  assign flush_all  = fetch_flush_i.valid && fetch_flush_i.all;
  assign flush_part = fetch_flush_i.valid && !fetch_flush_i.all;
  assign accept     = fetch_req_valid_i && fetch_req_ready_o;
  assign resp_fire  = fetch_resp_valid_o && fetch_resp_ready_i;
  assign resp_fault = fetch_resp_valid_o && (fetch_resp_o.fault != FF_NONE);
  assign req_tag    = '{
      ftq: fetch_req_i.ftq,
      start: fetch_req_i.pc[WindowLsb-1:1],
      redirect: fetch_req_i.redirect
  };
  assign resp_tag   = '{
      ftq: fetch_resp_o.ftq,
      start: fetch_resp_o.start,
      redirect: fetch_resp_o.redirect
  };

  // --------------------------------------------------------------------------
  // Requests owed a window
  // --------------------------------------------------------------------------

  // The model holds the requests owed a window, oldest first. A window
  // leaving pops the oldest. A fault window drops every younger request and
  // stops the stream, which later requests other than a redirect do not
  // enter, until a whole flush, a redirect or a partial flush that drops
  // the faulting entry. A whole flush drops every request accepted before
  // it, and a partial flush those whose entry is not older than its
  // pointer, including one accepted in the flush cycle.
  tag_t     owed_q      [ModelDepth];
  count_t   count_q;
  logic     stopped_q;
  ftq_ptr_t stop_ftq_q;

  tag_t     owed_d      [ModelDepth];
  count_t   count_d;
  logic     stopped_d;
  ftq_ptr_t stop_ftq_d;
  count_t   count_popped;
  count_t   count_flushed;
  logic     keep_new;
  logic     overflow;

  always_comb begin
    owed_d     = owed_q;
    count_d    = count_q;
    stopped_d  = stopped_q;
    stop_ftq_d = stop_ftq_q;
    overflow   = 1'b0;

    // Window out
    if (resp_fire && (count_d != '0)) begin
      for (int slot = 0; slot < ModelDepth - 1; slot++) begin
        owed_d[slot] = owed_d[slot+1];
      end
      count_d = count_d - 1'b1;
    end
    if (resp_fault) begin
      count_d    = resp_fire ? '0 : ((count_d != '0) ? count_t'(1) : '0);
      stopped_d  = 1'b1;
      stop_ftq_d = fetch_resp_o.ftq;
    end
    count_popped = count_d;

    // Flushes
    if (flush_all) begin
      count_d   = '0;
      stopped_d = 1'b0;
    end
    if (flush_part) begin
      count_flushed = '0;
      for (int slot = 0; slot < ModelDepth; slot++) begin
        if ((count_t'(slot) < count_d) && is_older(owed_d[slot].ftq, fetch_flush_i.from)) begin
          count_flushed = count_flushed + 1'b1;
        end
      end
      count_d = count_flushed;
      if (stopped_d && !is_older(stop_ftq_d, fetch_flush_i.from)) begin
        stopped_d = 1'b0;
      end
    end else begin
      count_flushed = count_d;
    end

    // Request in
    keep_new = accept && !(flush_part && !is_older(fetch_req_i.ftq, fetch_flush_i.from)) &&
        (fetch_req_i.redirect || !stopped_d);
    if (keep_new) begin
      if (count_d == count_t'(ModelDepth)) begin
        overflow = 1'b1;
      end else begin
        owed_d[count_d[SlotWidth-1:0]] = req_tag;
        count_d = count_d + 1'b1;
      end
      if (fetch_req_i.redirect) begin
        stopped_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q   <= '0;
      stopped_q <= 1'b0;
    end else begin
      count_q   <= count_d;
      stopped_q <= stopped_d;
    end
    owed_q     <= owed_d;
    stop_ftq_q <= stop_ftq_d;
  end

  // --------------------------------------------------------------------------
  // Tracked request
  // --------------------------------------------------------------------------

  // The proof follows one kept request, chosen freely, with its window
  // address and its place in the model. The simulator chooses at random.
  logic pick;

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    pick <= ($urandom_range(3) == 0);
  end
`endif

  logic         tracked_q;
  count_t       ahead_q;
  window_addr_t window_q;
  logic         tracked_d;
  count_t       ahead_d;
  logic         start;

  always_comb begin
    tracked_d = tracked_q;
    ahead_d   = ahead_q;
    start     = 1'b0;
    if (tracked_q) begin
      if (resp_fire) begin
        if (ahead_q == '0) begin
          tracked_d = 1'b0;
        end else begin
          ahead_d = ahead_q - 1'b1;
        end
      end
      if (resp_fault && (ahead_d != '0)) begin
        tracked_d = 1'b0;
      end
      if (ahead_d >= count_flushed) begin
        tracked_d = 1'b0;
      end
    end
    if (!tracked_d && pick && keep_new && !overflow) begin
      tracked_d = 1'b1;
      ahead_d   = count_flushed;
      start     = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
    end else begin
      tracked_q <= tracked_d;
    end
    ahead_q <= ahead_d;
    if (start) begin
      window_q <= fetch_req_i.pc[VaWidth-1:WindowLsb];
    end
  end

  // --------------------------------------------------------------------------
  // Input rules
  // --------------------------------------------------------------------------

  // Requests come in FTQ order. The requests owed, a new request, the
  // pointer of a partial flush and the faulting entry of a stop all name
  // entries that are allocated at once, so they lie within FtqDepth - 1
  // entries of the oldest of them.
  localparam int unsigned Points = 5;

  logic     any_owed;
  ftq_ptr_t oldest;
  ftq_ptr_t newest;
  logic     new_point;
  logic     in_order;
  logic     in_window;
  logic     [Points-1:0] point_on;
  ftq_ptr_t              point     [Points];

  assign any_owed  = count_q != '0;
  assign oldest    = owed_q[0].ftq;
  assign newest    = owed_q[SlotWidth'(count_q - 1'b1)].ftq;
  assign new_point = accept && !fetch_req_i.redirect && !flush_all;

  assign in_order = !new_point || !any_owed || !is_older(fetch_req_i.ftq, newest);

  assign point_on = {stopped_q, flush_part, new_point, any_owed, any_owed};
  assign point[0] = oldest;
  assign point[1] = newest;
  assign point[2] = fetch_req_i.ftq;
  assign point[3] = fetch_flush_i.from;
  assign point[4] = stop_ftq_q;

  always_comb begin
    in_window = (point_on == '0);
    for (int base = 0; base < Points; base++) begin
      logic fits;
      fits = point_on[base];
      for (int other = 0; other < Points; other++) begin
        if (point_on[other] && (distance(point[base], point[other]) >= distance_t'(FtqDepth))) begin
          fits = 1'b0;
        end
      end
      if (fits) begin
        in_window = 1'b1;
      end
    end
  end

  logic flush_all_q;

  always_ff @(posedge clk_i) begin
    flush_all_q <= rst_ni && flush_all;
  end

  `FLU_REQUIRE(OrderRedirectWithFlush_M,
               (fetch_req_valid_i && fetch_req_i.redirect) -> (flush_all || flush_all_q))
  `FLU_REQUIRE(RedirectToEmpty_M,
               (accept && fetch_req_i.redirect) -> (flush_all || (count_q == '0)))
  `FLU_REQUIRE(ReqInFtqOrder_M, in_order)
  `FLU_REQUIRE(LiveWindow_M, in_window)
  // The FTQ sends fence.i with its restart's whole flush
  `FLU_REQUIRE(FenceWithFlush_M, fence_i_i -> flush_all)

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Every window shown is the oldest request owed, with its entry, start
  // parcel and redirect flag, so no request is skipped or answered twice
  `FLU_PROVE(WindowInOrder_P, !fetch_resp_valid_o || (any_owed && (resp_tag == owed_q[0])))

  // The tracked request's window carries its address
  `FLU_PROVE(WindowTracked_P, !(fetch_resp_valid_o && tracked_q && (ahead_q == '0)) ||
             (fetch_resp_o.window == window_q))

  // The model never holds more than its depth
  `FLU_PROVE(OwedInRange_P, !overflow)

  `FLU_REACH(TrackedWindow_R, fetch_resp_valid_o && tracked_q && (ahead_q == '0))
  `FLU_REACH(WindowBehindTwo_R, resp_fire && (count_q > count_t'(2)))
  `FLU_REACH(FaultWindow_R, resp_fire && resp_fault)
  `FLU_REACH(PartialKeeps_R, flush_part && (count_flushed != '0) && (count_flushed < count_popped))

endmodule
