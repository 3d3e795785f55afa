// ============================================================================
// flu_icache.sv
// Fetch side top, I-cache pipeline and replay queue
// ============================================================================

module flu_icache
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Fetch requests and windows
    input  logic       fetch_req_valid_i,
    output logic       fetch_req_ready_o,
    input  fetch_req_t fetch_req_i,

    output logic        fetch_resp_valid_o,
    input  logic        fetch_resp_ready_i,
    output fetch_resp_t fetch_resp_o,

    input fetch_flush_t fetch_flush_i,
    input context_t     context_i,
    input logic         fence_i_i,
    input logic         sfence_valid_i,
    input sfence_t      sfence_i,
    input cfg_t         cfg_i,

    // Prefetch
    input  logic   prefetch_valid_i,
    input  vaddr_t prefetch_pc_i,
    output logic   prefetch_ready_o,

    // Page-table walker
    output logic      walk_req_valid_o,
    input  logic      walk_req_ready_i,
    output walk_req_t walk_req_o,

    input  logic       walk_resp_valid_i,
    output logic       walk_resp_ready_o,
    input  walk_resp_t walk_resp_i,

    // AXI4 read master
    output logic                   axi_ar_valid_o,
    input  logic                   axi_ar_ready_i,
    output logic [    PaWidth-1:0] axi_ar_addr_o,
    output logic [MissIdWidth-1:0] axi_ar_id_o,
    output logic [            7:0] axi_ar_len_o,
    output logic [            2:0] axi_ar_size_o,
    output logic [            1:0] axi_ar_burst_o,
    output logic [            3:0] axi_ar_cache_o,
    output logic [            2:0] axi_ar_prot_o,

    input  logic                    axi_r_valid_i,
    output logic                    axi_r_ready_o,
    input  logic [AxiDataWidth-1:0] axi_r_data_i,
    input  logic [ MissIdWidth-1:0] axi_r_id_i,
    input  logic [             1:0] axi_r_resp_i,
    input  logic                    axi_r_last_i,

    // Line invalidate
    input  logic       inval_valid_i,
    output logic       inval_ready_o,
    input  line_addr_t inval_line_i,

    // Inclusion broadcast
    output logic    ic_evict_valid_o,
    output ic_ref_t ic_evict_o,
    output logic    ic_flush_all_o,

    // Events
    output logic icache_miss_o,
    output logic itlb_miss_o,
    output logic tag_parity_error_o,
    output logic data_parity_error_o
);

  `include "flu_assert.svh"

  localparam int unsigned LastParcel = Parcels - 1;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  // Replay queue
  replay_entry_t                    rq_q                 [ReplayDepth];
  replay_entry_t                    rq_d                 [ReplayDepth];
  replay_ptr_t                      head_q;
  replay_ptr_t                      head_d;
  replay_ptr_t                      issue_q;
  replay_ptr_t                      issue_d;
  replay_ptr_t                      tail_q;
  replay_ptr_t                      tail_d;
  replay_ptr_t                      count;

  // Flush and stop
  logic                             flush_all;
  logic                             flush_part;
  logic                             stopped_q;
  logic                             stopped_d;
  ftq_ptr_t                         stop_ftq_q;
  ftq_ptr_t                         stop_ftq_d;
  logic                             stop_hold;
  logic                             stop_flushed;
  logic                             new_flushed;
  logic                             stop_now;

  // Request side
  logic                             accept;
  logic                             new_keep;
  logic                             rq_pending;
  fetch_req_t                       issue_req;
  replay_wait_e                     issue_wait;
  fetch_fault_e                     issue_fault;
  logic                             issue_ok;
  logic                             issue_go;
  logic                             bypass;

  // F1
  logic                             f1_valid;
  logic                             f1_go;
  fetch_req_t                       f1_req;
  fetch_fault_e                     f1_fault;
  replay_ptr_t                      f1_ptr;
  logic                             f1_proceed;
  ic_set_t                          f1_set;
  logic                             f1_half;
  logic                             f1_straddle;
  vaddr_t                           f1_next_pc;
  ic_set_t                          f1_next_set;

  // F2
  logic                             f2_valid_q;
  logic                             f2_shadow_q;
  logic                             f2_set_wait;
  fetch_req_t                       f2_req_q;
  fetch_fault_e                     f2_fault_q;
  replay_ptr_t                      f2_ptr_q;
  logic                             f2_straddle_q;
  fetch_fault_e                     f2_noncanon_q;
  logic                             translate;
  itlb_result_t                     f2_tlb_q;
  itlb_result_t                     f2_tlb2_q;
  ic_tag_word_t                     f2_tag_q             [     IcWays];
  ic_tag_word_t                     f2_tag2_q            [     IcWays];
  logic          [      IcWays-1:0] f2_vld_q;
  logic          [      IcWays-1:0] f2_vld2_q;
  logic          [      IcWays-1:0] f2_lost_q            [   IcHalves];
  logic                             fence_q;
  logic                             flush_all_q;

  logic                             f2_live;
  logic                             f2_complete;
  logic                             f2_fail;
  replay_wait_e                     f2_wait;
  miss_id_t                         f2_wait_id;
  fetch_resp_t                      f2_resp;

  // F3
  logic                             f3_valid_q;
  replay_ptr_t                      f3_ptr_q;
  fetch_resp_t                      f3_resp_q;
  logic                             f3_line_q;
  line_addr_t                       f3_pline_q;
  line_addr_t                       f3_next_line_q;
  logic                             f3_load;
  logic                             f3_kill;
  logic                             f3_flushed;
  logic                             f3_transfer;
  logic                             f3_free;
  logic                             f3_next_clear;

  // Rewind
  logic                             rewind;
  replay_ptr_t                      rewind_ptr;

  // Arrays
  ic_set_t                          tag_addr             [          2];
  ic_tag_word_t                     tag_rd               [          2] [  IcWays];
  logic          [      IcWays-1:0] vld_rd               [          2];
  logic          [      IcWays-1:0] f1_lost              [   IcHalves];
  logic          [      IcWays-1:0] victim_valid;
  plru_t                            victim_plru;
  logic          [  WindowBits-1:0] data_rd              [     IcWays] [IcHalves];
  logic          [WordsPerHalf-1:0] parity_rd            [     IcWays] [IcHalves];

  // Second port users
  logic                             port2_straddle;
  logic                             inval_valid_q;
  line_addr_t                       inval_line_q;
  logic                             inval_lookup;
  logic                             prefetch_itlb_grant;
  logic                             prefetch_tag_grant;
  vaddr_t                           prefetch_itlb_vaddr;
  ic_set_t                          prefetch_tag_set;

  // ITLB
  vaddr_t                           itlb_vaddr           [  ItlbPorts];
  itlb_result_t                     itlb_result          [  ItlbPorts];
  logic                             walk_start;
  logic                             walk_busy;
  logic                             walk_done;
  logic                             walk_done_q;
  vpn_t                             walk_done_vpn;
  fetch_fault_e                     walk_done_fault;

  // Miss buffers
  logic                             miss_alloc;
  line_addr_t                       miss_alloc_line;
  logic                             miss_alloc_half;
  logic                             miss_free_valid;
  miss_id_t                         miss_free_id;
  logic                             miss_room;
  line_addr_t                       miss_lookup_line     [          2];
  logic                             miss_lookup_hit      [          2];
  miss_id_t                         miss_lookup_id       [          2];
  logic                             miss_kill;
  ic_set_t                          victim_set;
  logic                             evict_ready;
  logic                             victim_evict;
  logic                             victim_take;
  ic_way_t                          victim_way;
  logic                             fill_valid;
  ic_set_t                          fill_set;
  ic_way_t                          fill_way;
  logic                             fill_half;
  logic          [  WindowBits-1:0] fill_data;
  logic                             install_valid;
  ic_set_t                          install_set;
  ic_way_t                          install_way;
  ic_tag_t                          install_tag;
  logic          [ MissBuffers-1:0] wake;
  logic          [ MissBuffers-1:0] wake_error;
  logic                             miss_release;
  logic                             install_valid_q;
  ic_set_t                          install_set_q;
  ic_way_t                          install_way_q;
  ic_tag_t                          install_tag_q;

  // Prefetch
  logic                             prefetch_alloc;
  line_addr_t                       prefetch_alloc_line;
  logic                             prefetch_alloc_half;
  line_addr_t                       prefetch_lookup_line;

  // Invalidation events
  logic                             event_valid;
  ic_ref_t                          event_ref;
  logic                             f2_event;
  logic                             repair_valid_q;
  logic                             repair_tag_q;
  ic_ref_t                          repair_ref_q;
  logic                             repair_done;
  ic_ref_t                          f2_event_ref;
  logic                             f2_tag_error_event;
  logic                             evict_valid_q;
  ic_ref_t                          evict_q;

  function automatic logic is_flushed(ftq_ptr_t ftq, fetch_flush_t flush);
    return flush.valid && (flush.all || !ftq_older(ftq, flush.from));
  endfunction

  // --------------------------------------------------------------------------
  // Request acceptance
  // --------------------------------------------------------------------------

  assign count = tail_q - head_q;
  assign flush_all = fetch_flush_i.valid && fetch_flush_i.all;
  assign flush_part = fetch_flush_i.valid && !fetch_flush_i.all;

  assign fetch_req_ready_o = rst_ni && (count < replay_ptr_t'(ReplayDepth));
  assign accept = fetch_req_valid_i && fetch_req_ready_o;

  // After a fault window only a redirect restarts fetch. A fault found in
  // this cycle drops the new request in the queue update, off the F1 path.
  assign stop_flushed = is_flushed(stop_ftq_q, fetch_flush_i);
  assign new_flushed = flush_part && !ftq_older(fetch_req_i.ftq, fetch_flush_i.from);
  assign stop_hold = stopped_q && !stop_flushed;
  assign new_keep = accept && !new_flushed && (fetch_req_i.redirect || !stop_hold);

  // --------------------------------------------------------------------------
  // F1: select, translate, tag read, data address
  // --------------------------------------------------------------------------

  assign rq_pending = issue_q != tail_q;
  assign issue_req = rq_q[issue_q[ReplayIdxWidth-1:0]].req;
  assign issue_wait = rq_q[issue_q[ReplayIdxWidth-1:0]].wait_kind;
  assign issue_fault = rq_q[issue_q[ReplayIdxWidth-1:0]].fault;
  assign bypass = new_keep && (!rq_pending || flush_all);

  // The arrays are addressed before the flush compares are known. A request
  // that turns out flushed reads them and is dropped at the F2 register.
  assign issue_ok = rq_pending && (issue_wait == WAIT_NONE) && !flush_all;
  assign issue_go = issue_ok && !(flush_part && !ftq_older(issue_req.ftq, fetch_flush_i.from));

  assign f1_valid = issue_ok || fetch_req_valid_i;
  assign f1_go = issue_ok ? issue_go : bypass;
  assign f1_req = issue_ok ? issue_req : fetch_req_i;
  assign f1_fault = issue_ok ? issue_fault : FF_NONE;
  assign f1_ptr = issue_ok ? issue_q : tail_q;

  assign translate = (context_i.priv != PRIV_M) && (context_i.satp.mode != SATP_BARE);
  assign f1_set = f1_req.pc[IcTagLsb-1:IcSetLsb];
  assign f1_half = f1_req.pc[WindowLsb];
  assign f1_straddle = f1_valid && f1_req.redirect && (f1_req.pc[WindowLsb-1:1] == parcel_t'(LastParcel));

  // The next window is worked out for both sources ahead of the select
  vaddr_t issue_next_pc;
  vaddr_t new_next_pc;
  logic   straddle_any;

  assign issue_next_pc = {
    rq_q[issue_q[ReplayIdxWidth-1:0]].next_vpn,
    issue_req.pc[PageLsb-1:WindowLsb] + 1'b1,
    {WindowLsb{1'b0}}
  };
  assign new_next_pc = {fetch_req_i.pc[VaWidth-1:WindowLsb] + 1'b1, {WindowLsb{1'b0}}};
  assign f1_next_pc = issue_ok ? issue_next_pc : new_next_pc;
  assign f1_next_set = f1_next_pc[IcTagLsb-1:IcSetLsb];

  // The second port is taken when either source could straddle, so that
  // its grant does not wait for the flush compare of the select
  assign straddle_any =
      (rq_pending && (issue_wait == WAIT_NONE) && issue_req.redirect &&
       (issue_req.pc[WindowLsb-1:1] == parcel_t'(LastParcel))) ||
      (fetch_req_valid_i && fetch_req_i.redirect &&
       (fetch_req_i.pc[WindowLsb-1:1] == parcel_t'(LastParcel)));

  // Next page for the second ITLB port, chosen without the flush compare of
  // the select. A redirect request comes with a whole flush or to an empty
  // queue, so it is the F1 source whenever it is presented.
  logic   new_redirect;
  vaddr_t straddle_next_pc;

  assign new_redirect     = fetch_req_valid_i && fetch_req_i.redirect;
  assign straddle_next_pc = new_redirect ? new_next_pc : issue_next_pc;

  assign f1_proceed = f1_go && !rewind && !stop_now;

  // Second port: invalidation, then straddling redirect, then prefetch. An
  // invalidation is never delayed, because reads from the cycle after its
  // transfer must miss.
  assign inval_lookup = inval_valid_q;
  assign port2_straddle = straddle_any && !inval_valid_q;
  assign prefetch_itlb_grant = !port2_straddle;
  assign prefetch_tag_grant = !port2_straddle && !inval_valid_q;

  assign itlb_vaddr[0] = f1_req.pc;
  assign itlb_vaddr[1] = port2_straddle ? straddle_next_pc : prefetch_itlb_vaddr;

  assign tag_addr[0] = f1_set;
  assign tag_addr[1] = inval_valid_q  ? inval_line_q[IcSetWidth-1:0] :
                       port2_straddle ? f1_next_set : prefetch_tag_set;

  // --------------------------------------------------------------------------
  // ITLB
  // --------------------------------------------------------------------------

  flu_itlb u_itlb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .context_i        (context_i),
      .sfence_valid_i   (sfence_valid_i),
      .sfence_i         (sfence_i),
      .lookup_vaddr_i   (itlb_vaddr),
      .lookup_o         (itlb_result),
      .walk_start_i     (walk_start),
      .walk_vpn_i       (f2_req_q.pc[VaWidth-1:PageLsb]),
      .walk_busy_o      (walk_busy),
      .walk_done_o      (walk_done),
      .walk_done_vpn_o  (walk_done_vpn),
      .walk_done_fault_o(walk_done_fault),
      .walk_req_valid_o (walk_req_valid_o),
      .walk_req_ready_i (walk_req_ready_i),
      .walk_req_o       (walk_req_o),
      .walk_resp_valid_i(walk_resp_valid_i),
      .walk_resp_ready_o(walk_resp_ready_o),
      .walk_resp_i      (walk_resp_i)
  );

  // --------------------------------------------------------------------------
  // Arrays
  // --------------------------------------------------------------------------

  ic_set_t f2_set;
  ic_set_t f2_next_set;
  logic    f2_half;
  ic_set_t parity_set [IcHalves];
  logic    hit_touch;
  ic_way_t hit_way;

  assign parity_set[0] = f2_half ? f2_next_set : f2_set;
  assign parity_set[1] = f2_half ? f2_set : f2_next_set;

  flu_icache_store u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tag_set_i       (tag_addr),
      .tag_o           (tag_rd),
      .valid_o         (vld_rd),
      .read_valid_i    (f1_valid),
      .read_half_i     (f1_half),
      .read_set_i      (f1_set),
      .read_other_i    (port2_straddle),
      .read_other_set_i(f1_next_set),
      .data_o          (data_rd),
      .lost_o          (f1_lost),
      .parity_set_i    (parity_set),
      .parity_o        (parity_rd),
      .fill_valid_i    (fill_valid),
      .fill_set_i      (fill_set),
      .fill_way_i      (fill_way),
      .fill_half_i     (fill_half),
      .fill_data_i     (fill_data),
      .install_valid_i (install_valid),
      .install_set_i   (install_set),
      .install_way_i   (install_way),
      .install_tag_i   (install_tag),
      .clear_valid_i   (event_valid),
      .clear_i         (event_ref),
      .clear_all_i     (fence_i_i),
      .hit_touch_i     (hit_touch),
      .hit_set_i       (f2_set),
      .hit_way_i       (hit_way),
      .victim_touch_i  (victim_take),
      .victim_set_i    (victim_set),
      .victim_way_i    (victim_way),
      .victim_valid_o  (victim_valid),
      .victim_plru_o   (victim_plru)
  );

  // --------------------------------------------------------------------------
  // F2 registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q    <= 1'b0;
      f2_shadow_q   <= 1'b0;
      f2_req_q      <= '0;
      f2_fault_q    <= FF_NONE;
      f2_ptr_q      <= '0;
      f2_straddle_q <= 1'b0;
      f2_noncanon_q <= FF_NONE;
      f2_tlb_q      <= '0;
      f2_tlb2_q     <= '0;
      f2_vld_q      <= '0;
      f2_vld2_q     <= '0;
      fence_q       <= 1'b0;
      flush_all_q   <= 1'b0;
      walk_done_q   <= 1'b0;
      for (int w = 0; w < IcWays; w++) begin
        f2_tag_q[w]  <= '0;
        f2_tag2_q[w] <= '0;
      end
      for (int h = 0; h < IcHalves; h++) begin
        f2_lost_q[h] <= '0;
      end
    end else begin
      f2_valid_q  <= f1_proceed || (f1_go && f2_fail && !f3_kill);
      f2_shadow_q <= !f1_proceed;
      fence_q     <= fence_i_i || sfence_valid_i;
      walk_done_q <= walk_done;
      flush_all_q <= fence_i_i;
      if (f1_valid) begin
        f2_req_q <= f1_req;
        f2_fault_q <= f1_fault;
        f2_ptr_q <= f1_ptr;
        f2_straddle_q <= f1_straddle && !inval_valid_q;
        f2_noncanon_q <= f1_req.noncanonical ? (translate ? FF_PAGE_FAULT : FF_ACCESS_FAULT) :
                                               FF_NONE;
        f2_tlb_q <= itlb_result[0];
        f2_tlb2_q <= itlb_result[1];
        f2_vld_q <= vld_rd[0];
        f2_vld2_q <= vld_rd[1];
        for (int w = 0; w < IcWays; w++) begin
          f2_tag_q[w]  <= tag_rd[0][w];
          f2_tag2_q[w] <= tag_rd[1][w];
        end
        for (int h = 0; h < IcHalves; h++) begin
          f2_lost_q[h] <= f1_lost[h];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // F2: tag compare, way select, parity
  // --------------------------------------------------------------------------

  ic_tag_t                     f2_tag;
  logic       [    IcWays-1:0] tag_error;
  logic       [    IcWays-1:0] hit_vec;
  logic                        hit;
  ic_way_t                     tag_error_way;
  logic       [    IcWays-1:0] data_error;
  logic       [WindowBits-1:0] hit_data;
  logic                        f2_data_error;
  logic                        hit_lost;
  line_addr_t                  f2_line;

  assign f2_line = {f2_tlb_q.page, f2_req_q.pc[PageLsb-1:LineLsb]};
  assign f2_tag  = f2_line[LineAddrWidth-1:IcSetWidth];
  assign f2_set  = f2_req_q.pc[IcTagLsb-1:IcSetLsb];
  assign f2_half = f2_req_q.pc[WindowLsb];

  // Valid bits were read a cycle ago; drop the way invalidated since
  logic [IcWays-1:0] f2_vld;
  logic [IcWays-1:0] f2_vld2;

  always_comb begin
    f2_vld  = f2_vld_q;
    f2_vld2 = f2_vld2_q;
    if (evict_valid_q && (evict_q.set == f2_set)) begin
      f2_vld[evict_q.way] = 1'b0;
    end
    if (evict_valid_q && (evict_q.set == f2_next_set)) begin
      f2_vld2[evict_q.way] = 1'b0;
    end
  end

  // A tag read in the install cycle sees the installed line
  logic [IcWays-1:0] installed;
  logic              installed_hit;

  assign installed_hit = install_valid_q && (install_set_q == f2_set) && (install_tag_q == f2_tag);

  always_comb begin
    hit_data      = '0;
    hit_way       = '0;
    tag_error_way = '0;
    for (int w = 0; w < IcWays; w++) begin
      installed[w] = installed_hit && (install_way_q == ic_way_t'(w)) &&
                     !(evict_valid_q && (evict_q.set == f2_set) && (evict_q.way == ic_way_t'(w)));
      tag_error[w] = f2_vld[w] && (^f2_tag_q[w]);
      hit_vec[w] = (f2_vld[w] && !tag_error[w] && (f2_tag_q[w].tag == f2_tag)) || installed[w];
      data_error[w] = word_parity(data_rd[w][f2_half]) != parity_rd[w][f2_half];
      hit_data |= hit_vec[w] ? data_rd[w][f2_half] : '0;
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

  assign hit           = |hit_vec;
  assign f2_data_error = |(hit_vec & data_error);
  assign hit_lost      = |(hit_vec & f2_lost_q[f2_half]);

  // --------------------------------------------------------------------------
  // F2: next window of a straddling redirect
  // --------------------------------------------------------------------------

  logic                                 next_cross;
  logic         [PageLsb-WindowLsb-1:0] next_offset;
  page_num_t                            next_page;
  line_addr_t                           next_line;
  ic_tag_t                              next_tag;
  logic         [           IcWays-1:0] next_hit_vec;
  logic                                 next_hit;
  ic_way_t                              next_way;
  logic         [                 15:0] next_parcel;
  logic                                 next_parity_ok;
  logic                                 next_lost;
  logic                                 next_valid;
  fetch_fault_e                         next_fault;

  assign next_cross  = &f2_req_q.pc[PageLsb-1:WindowLsb];
  assign next_offset = f2_req_q.pc[PageLsb-1:WindowLsb] + 1'b1;
  assign next_page   = next_cross ? f2_tlb2_q.page : f2_tlb_q.page;
  assign next_line   = {next_page, next_offset[PageLsb-WindowLsb-1:1]};
  assign next_tag    = next_line[LineAddrWidth-1:IcSetWidth];

  always_comb begin
    next_parcel    = '0;
    next_way       = '0;
    next_parity_ok = 1'b1;
    for (int w = 0; w < IcWays; w++) begin
      next_hit_vec[w] = f2_vld2[w] && !(^f2_tag2_q[w]) && (f2_tag2_q[w].tag == next_tag);
      if (next_hit_vec[w]) begin
        next_way       = ic_way_t'(w);
        next_parcel    = data_rd[w][!f2_half][15:0];
        next_parity_ok = (^data_rd[w][!f2_half][31:0]) == parity_rd[w][!f2_half][0];
      end
    end
  end

  assign next_hit    = |next_hit_vec;
  assign next_lost   = |(next_hit_vec & f2_lost_q[!f2_half]);
  assign f2_next_set = next_line[IcSetWidth-1:0];

  always_comb begin
    next_valid = 1'b0;
    next_fault = FF_NONE;
    if (f2_straddle_q) begin
      if (next_cross && f2_tlb2_q.valid && (f2_tlb2_q.fault != FF_NONE)) begin
        next_valid = 1'b1;
        next_fault = f2_tlb2_q.fault;
      end else if ((!next_cross || f2_tlb2_q.valid) && next_hit && next_parity_ok &&
                   !next_lost) begin
        next_valid = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // F2: outcome
  // --------------------------------------------------------------------------

  logic f2_miss_merge;
  logic f2_miss_alloc;
  logic f2_alloc;

  assign f2_live = f2_valid_q && !is_flushed(f2_req_q.ftq, fetch_flush_i) && !f3_kill;

  // A window younger than F3 is flushed whenever F3 is, and F2 is not live
  // while F3 is killed, so only the output handshake frees F3 for it
  assign f3_free = !f3_valid_q || fetch_resp_ready_i;

  // A miss starts its buffer whether or not the request is flushed in this
  // cycle, which keeps the flush compare off the allocation
  assign f2_alloc = f2_valid_q && !fence_q && (f2_fault_q == FF_NONE) &&
                    (f2_noncanon_q == FF_NONE) && f2_tlb_q.valid && (f2_tlb_q.fault == FF_NONE) &&
                    !(|tag_error) && !hit && !miss_lookup_hit[0] && miss_free_valid;

  // Fault of a window that completes, from registers only
  fetch_fault_e f2_fault_sel;

  always_comb begin
    f2_fault_sel = FF_NONE;
    if (f2_fault_q != FF_NONE) begin
      f2_fault_sel = f2_fault_q;
    end else if (f2_noncanon_q != FF_NONE) begin
      f2_fault_sel = f2_noncanon_q;
    end else if (f2_tlb_q.valid) begin
      f2_fault_sel = f2_tlb_q.fault;
    end
  end

  always_comb begin
    f2_complete        = 1'b0;
    f2_fail            = 1'b0;
    f2_set_wait        = 1'b0;
    f2_wait            = WAIT_NONE;
    f2_wait_id         = '0;
    f2_event           = 1'b0;
    f2_event_ref       = '0;
    f2_tag_error_event = 1'b0;
    f2_miss_merge      = 1'b0;
    f2_miss_alloc      = 1'b0;
    walk_start         = 1'b0;

    if (f2_live) begin
      if (fence_q) begin
        f2_fail = 1'b1;
      end else if (f2_fault_q != FF_NONE) begin
        f2_complete = 1'b1;
      end else if (f2_noncanon_q != FF_NONE) begin
        f2_complete = 1'b1;
      end else if (f2_tlb_q.valid && (f2_tlb_q.fault != FF_NONE)) begin
        f2_complete = 1'b1;
      end else if (!f2_tlb_q.valid) begin
        // The lookup is a cycle old; a walk that just ended may have filled it
        f2_fail    = 1'b1;
        f2_wait    = (walk_done || walk_done_q) ? WAIT_NONE : WAIT_WALK;
        walk_start = !walk_busy && !walk_done_q;
      end else if (|tag_error) begin
        f2_fail            = 1'b1;
        f2_event           = !repair_valid_q;
        f2_event_ref.set   = f2_set;
        f2_event_ref.way   = tag_error_way;
        f2_tag_error_event = 1'b1;
      end else if (hit && hit_lost) begin
        f2_fail = 1'b1;
      end else if (hit && f2_data_error) begin
        f2_fail          = 1'b1;
        f2_event         = !repair_valid_q;
        f2_event_ref.set = f2_set;
        f2_event_ref.way = hit_way;
      end else if (hit) begin
        f2_complete = 1'b1;
      end else if (miss_lookup_hit[0]) begin
        f2_fail       = 1'b1;
        f2_miss_merge = 1'b1;
        f2_wait       = wake[miss_lookup_id[0]] ? WAIT_NONE : WAIT_MISS;
        f2_wait_id    = miss_lookup_id[0];
      end else if (miss_free_valid) begin
        f2_fail       = 1'b1;
        f2_miss_alloc = 1'b1;
        f2_wait       = WAIT_MISS;
        f2_wait_id    = miss_free_id;
      end else begin
        f2_fail = 1'b1;
        f2_wait = miss_release ? WAIT_NONE : WAIT_BUFFER;
      end

      // A finished window needs the output register
      if (f2_complete && !f3_free) begin
        f2_complete = 1'b0;
        f2_fail     = 1'b1;
      end
    end

    // A request that follows a failed one in the pipeline only starts its
    // miss or walk, so that two demand misses overlap
    f2_set_wait = f2_fail;
    if (f2_shadow_q) begin
      f2_complete = 1'b0;
      f2_fail     = 1'b0;
    end
  end

  assign stop_now  = f2_complete && (f2_fault_sel != FF_NONE);
  assign hit_touch = f2_valid_q && hit;

  always_comb begin
    f2_resp          = '0;
    f2_resp.ftq      = f2_req_q.ftq;
    f2_resp.window   = f2_req_q.pc[VaWidth-1:WindowLsb];
    f2_resp.start    = f2_req_q.pc[WindowLsb-1:1];
    f2_resp.redirect = f2_req_q.redirect;
    f2_resp.fault    = f2_fault_sel;
    if (f2_fault_sel == FF_NONE) begin
      f2_resp.data       = hit_data;
      f2_resp.ic.set     = f2_set;
      f2_resp.ic.way     = hit_way;
      f2_resp.next_valid = next_valid;
      f2_resp.next_fault = next_fault;
      if (next_valid && (next_fault == FF_NONE)) begin
        f2_resp.next_parcel = next_parcel;
        f2_resp.next_ic.set = f2_next_set;
        f2_resp.next_ic.way = next_way;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invalidation events, one per cycle
  // --------------------------------------------------------------------------

  logic    [IcWays-1:0] inval_match;
  ic_way_t              inval_way;
  ic_tag_t              inval_tag;

  assign inval_tag = inval_line_q[LineAddrWidth-1:IcSetWidth];

  always_comb begin
    inval_way = '0;
    for (int w = IcWays - 1; w >= 0; w--) begin
      inval_match[w] = vld_rd[1][w] && (tag_rd[1][w].tag == inval_tag);
      if (inval_match[w]) begin
        inval_way = ic_way_t'(w);
      end
    end
  end

  // The fill victim waits for an invalidation lookup, and a parity repair
  // waits for both
  assign evict_ready = !inval_lookup;
  assign repair_done = repair_valid_q && !inval_lookup && !victim_evict;
  assign miss_kill   = inval_lookup;

  always_comb begin
    event_valid = 1'b0;
    event_ref   = '0;
    if (inval_lookup && |inval_match) begin
      event_valid   = 1'b1;
      event_ref.set = inval_line_q[IcSetWidth-1:0];
      event_ref.way = inval_way;
    end else if (victim_evict) begin
      event_valid   = 1'b1;
      event_ref.set = victim_set;
      event_ref.way = victim_way;
    end else if (repair_done) begin
      event_valid = 1'b1;
      event_ref   = repair_ref_q;
    end
  end

  // Parity repairs are taken one at a time; a fetch that finds another error
  // meanwhile retries until the first repair is done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= 1'b0;
      repair_tag_q   <= 1'b0;
      repair_ref_q   <= '0;
    end else if (repair_done || !repair_valid_q) begin
      repair_valid_q <= f2_event;
      repair_tag_q   <= f2_tag_error_event;
      repair_ref_q   <= f2_event_ref;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
      inval_line_q  <= '0;
    end else if (inval_valid_i && inval_ready_o) begin
      inval_valid_q <= 1'b1;
      inval_line_q  <= inval_line_i;
    end else if (inval_lookup) begin
      inval_valid_q <= 1'b0;
    end
  end

  assign inval_ready_o       = rst_ni && !inval_valid_q;

  // --------------------------------------------------------------------------
  // Miss buffers
  // --------------------------------------------------------------------------

  assign miss_lookup_line[0] = f2_line;
  assign miss_lookup_line[1] = prefetch_lookup_line;

  assign miss_alloc          = f2_alloc || prefetch_alloc;
  assign miss_alloc_line     = f2_alloc ? f2_line : prefetch_alloc_line;
  assign miss_alloc_half     = f2_alloc ? f2_half : prefetch_alloc_half;

  flu_icache_miss u_miss (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (miss_alloc),
      .alloc_line_i   (miss_alloc_line),
      .alloc_half_i   (miss_alloc_half),
      .free_valid_o   (miss_free_valid),
      .free_id_o      (miss_free_id),
      .prefetch_room_o(miss_room),
      .lookup_line_i  (miss_lookup_line),
      .lookup_hit_o   (miss_lookup_hit),
      .lookup_id_o    (miss_lookup_id),
      .kill_valid_i   (miss_kill),
      .kill_line_i    (inval_line_q),
      .kill_all_i     (fence_i_i),
      .victim_set_o   (victim_set),
      .victim_valid_i (victim_valid),
      .victim_plru_i  (victim_plru),
      .evict_ready_i  (evict_ready),
      .evict_valid_o  (victim_evict),
      .victim_take_o  (victim_take),
      .victim_way_o   (victim_way),
      .fill_valid_o   (fill_valid),
      .fill_set_o     (fill_set),
      .fill_way_o     (fill_way),
      .fill_half_o    (fill_half),
      .fill_data_o    (fill_data),
      .install_valid_o(install_valid),
      .install_set_o  (install_set),
      .install_way_o  (install_way),
      .install_tag_o  (install_tag),
      .wake_o         (wake),
      .wake_error_o   (wake_error),
      .release_o      (miss_release),
      .axi_ar_valid_o (axi_ar_valid_o),
      .axi_ar_ready_i (axi_ar_ready_i),
      .axi_ar_addr_o  (axi_ar_addr_o),
      .axi_ar_id_o    (axi_ar_id_o),
      .axi_ar_len_o   (axi_ar_len_o),
      .axi_ar_size_o  (axi_ar_size_o),
      .axi_ar_burst_o (axi_ar_burst_o),
      .axi_ar_cache_o (axi_ar_cache_o),
      .axi_ar_prot_o  (axi_ar_prot_o),
      .axi_r_valid_i  (axi_r_valid_i),
      .axi_r_ready_o  (axi_r_ready_o),
      .axi_r_data_i   (axi_r_data_i),
      .axi_r_id_i     (axi_r_id_i),
      .axi_r_resp_i   (axi_r_resp_i),
      .axi_r_last_i   (axi_r_last_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_valid_q <= 1'b0;
      install_set_q   <= '0;
      install_way_q   <= '0;
      install_tag_q   <= '0;
    end else begin
      install_valid_q <= install_valid;
      install_set_q   <= install_set;
      install_way_q   <= install_way;
      install_tag_q   <= install_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch
  // --------------------------------------------------------------------------

  flu_prefetch u_prefetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .sfence_valid_i  (sfence_valid_i),
      .flush_i         (flush_all),
      .prefetch_valid_i(prefetch_valid_i),
      .prefetch_pc_i   (prefetch_pc_i),
      .prefetch_ready_o(prefetch_ready_o),
      .itlb_grant_i    (prefetch_itlb_grant),
      .itlb_vaddr_o    (prefetch_itlb_vaddr),
      .itlb_result_i   (itlb_result[1]),
      .tag_grant_i     (prefetch_tag_grant),
      .tag_set_o       (prefetch_tag_set),
      .tag_word_i      (tag_rd[1]),
      .tag_valid_i     (vld_rd[1]),
      .lookup_line_o   (prefetch_lookup_line),
      .lookup_hit_i    (miss_lookup_hit[1]),
      .room_i          (miss_room),
      .alloc_grant_i   (!f2_alloc),
      .alloc_valid_o   (prefetch_alloc),
      .alloc_line_o    (prefetch_alloc_line),
      .alloc_half_o    (prefetch_alloc_half)
  );

  // --------------------------------------------------------------------------
  // F3: window register
  // --------------------------------------------------------------------------

  assign f3_flushed = f3_valid_q && is_flushed(f3_resp_q.ftq, fetch_flush_i);

  // A window leaves only if its way was not invalidated since the read,
  // counting the event of this cycle. The way still holds the window's
  // line, so an invalidation is matched by line, not through the tag read.
  // A fill victim is matched by set alone and a repair whenever it may be
  // made, which reads some windows again but keeps the victim choice and
  // the tag read off this path.
  logic f3_event_now;
  logic f3_next_event_now;

  assign f3_event_now = (inval_lookup && (inval_line_q == f3_pline_q)) ||
                        (victim_take && (victim_set == f3_resp_q.ic.set)) ||
                        (repair_valid_q && !inval_lookup && (repair_ref_q == f3_resp_q.ic));
  assign f3_next_event_now = (inval_lookup && (inval_line_q == f3_next_line_q)) ||
                             (victim_take && (victim_set == f3_resp_q.next_ic.set)) ||
                             (repair_valid_q && !inval_lookup &&
                              (repair_ref_q == f3_resp_q.next_ic));

  assign f3_kill = f3_valid_q && !f3_flushed &&
                   (fence_i_i || flush_all_q ||
                    (f3_line_q && evict_valid_q && (evict_q == f3_resp_q.ic)) ||
                    (f3_line_q && f3_event_now));

  assign f3_next_clear = f3_resp_q.next_valid && (f3_resp_q.next_fault == FF_NONE) &&
                         ((evict_valid_q && (evict_q == f3_resp_q.next_ic)) || f3_next_event_now);

  assign fetch_resp_valid_o = f3_valid_q && !f3_kill && !f3_flushed;
  assign f3_transfer = fetch_resp_valid_o && fetch_resp_ready_i;

  always_comb begin
    fetch_resp_o = f3_resp_q;
    if (f3_next_clear) begin
      fetch_resp_o.next_valid = 1'b0;
    end
  end

  // The window is loaded whenever F3 can take it; f3_valid_q alone says
  // whether F2 completed
  assign f3_load = f2_valid_q && f3_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q     <= 1'b0;
      f3_ptr_q       <= '0;
      f3_resp_q      <= '0;
      f3_line_q      <= 1'b0;
      f3_pline_q     <= '0;
      f3_next_line_q <= '0;
    end else begin
      if (f2_complete) begin
        f3_valid_q <= 1'b1;
      end else if (f3_transfer || f3_kill || f3_flushed) begin
        f3_valid_q <= 1'b0;
      end
      if (f3_load) begin
        f3_ptr_q       <= f2_ptr_q;
        f3_resp_q      <= f2_resp;
        f3_line_q      <= f2_fault_sel == FF_NONE;
        f3_pline_q     <= f2_line;
        f3_next_line_q <= next_line;
      end else if (f3_next_clear) begin
        f3_resp_q.next_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Replay queue
  // --------------------------------------------------------------------------

  assign rewind     = f3_kill || f2_fail;
  assign rewind_ptr = f3_kill ? f3_ptr_q : f2_ptr_q;

  // Entries are held in FTQ order, so the ones older than the flush point
  // are exactly the first 'kept' of them
  logic        [   ReplayDepth-1:0] held;
  logic        [   ReplayDepth-1:0] survives;
  logic        [ReplayIdxWidth-1:0] slot_offset[ReplayDepth];
  replay_ptr_t                      kept;
  replay_ptr_t                      flush_tail;

  always_comb begin
    kept = '0;
    for (int i = 0; i < ReplayDepth; i++) begin
      slot_offset[i] = ReplayIdxWidth'(i) - head_q[ReplayIdxWidth-1:0];
      held[i] = {1'b0, slot_offset[i]} < count;
      survives[i] = held[i] && ftq_older(rq_q[i].req.ftq, fetch_flush_i.from);
      kept = kept + replay_ptr_t'(survives[i]);
    end
  end

  assign flush_tail = head_q + kept;

  always_comb begin
    rq_d       = rq_q;
    head_d     = head_q;
    issue_d    = issue_q;
    tail_d     = tail_q;
    stopped_d  = stopped_q;
    stop_ftq_d = stop_ftq_q;

    // Completion wake-ups
    for (int i = 0; i < ReplayDepth; i++) begin
      case (rq_q[i].wait_kind)
        WAIT_MISS: begin
          if (wake[rq_q[i].wait_id]) begin
            rq_d[i].wait_kind = WAIT_NONE;
            if (wake_error[rq_q[i].wait_id]) begin
              rq_d[i].fault = FF_ACCESS_FAULT;
            end
          end
        end
        WAIT_WALK: begin
          if (walk_done) begin
            rq_d[i].wait_kind = WAIT_NONE;
            if (rq_q[i].req.pc[VaWidth-1:PageLsb] == walk_done_vpn) begin
              rq_d[i].fault = walk_done_fault;
            end
          end
        end
        WAIT_BUFFER: begin
          if (miss_release) begin
            rq_d[i].wait_kind = WAIT_NONE;
          end
        end
        default: ;
      endcase
    end

    if (f3_transfer) begin
      head_d = head_q + 1'b1;
    end

    if (issue_ok) begin
      issue_d = issue_q + 1'b1;
    end

    // New request, written at the free slot at the tail
    if (accept) begin
      rq_d[tail_q[ReplayIdxWidth-1:0]].req       = fetch_req_i;
      rq_d[tail_q[ReplayIdxWidth-1:0]].next_vpn  = new_next_pc[VaWidth-1:PageLsb];
      rq_d[tail_q[ReplayIdxWidth-1:0]].wait_kind = WAIT_NONE;
      rq_d[tail_q[ReplayIdxWidth-1:0]].wait_id   = '0;
      rq_d[tail_q[ReplayIdxWidth-1:0]].fault     = FF_NONE;
    end

    if (rewind) begin
      issue_d = rewind_ptr;
    end

    if (f2_set_wait) begin
      rq_d[f2_ptr_q[ReplayIdxWidth-1:0]].wait_kind = f2_wait;
      rq_d[f2_ptr_q[ReplayIdxWidth-1:0]].wait_id   = f2_wait_id;
    end

    // A fault window ends the stream; younger requests are dropped
    if (stop_now) begin
      tail_d     = f2_ptr_q + 1'b1;
      issue_d    = f2_ptr_q + 1'b1;
      stopped_d  = 1'b1;
      stop_ftq_d = f2_req_q.ftq;
    end

    if (flush_part) begin
      if (replay_ptr_t'(tail_d - head_q) > kept) begin
        tail_d = flush_tail;
      end
      if (replay_ptr_t'(issue_d - head_q) > kept) begin
        issue_d = flush_tail;
      end
      if (stopped_q && !ftq_older(stop_ftq_q, fetch_flush_i.from)) begin
        stopped_d = 1'b0;
      end
    end

    if (flush_all) begin
      head_d    = tail_q;
      issue_d   = tail_q;
      tail_d    = tail_q;
      stopped_d = 1'b0;
    end

    // A kept request always finds the tail at tail_q: a partial flush that
    // keeps it keeps every older entry, and a redirect comes with a whole
    // flush or to an empty queue
    if (new_keep && (fetch_req_i.redirect || !stop_now)) begin
      tail_d = tail_q + 1'b1;
      if (bypass && f1_proceed) begin
        issue_d = tail_d;
      end
      if (fetch_req_i.redirect) begin
        stopped_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      issue_q    <= '0;
      tail_q     <= '0;
      stopped_q  <= 1'b0;
      stop_ftq_q <= '0;
      for (int i = 0; i < ReplayDepth; i++) begin
        rq_q[i] <= '0;
      end
    end else begin
      head_q     <= head_d;
      issue_q    <= issue_d;
      tail_q     <= tail_d;
      stopped_q  <= stopped_d;
      stop_ftq_q <= stop_ftq_d;
      rq_q       <= rq_d;
    end
  end

  // --------------------------------------------------------------------------
  // Broadcast and events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q       <= 1'b0;
      evict_q             <= '0;
      icache_miss_o       <= 1'b0;
      itlb_miss_o         <= 1'b0;
      tag_parity_error_o  <= 1'b0;
      data_parity_error_o <= 1'b0;
    end else begin
      evict_valid_q       <= event_valid;
      evict_q             <= event_ref;
      icache_miss_o       <= f2_miss_alloc || f2_miss_merge;
      itlb_miss_o         <= walk_req_valid_o && walk_req_ready_i;
      tag_parity_error_o  <= repair_done && repair_tag_q;
      data_parity_error_o <= repair_done && !repair_tag_q;
    end
  end

  assign ic_evict_valid_o = event_valid;
  assign ic_evict_o       = event_ref;
  assign ic_flush_all_o   = fence_i_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic unused_request_bits;
  assign unused_request_bits = ^{f2_req_q.carried, f2_req_q.noncanonical, f2_req_q.pc[0],
                           next_offset[0]};

  `FLU_ASSERT(RespStable_A,
              fetch_resp_valid_o && !fetch_resp_ready_i |=> !f3_valid_q || (f3_resp_q.data == $past
              (f3_resp_q.data)))
  `FLU_ASSERT(StraddlePage_A, f1_straddle |-> (straddle_next_pc == f1_next_pc))
  `FLU_ASSERT(CountInRange_A, count <= replay_ptr_t'(ReplayDepth))
  `FLU_ASSUME(RedirectRestarts_A, accept && fetch_req_i.redirect |-> flush_all || (count == '0))
  `FLU_ASSERT(IssueInRange_A, replay_ptr_t'(issue_q - head_q) <= count)
  `FLU_ASSERT(OneHitWay_A, f2_valid_q |-> $onehot0(hit_vec))
  `FLU_ASSERT(F2IsOldestOpen_A, f2_valid_q && !f2_shadow_q && !f3_valid_q |-> f2_ptr_q == head_q)
  `FLU_ASSERT(ShadowIsYounger_A, f2_valid_q && f2_shadow_q |-> f2_ptr_q != issue_q)
  `FLU_ASSERT(F3IsHead_A, f3_valid_q |-> f3_ptr_q == head_q)
  `FLU_ASSERT(WindowKnown_A, fetch_resp_valid_o && (fetch_resp_o.fault == FF_NONE) |-> !$isunknown
                             (fetch_resp_o.data))
  `FLU_ASSERT_KNOWN(RespValidKnown_A, fetch_resp_valid_o)
  `FLU_ASSERT_KNOWN(ReqReadyKnown_A, fetch_req_ready_o)
  `FLU_ASSERT_KNOWN(EvictValidKnown_A, ic_evict_valid_o)
  `FLU_COVER(StraddleNext_C, fetch_resp_valid_o && fetch_resp_o.next_valid)

endmodule
