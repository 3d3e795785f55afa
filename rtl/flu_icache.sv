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
    input logic         back_restart_i,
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
  replay_ptr_t                      head_q;
  replay_ptr_t                      issue_q;
  replay_ptr_t                      tail_q;
  replay_entry_t                    issue_entry;

  // Flush and stop
  logic                             flush_all;
  logic                             stop_now;

  // Request side
  logic                             rq_pending;
  fetch_req_t                       issue_req;
  replay_wait_e                     issue_wait;
  fetch_fault_e                     issue_fault;
  logic                             issue_ok;
  logic                             issue_go;
  logic                             bypass;
  logic                             new_half;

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
  logic                             f2_restart_q;
  fetch_fault_e                     f2_noncanon_q;
  logic                             translate;
  itlb_result_t                     f2_tlb_q;
  itlb_result_t                     f2_tlb2_q;
  ic_tag_word_t                     f2_tag_q             [    IcWays];
  ic_tag_word_t                     f2_tag2_q            [    IcWays];
  logic          [      IcWays-1:0] f2_vld_q;
  logic          [      IcWays-1:0] f2_vld2_q;
  logic          [      IcWays-1:0] f2_lost_q            [  IcHalves];
  logic                             fence_q;
  logic                             flush_all_q;

  logic                             f2_complete;
  logic                             f2_fail;
  replay_wait_e                     f2_wait;
  miss_id_t                         f2_wait_id;
  fetch_resp_t                      f2_resp;

  // F3
  logic                             f3_valid_q;
  replay_ptr_t                      f3_ptr_q;
  logic                             f3_kill;
  logic                             f3_transfer;
  logic                             f3_free;
  logic          [             1:0] f3_held_valid;
  ic_ref_t                          f3_held              [         2];

  // Rewind
  logic                             rewind;
  replay_ptr_t                      rewind_ptr;

  // Arrays
  ic_set_t                          tag_addr             [IcTagPorts];
  ic_tag_word_t                     tag_rd               [IcTagPorts] [  IcWays];
  logic          [      IcWays-1:0] vld_rd               [IcTagPorts];
  ic_tag_word_t                     ahead_tag            [    IcWays];
  logic          [      IcWays-1:0] ahead_valid;
  logic          [      IcWays-1:0] f1_lost              [  IcHalves];
  logic          [      IcWays-1:0] victim_valid;
  plru_t                            victim_plru;
  logic          [  WindowBits-1:0] data_rd              [    IcWays] [IcHalves];
  logic          [WordsPerHalf-1:0] parity_rd            [    IcWays] [IcHalves];

  // Straddle and prefetch ports
  line_addr_t                       inval_line_q;
  logic                             inval_lookup;
  logic                             prefetch_itlb_grant;
  logic                             prefetch_tag_grant;
  vaddr_t                           prefetch_itlb_vaddr;
  ic_set_t                          prefetch_tag_set;

  // ITLB
  vaddr_t                           itlb_vaddr           [ ItlbPorts];
  itlb_result_t                     itlb_result          [ ItlbPorts];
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
  line_addr_t                       miss_lookup_line     [         2];
  logic                             miss_lookup_hit      [         2];
  miss_id_t                         miss_lookup_id       [         2];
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
  miss_id_t                         install_id;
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
  ic_ref_t                          repair_ref_q;
  ic_ref_t                          f2_event_ref;
  logic                             f2_tag_error_event;
  logic                             evict_valid_q;
  ic_ref_t                          evict_q;

  assign flush_all = fetch_flush_i.valid && fetch_flush_i.all;

  // --------------------------------------------------------------------------
  // Replay queue
  // --------------------------------------------------------------------------

  vaddr_t                     issue_next_pc;
  vaddr_t                     new_next_pc;

  // Lines held for restarts
  logic                       f2_next_hold;
  ic_ref_t                    install_ref;
  logic    [RestartHolds-1:0] restart_hold_valid;
  ic_ref_t                    restart_hold       [RestartHolds];

  assign rewind     = f3_kill || f2_fail;
  assign rewind_ptr = f3_kill ? f3_ptr_q : f2_ptr_q;

  flu_icache_replay u_replay (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fetch_req_valid_i(fetch_req_valid_i),
      .fetch_req_ready_o(fetch_req_ready_o),
      .fetch_req_i      (fetch_req_i),
      .new_next_vpn_i   (new_next_pc[VaWidth-1:PageLsb]),
      .fetch_flush_i    (fetch_flush_i),
      .rq_pending_o     (rq_pending),
      .issue_entry_o    (issue_entry),
      .issue_ok_o       (issue_ok),
      .issue_go_o       (issue_go),
      .bypass_o         (bypass),
      .head_o           (head_q),
      .issue_o          (issue_q),
      .tail_o           (tail_q),
      .new_half_o       (new_half),
      .f1_proceed_i     (f1_proceed),
      .rewind_i         (rewind),
      .rewind_ptr_i     (rewind_ptr),
      .f2_set_wait_i    (f2_set_wait),
      .f2_ptr_i         (f2_ptr_q),
      .f2_wait_i        (f2_wait),
      .f2_wait_id_i     (f2_wait_id),
      .stop_now_i       (stop_now),
      .stop_ftq_i       (f2_req_q.ftq),
      .f2_complete_i    (f2_complete),
      .f2_next_hit_i    (f2_next_hold),
      .f2_next_ref_i    (f2_resp.next_ic),
      .f3_transfer_i    (f3_transfer),
      .walk_done_i      (walk_done),
      .walk_done_vpn_i  (walk_done_vpn),
      .walk_done_fault_i(walk_done_fault),
      .wake_i           (wake),
      .wake_error_i     (wake_error),
      .miss_release_i   (miss_release),
      .install_valid_i  (install_valid),
      .install_id_i     (install_id),
      .install_ref_i    (install_ref),
      .hold_valid_o     (restart_hold_valid),
      .hold_o           (restart_hold)
  );

  // --------------------------------------------------------------------------
  // F1: select, translate, tag read, data address
  // --------------------------------------------------------------------------

  assign issue_req = issue_entry.req;
  assign issue_wait = issue_entry.wait_kind;
  assign issue_fault = issue_entry.fault;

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
  logic straddle_any;

  assign issue_next_pc = {
    issue_entry.next_vpn, issue_req.pc[PageLsb-1:WindowLsb] + 1'b1, {WindowLsb{1'b0}}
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
  // queue, so it is the F1 source whenever it is presented. Only a next
  // window on the next page reads that port's result, so a new request
  // takes the next page without the window carry.
  logic   new_redirect;
  vaddr_t new_next_page_pc;
  vaddr_t straddle_next_pc;

  // The page increment takes its carries from the all-ones flags of blocks
  // of nine bits, because a plain increment was built as one AND chain in
  // front of the straddle's ITLB compare
  localparam int unsigned IncBlocks = VpnWidth / LevelBits;

  vpn_t                 new_vpn;
  vpn_t                 new_next_vpn;
  logic [IncBlocks-2:0] vpn_block_ones;

  assign new_vpn = fetch_req_i.pc[VaWidth-1:PageLsb];

  for (genvar b = 0; b < IncBlocks; b++) begin : g_vpn_block
    logic [LevelBits-1:0] ones_below;

    if (b < IncBlocks - 1) begin : g_ones
      assign vpn_block_ones[b] = &new_vpn[b*LevelBits+:LevelBits];
    end
    for (genvar i = 0; i < LevelBits; i++) begin : g_bit
      if (i == 0) begin : g_low
        assign ones_below[i] = 1'b1;
      end else begin : g_high
        assign ones_below[i] = &new_vpn[b*LevelBits+:i];
      end
    end
    if (b == 0) begin : g_first
      assign new_next_vpn[b*LevelBits+:LevelBits] = new_vpn[b*LevelBits+:LevelBits] ^ ones_below;
    end else begin : g_next
      assign new_next_vpn[b*LevelBits+:LevelBits] =
          new_vpn[b*LevelBits+:LevelBits] ^ (ones_below & {LevelBits{&vpn_block_ones[b-1:0]}});
    end
  end

  assign new_redirect = fetch_req_valid_i && fetch_req_i.redirect;
  assign new_next_page_pc = {new_next_vpn, {PageLsb{1'b0}}};
  assign straddle_next_pc = new_redirect ? new_next_page_pc : issue_next_pc;

  assign f1_proceed = f1_go && !rewind && !stop_now;

  // Straddle and prefetch ports. Each has its own ITLB and tag port, because
  // an address picked by the straddle check put that check in front of the
  // prefetch's ITLB and tag reads. The prefetcher does not probe in the
  // lookup cycle of a line invalidation, because the probe would still find
  // the line that the lookup clears. The straddle does read in that cycle,
  // since F2 drops the cleared way from the second port's valid bits.
  assign prefetch_itlb_grant = 1'b1;
  assign prefetch_tag_grant = !inval_lookup;

  assign itlb_vaddr[0] = f1_req.pc;
  assign itlb_vaddr[1] = straddle_next_pc;
  assign itlb_vaddr[2] = prefetch_itlb_vaddr;

  assign tag_addr[0] = f1_set;
  assign tag_addr[1] = f1_next_set;
  assign tag_addr[2] = prefetch_tag_set;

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
      .ahead_set_i     (inval_line_i[IcSetWidth-1:0]),
      .ahead_tag_o     (ahead_tag),
      .ahead_valid_o   (ahead_valid),
      .read_valid_i    (f1_valid),
      .read_half_i     (f1_half),
      .read_set_i      (f1_set),
      .read_other_i    (straddle_any),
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
      f2_restart_q  <= 1'b0;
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
        f2_straddle_q <= f1_straddle;
        f2_restart_q <= f1_req.redirect || (issue_ok ? issue_entry.restart_half : new_half);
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
  // F2: tag compare, way select, outcome
  // --------------------------------------------------------------------------

  line_addr_t   f2_line;
  line_addr_t   next_line;
  logic         hit;
  logic         f2_miss_merge;
  logic         f2_miss_alloc;
  logic         f2_alloc;
  fetch_fault_e f2_fault_sel;

  assign f2_line = {f2_tlb_q.page, f2_req_q.pc[PageLsb-1:LineLsb]};
  assign f2_set  = f2_req_q.pc[IcTagLsb-1:IcSetLsb];
  assign f2_half = f2_req_q.pc[WindowLsb];

  flu_icache_f2 u_f2 (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (f2_valid_q),
      .shadow_i         (f2_shadow_q),
      .req_i            (f2_req_q),
      .fault_i          (f2_fault_q),
      .noncanon_i       (f2_noncanon_q),
      .straddle_i       (f2_straddle_q),
      .fence_i          (fence_q),
      .tlb_i            (f2_tlb_q),
      .tlb2_i           (f2_tlb2_q),
      .tag_i            (f2_line[LineAddrWidth-1:IcSetWidth]),
      .set_i            (f2_set),
      .half_i           (f2_half),
      .fetch_flush_i    (fetch_flush_i),
      .tag_word_i       (f2_tag_q),
      .tag2_word_i      (f2_tag2_q),
      .way_valid_i      (f2_vld_q),
      .way_valid2_i     (f2_vld2_q),
      .lost_i           (f2_lost_q),
      .data_i           (data_rd),
      .parity_i         (parity_rd),
      .evict_valid_i    (evict_valid_q),
      .evict_i          (evict_q),
      .install_valid_i  (install_valid_q),
      .install_set_i    (install_set_q),
      .install_way_i    (install_way_q),
      .install_tag_i    (install_tag_q),
      .walk_busy_i      (walk_busy),
      .walk_done_i      (walk_done),
      .walk_done_q_i    (walk_done_q),
      .miss_hit_i       (miss_lookup_hit[0]),
      .miss_hit_id_i    (miss_lookup_id[0]),
      .miss_free_valid_i(miss_free_valid),
      .miss_free_id_i   (miss_free_id),
      .miss_release_i   (miss_release),
      .wake_i           (wake),
      .repair_valid_i   (repair_valid_q),
      .f3_kill_i        (f3_kill),
      .f3_free_i        (f3_free),
      .hit_o            (hit),
      .hit_way_o        (hit_way),
      .next_line_o      (next_line),
      .next_set_o       (f2_next_set),
      .complete_o       (f2_complete),
      .fail_o           (f2_fail),
      .set_wait_o       (f2_set_wait),
      .wait_o           (f2_wait),
      .wait_id_o        (f2_wait_id),
      .miss_merge_o     (f2_miss_merge),
      .miss_alloc_o     (f2_miss_alloc),
      .alloc_o          (f2_alloc),
      .walk_start_o     (walk_start),
      .stop_now_o       (stop_now),
      .event_o          (f2_event),
      .tag_error_event_o(f2_tag_error_event),
      .event_ref_o      (f2_event_ref),
      .fault_sel_o      (f2_fault_sel),
      .resp_o           (f2_resp)
  );

  assign hit_touch = f2_valid_q && hit;

  // --------------------------------------------------------------------------
  // Invalidation events, one per cycle
  // --------------------------------------------------------------------------

  flu_icache_inval u_inval (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .inval_valid_i      (inval_valid_i),
      .inval_ready_o      (inval_ready_o),
      .inval_line_i       (inval_line_i),
      .inval_lookup_o     (inval_lookup),
      .inval_line_o       (inval_line_q),
      .ahead_tag_i        (ahead_tag),
      .ahead_valid_i      (ahead_valid),
      .victim_evict_i     (victim_evict),
      .victim_set_i       (victim_set),
      .victim_way_i       (victim_way),
      .evict_ready_o      (evict_ready),
      .f2_event_i         (f2_event),
      .f2_tag_error_i     (f2_tag_error_event),
      .f2_event_ref_i     (f2_event_ref),
      .repair_valid_o     (repair_valid_q),
      .repair_ref_o       (repair_ref_q),
      .event_valid_o      (event_valid),
      .event_ref_o        (event_ref),
      .evict_valid_o      (evict_valid_q),
      .evict_o            (evict_q),
      .tag_parity_error_o (tag_parity_error_o),
      .data_parity_error_o(data_parity_error_o)
  );

  assign miss_kill           = inval_lookup;

  // --------------------------------------------------------------------------
  // Miss buffers
  // --------------------------------------------------------------------------

  assign miss_lookup_line[0] = f2_line;
  assign miss_lookup_line[1] = prefetch_lookup_line;

  assign miss_alloc          = f2_alloc || prefetch_alloc;
  assign miss_alloc_line     = f2_alloc ? f2_line : prefetch_alloc_line;
  assign miss_alloc_half     = f2_alloc ? f2_half : prefetch_alloc_half;

  logic          restart_half;
  logic          restart_read;
  logic    [1:0] guard_valid;
  logic    [1:0] guard_next;
  ic_set_t       guard_set    [2];

  // Reads that a restart's first instruction needs: the redirect, issued
  // first or again, and the next window of a straddling target issued from
  // the queue. The straddle port reads that window with the redirect, so it
  // is needed only after a miss, and then it comes from the queue.
  assign restart_half = issue_ok && issue_entry.restart_half;
  assign restart_read = f1_valid && (f1_req.redirect || restart_half);

  // Sets of the restart requests in F1 and F2, and the next sets of a
  // straddling redirect whose next window is the next line, kept from
  // victim choices. Only a request that is taken counts in F1, so that a
  // redirect held at the port does not hold back the fills of its set.
  assign guard_valid[0] = issue_ok ? (issue_req.redirect || issue_entry.restart_half) :
                          (fetch_req_valid_i && fetch_req_ready_o &&
                           (fetch_req_i.redirect || new_half));
  assign guard_next[0] = guard_valid[0] && f1_straddle && f1_half;
  assign guard_set[0] = f1_set;
  assign guard_valid[1] = f2_valid_q && !f2_shadow_q && f2_restart_q;
  assign guard_next[1] = guard_valid[1] && f2_straddle_q && f2_half;
  assign guard_set[1] = f2_set;

  // The next line of a straddling redirect that fails in F2 is held while
  // the redirect waits for its own line
  assign f2_next_hold = f2_straddle_q && f2_resp.next_valid && (f2_resp.next_fault == FF_NONE);
  assign install_ref.set = install_set;
  assign install_ref.way = install_way;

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
      .restart_read_i (restart_read),
      .victim_set_o   (victim_set),
      .victim_valid_i (victim_valid),
      .victim_plru_i  (victim_plru),
      .evict_ready_i  (evict_ready),
      .held_valid_i   (f3_held_valid),
      .held_i         (f3_held),
      .guard_valid_i  (guard_valid),
      .guard_next_i   (guard_next),
      .guard_set_i    (guard_set),
      .back_restart_i (back_restart_i),
      .kept_valid_i   (restart_hold_valid),
      .kept_i         (restart_hold),
      .evict_valid_o  (victim_evict),
      .victim_take_o  (victim_take),
      .victim_way_o   (victim_way),
      .fill_valid_o   (fill_valid),
      .fill_set_o     (fill_set),
      .fill_way_o     (fill_way),
      .fill_half_o    (fill_half),
      .fill_data_o    (fill_data),
      .install_valid_o(install_valid),
      .install_id_o   (install_id),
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
      .itlb_result_i   (itlb_result[2]),
      .tag_grant_i     (prefetch_tag_grant),
      .tag_set_o       (prefetch_tag_set),
      .tag_word_i      (tag_rd[2]),
      .tag_valid_i     (vld_rd[2]),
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

  flu_icache_f3 u_f3 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .f2_valid_i        (f2_valid_q),
      .f2_complete_i     (f2_complete),
      .f2_ptr_i          (f2_ptr_q),
      .f2_resp_i         (f2_resp),
      .f2_has_line_i     (f2_fault_sel == FF_NONE),
      .f2_line_i         (f2_line),
      .f2_next_line_i    (next_line),
      .fetch_resp_valid_o(fetch_resp_valid_o),
      .fetch_resp_ready_i(fetch_resp_ready_i),
      .fetch_resp_o      (fetch_resp_o),
      .fetch_flush_i     (fetch_flush_i),
      .fence_i_i         (fence_i_i),
      .fence_i_q_i       (flush_all_q),
      .evict_valid_i     (evict_valid_q),
      .evict_i           (evict_q),
      .inval_lookup_i    (inval_lookup),
      .inval_line_i      (inval_line_q),
      .repair_valid_i    (repair_valid_q),
      .repair_ref_i      (repair_ref_q),
      .held_valid_o      (f3_held_valid),
      .held_o            (f3_held),
      .f3_valid_o        (f3_valid_q),
      .f3_ptr_o          (f3_ptr_q),
      .f3_kill_o         (f3_kill),
      .f3_free_o         (f3_free),
      .f3_transfer_o     (f3_transfer)
  );

  // --------------------------------------------------------------------------
  // Broadcast and events
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      icache_miss_o <= 1'b0;
      itlb_miss_o   <= 1'b0;
    end else begin
      icache_miss_o <= f2_miss_alloc || f2_miss_merge;
      itlb_miss_o   <= walk_req_valid_o && walk_req_ready_i;
    end
  end

  assign ic_evict_valid_o = event_valid;
  assign ic_evict_o       = event_ref;
  assign ic_flush_all_o   = fence_i_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic unused_request_bits;
  assign unused_request_bits = ^{f2_req_q.carried, f2_req_q.noncanonical, issue_entry.wait_id,
                                 f1_next_pc[IcSetLsb-1:0]};

  `FLU_ASSERT(
      StraddlePage_A,
      f1_straddle && (&f1_req.pc[PageLsb-1:WindowLsb]) |-> (straddle_next_pc[VaWidth-1:PageLsb] == f1_next_pc[VaWidth-1:PageLsb]))
  `FLU_ASSERT(NextVpnSum_A, new_next_vpn == new_vpn + 1'b1)
  `FLU_ASSERT(F2IsOldestOpen_A, f2_valid_q && !f2_shadow_q && !f3_valid_q |-> f2_ptr_q == head_q)
  `FLU_ASSERT(ShadowIsYounger_A, f2_valid_q && f2_shadow_q |-> f2_ptr_q != issue_q)
  `FLU_ASSERT(F3IsHead_A, f3_valid_q |-> f3_ptr_q == head_q)

endmodule
