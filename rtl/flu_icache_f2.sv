// ============================================================================
// flu_icache_f2.sv
// F2 tag compare, way select and outcome
// ============================================================================

module flu_icache_f2
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request in F2
    input logic         valid_i,
    input logic         shadow_i,
    input fetch_req_t   req_i,
    input fetch_fault_e fault_i,
    input fetch_fault_e noncanon_i,
    input logic         straddle_i,
    input logic         fence_i,
    input itlb_result_t tlb_i,
    input itlb_result_t tlb2_i,
    input ic_tag_t      tag_i,
    input ic_set_t      set_i,
    input logic         half_i,
    input fetch_flush_t fetch_flush_i,

    // Tags, valid bits and lost reads registered from F1
    input ic_tag_word_t              tag_word_i  [  IcWays],
    input ic_tag_word_t              tag2_word_i [  IcWays],
    input logic         [IcWays-1:0] way_valid_i,
    input logic         [IcWays-1:0] way_valid2_i,
    input logic         [IcWays-1:0] lost_i      [IcHalves],

    // Macro read
    input logic [  WindowBits-1:0] data_i  [IcWays][IcHalves],
    input logic [WordsPerHalf-1:0] parity_i[IcWays][IcHalves],

    // Way cleared and line installed in the previous cycle
    input logic    evict_valid_i,
    input ic_ref_t evict_i,
    input logic    install_valid_i,
    input ic_set_t install_set_i,
    input ic_way_t install_way_i,
    input ic_tag_t install_tag_i,

    // Walk, miss buffers, repair and F3
    input logic                       walk_busy_i,
    input logic                       walk_done_i,
    input logic                       walk_done_q_i,
    input logic                       miss_hit_i,
    input miss_id_t                   miss_hit_id_i,
    input logic                       miss_free_valid_i,
    input miss_id_t                   miss_free_id_i,
    input logic                       miss_release_i,
    input logic     [MissBuffers-1:0] wake_i,
    input logic                       repair_valid_i,
    input logic                       f3_kill_i,
    input logic                       f3_free_i,

    // Lookup
    output logic       hit_o,
    output ic_way_t    hit_way_o,
    output line_addr_t next_line_o,
    output ic_set_t    next_set_o,

    // Outcome
    output logic         complete_o,
    output logic         fail_o,
    output logic         set_wait_o,
    output replay_wait_e wait_o,
    output miss_id_t     wait_id_o,
    output logic         miss_merge_o,
    output logic         miss_alloc_o,
    output logic         alloc_o,
    output logic         walk_start_o,
    output logic         stop_now_o,
    output logic         event_o,
    output logic         tag_error_event_o,
    output ic_ref_t      event_ref_o,
    output fetch_fault_e fault_sel_o,
    output fetch_resp_t  resp_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Fetch half
  // --------------------------------------------------------------------------

  logic    [    IcWays-1:0] tag_error;
  logic    [    IcWays-1:0] hit_vec;
  logic    [    IcWays-1:0] data_error;
  logic                     hit;
  ic_way_t                  hit_way;
  logic    [WindowBits-1:0] hit_data;
  ic_way_t                  tag_error_way;
  logic                     data_error_hit;
  logic                     hit_lost;

  // Valid bits were read a cycle ago; drop the way invalidated since
  logic    [    IcWays-1:0] valid;
  logic    [    IcWays-1:0] valid2;

  always_comb begin
    valid  = way_valid_i;
    valid2 = way_valid2_i;
    if (evict_valid_i && (evict_i.set == set_i)) begin
      valid[evict_i.way] = 1'b0;
    end
    if (evict_valid_i && (evict_i.set == next_set_o)) begin
      valid2[evict_i.way] = 1'b0;
    end
  end

  // A tag read in the install cycle sees the installed line
  logic [IcWays-1:0] installed;
  logic              installed_hit;

  assign installed_hit = install_valid_i && (install_set_i == set_i) && (install_tag_i == tag_i);

  always_comb begin
    hit_data      = '0;
    hit_way       = '0;
    tag_error_way = '0;
    for (int w = 0; w < IcWays; w++) begin
      installed[w] = installed_hit && (install_way_i == ic_way_t'(w)) &&
                     !(evict_valid_i && (evict_i.set == set_i) && (evict_i.way == ic_way_t'(w)));
      tag_error[w] = valid[w] && (^tag_word_i[w]);
      hit_vec[w] = (valid[w] && !tag_error[w] && (tag_word_i[w].tag == tag_i)) || installed[w];
      data_error[w] = word_parity(data_i[w][half_i]) != parity_i[w][half_i];
      hit_data |= hit_vec[w] ? data_i[w][half_i] : '0;
      if (hit_vec[w]) begin
        hit_way = ic_way_t'(w);
      end
    end
    for (int w = IcWays - 1; w >= 0; w--) begin
      if (tag_error[w]) begin
        tag_error_way = ic_way_t'(w);
      end
    end
  end

  assign hit            = |hit_vec;
  assign data_error_hit = |(hit_vec & data_error);
  assign hit_lost       = |(hit_vec & lost_i[half_i]);
  assign hit_o          = hit;
  assign hit_way_o      = hit_way;

  // --------------------------------------------------------------------------
  // Next window
  // --------------------------------------------------------------------------

  logic                                 next_cross;
  logic         [PageLsb-WindowLsb-1:0] next_offset;
  page_num_t                            next_page;
  ic_tag_t                              next_tag;
  logic         [           IcWays-1:0] next_hit_vec;
  logic                                 next_hit;
  logic                                 next_parity_ok;
  logic                                 next_lost;
  logic                                 next_valid;
  fetch_fault_e                         next_fault;
  logic         [                 15:0] next_parcel;
  ic_way_t                              next_way;

  assign next_cross  = &req_i.pc[PageLsb-1:WindowLsb];
  assign next_offset = req_i.pc[PageLsb-1:WindowLsb] + 1'b1;
  assign next_page   = next_cross ? tlb2_i.page : tlb_i.page;
  assign next_line_o = {next_page, next_offset[PageLsb-WindowLsb-1:1]};
  assign next_tag    = next_line_o[LineAddrWidth-1:IcSetWidth];
  assign next_set_o  = next_line_o[IcSetWidth-1:0];

  always_comb begin
    next_parcel    = '0;
    next_way       = '0;
    next_parity_ok = 1'b1;
    for (int w = 0; w < IcWays; w++) begin
      next_hit_vec[w] = valid2[w] && !(^tag2_word_i[w]) && (tag2_word_i[w].tag == next_tag);
      if (next_hit_vec[w]) begin
        next_way       = ic_way_t'(w);
        next_parcel    = data_i[w][!half_i][15:0];
        next_parity_ok = (^data_i[w][!half_i][31:0]) == parity_i[w][!half_i][0];
      end
    end
  end

  assign next_hit  = |next_hit_vec;
  assign next_lost = |(next_hit_vec & lost_i[!half_i]);

  always_comb begin
    next_valid = 1'b0;
    next_fault = FF_NONE;
    if (straddle_i) begin
      if (next_cross && tlb2_i.valid && (tlb2_i.fault != FF_NONE)) begin
        next_valid = 1'b1;
        next_fault = tlb2_i.fault;
      end else if ((!next_cross || tlb2_i.valid) && next_hit && next_parity_ok && !next_lost) begin
        next_valid = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outcome
  // --------------------------------------------------------------------------

  logic live;

  assign live = valid_i && !is_flushed(req_i.ftq, fetch_flush_i) && !f3_kill_i;

  // A miss starts its buffer whether or not the request is flushed in this
  // cycle, which keeps the flush compare off the allocation
  assign alloc_o = valid_i && !fence_i && (fault_i == FF_NONE) &&
                   (noncanon_i == FF_NONE) && tlb_i.valid && (tlb_i.fault == FF_NONE) &&
                   !(|tag_error) && !hit && !miss_hit_i && miss_free_valid_i;

  // Fault of a window that completes, from registers only
  fetch_fault_e fault_sel;

  always_comb begin
    fault_sel = FF_NONE;
    if (fault_i != FF_NONE) begin
      fault_sel = fault_i;
    end else if (noncanon_i != FF_NONE) begin
      fault_sel = noncanon_i;
    end else if (tlb_i.valid) begin
      fault_sel = tlb_i.fault;
    end
  end

  logic complete;
  logic fail;

  always_comb begin
    complete          = 1'b0;
    fail              = 1'b0;
    set_wait_o        = 1'b0;
    wait_o            = WAIT_NONE;
    wait_id_o         = '0;
    event_o           = 1'b0;
    event_ref_o       = '0;
    tag_error_event_o = 1'b0;
    miss_merge_o      = 1'b0;
    miss_alloc_o      = 1'b0;
    walk_start_o      = 1'b0;

    if (live) begin
      if (fence_i) begin
        fail = 1'b1;
      end else if (fault_i != FF_NONE) begin
        complete = 1'b1;
      end else if (noncanon_i != FF_NONE) begin
        complete = 1'b1;
      end else if (tlb_i.valid && (tlb_i.fault != FF_NONE)) begin
        complete = 1'b1;
      end else if (!tlb_i.valid) begin
        // The lookup is a cycle old; a walk that just ended may have filled it
        fail         = 1'b1;
        wait_o       = (walk_done_i || walk_done_q_i) ? WAIT_NONE : WAIT_WALK;
        walk_start_o = !walk_busy_i && !walk_done_q_i;
      end else if (|tag_error) begin
        fail              = 1'b1;
        event_o           = !repair_valid_i;
        event_ref_o.set   = set_i;
        event_ref_o.way   = tag_error_way;
        tag_error_event_o = 1'b1;
      end else if (hit && hit_lost) begin
        fail = 1'b1;
      end else if (hit && data_error_hit) begin
        fail            = 1'b1;
        event_o         = !repair_valid_i;
        event_ref_o.set = set_i;
        event_ref_o.way = hit_way;
      end else if (hit) begin
        complete = 1'b1;
      end else if (miss_hit_i) begin
        fail         = 1'b1;
        miss_merge_o = 1'b1;
        wait_o       = wake_i[miss_hit_id_i] ? WAIT_NONE : WAIT_MISS;
        wait_id_o    = miss_hit_id_i;
      end else if (miss_free_valid_i) begin
        fail         = 1'b1;
        miss_alloc_o = 1'b1;
        wait_o       = WAIT_MISS;
        wait_id_o    = miss_free_id_i;
      end else begin
        fail   = 1'b1;
        wait_o = miss_release_i ? WAIT_NONE : WAIT_BUFFER;
      end

      // A finished window needs the output register
      if (complete && !f3_free_i) begin
        complete = 1'b0;
        fail     = 1'b1;
      end
    end

    // A request that follows a failed one in the pipeline only starts its
    // miss or walk, so that two demand misses overlap
    set_wait_o = fail;
    if (shadow_i) begin
      complete = 1'b0;
      fail     = 1'b0;
    end
  end

  assign complete_o  = complete;
  assign fail_o      = fail;
  assign stop_now_o  = complete && (fault_sel != FF_NONE);
  assign fault_sel_o = fault_sel;

  // --------------------------------------------------------------------------
  // Window
  // --------------------------------------------------------------------------

  always_comb begin
    resp_o          = '0;
    resp_o.ftq      = req_i.ftq;
    resp_o.window   = req_i.pc[VaWidth-1:WindowLsb];
    resp_o.start    = req_i.pc[WindowLsb-1:1];
    resp_o.redirect = req_i.redirect;
    resp_o.fault    = fault_sel;
    if (fault_sel == FF_NONE) begin
      resp_o.data       = hit_data;
      resp_o.ic.set     = set_i;
      resp_o.ic.way     = hit_way;
      resp_o.next_valid = next_valid;
      resp_o.next_fault = next_fault;
      if (next_valid && (next_fault == FF_NONE)) begin
        resp_o.next_parcel = next_parcel;
        resp_o.next_ic.set = next_set_o;
        resp_o.next_ic.way = next_way;
      end
    end
  end

  // Only the window and offset bits of the request are read here
  logic unused_request;
  assign unused_request = ^{req_i.pc[0], req_i.carried, req_i.noncanonical, next_offset[0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(OneHitWay_A, valid_i |-> $onehot0(hit_vec))

endmodule
