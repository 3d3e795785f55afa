// ============================================================================
// flu_itlb.sv
// Instruction TLB, two lookup ports and one walk
// ============================================================================

module flu_itlb
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input context_t context_i,
    input logic     sfence_valid_i,
    input sfence_t  sfence_i,

    // Lookup
    input  vaddr_t       lookup_vaddr_i[ItlbPorts],
    output itlb_result_t lookup_o      [ItlbPorts],

    // Walk start from the fetch port and its completion
    input  logic         walk_start_i,
    input  vpn_t         walk_vpn_i,
    output logic         walk_busy_o,
    output logic         walk_done_o,
    output vpn_t         walk_done_vpn_o,
    output fetch_fault_e walk_done_fault_o,

    // Walker
    output logic       walk_req_valid_o,
    input  logic       walk_req_ready_i,
    output walk_req_t  walk_req_o,
    input  logic       walk_resp_valid_i,
    output logic       walk_resp_ready_o,
    input  walk_resp_t walk_resp_i
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  logic        [ ItlbEntries-1:0] valid_q;
  logic        [ ItlbEntries-1:0] valid_d;
  itlb_entry_t                    entry_q       [ItlbEntries];
  logic        [ItlbIdxWidth-1:0] victim_q;
  logic        [ItlbIdxWidth-1:0] victim_d;

  logic                           install;
  logic        [ItlbIdxWidth-1:0] install_idx;
  itlb_entry_t                    install_entry;

  function automatic logic vpn_match(vpn_t entry_vpn, logic [1:0] level, vpn_t vpn);
    logic high;
    logic middle;
    logic low;
    high = entry_vpn[VpnWidth-1:2*LevelBits] == vpn[VpnWidth-1:2*LevelBits];
    middle = (level >= 2'd2) || (entry_vpn[2*LevelBits-1:LevelBits] ==
                                 vpn[2*LevelBits-1:LevelBits]);
    low = (level >= 2'd1) || (entry_vpn[LevelBits-1:0] == vpn[LevelBits-1:0]);
    return high && middle && low;
  endfunction

  // --------------------------------------------------------------------------
  // Lookup ports
  // --------------------------------------------------------------------------

  localparam vpn_t HoleVpn = {1'b1, (VpnWidth - 1)'(0)};

  logic translate;

  assign translate = (context_i.priv != PRIV_M) && (context_i.satp.mode != SATP_BARE);

  for (genvar port = 0; port < ItlbPorts; port++) begin : g_port
    vpn_t                          vpn;
    logic        [ItlbEntries-1:0] hit_vec;
    itlb_entry_t                   hit_entry;
    logic                          hit;
    logic                          canonical;
    logic                          past_hole;
    logic                          user_fault;
    page_num_t                     page;

    assign vpn = lookup_vaddr_i[port][VaWidth-1:PageLsb];

    // Port 1 reaches the first page past the non-canonical hole only as the
    // next page of a straddle from the page below it. In 48 bits that page
    // reads as the bottom of the upper half, or as page 0 without
    // translation, so it faults. A prefetch of that page is dropped.
    assign past_hole = (port != 0) && (vpn == (translate ? HoleVpn : '0));

    // Sv39 leaves bits 47:38 as a sign extension
    assign canonical = (context_i.satp.mode != SATP_SV39) ||
                       (&lookup_vaddr_i[port][VaWidth-1:38]) ||
                       (~|lookup_vaddr_i[port][VaWidth-1:38]);

    always_comb begin
      hit_entry = '0;
      for (int e = 0; e < ItlbEntries; e++) begin
        hit_vec[e] = valid_q[e] && vpn_match(entry_q[e].vpn, entry_q[e].level, vpn) &&
            (entry_q[e].global_bit || (entry_q[e].asid == context_i.satp.asid));
        hit_entry |= hit_vec[e] ? entry_q[e] : '0;
      end
    end

    assign hit = |hit_vec;

    // Superpage offsets come from the virtual address
    always_comb begin
      page = hit_entry.page;
      if (hit_entry.level >= 2'd1) begin
        page[LevelBits-1:0] = vpn[LevelBits-1:0];
      end
      if (hit_entry.level >= 2'd2) begin
        page[2*LevelBits-1:LevelBits] = vpn[2*LevelBits-1:LevelBits];
      end
    end

    assign user_fault = (context_i.priv == PRIV_U) ? !hit_entry.user : hit_entry.user;

    always_comb begin
      lookup_o[port] = '0;
      if (!translate) begin
        lookup_o[port].valid = 1'b1;
        lookup_o[port].fault = past_hole ? FF_ACCESS_FAULT : FF_NONE;
        lookup_o[port].page  = lookup_vaddr_i[port][VaWidth-1:PageLsb];
      end else if (!canonical || past_hole) begin
        lookup_o[port].valid = 1'b1;
        lookup_o[port].fault = FF_PAGE_FAULT;
      end else if (hit) begin
        lookup_o[port].valid = 1'b1;
        lookup_o[port].fault = user_fault ? FF_PAGE_FAULT : FF_NONE;
        lookup_o[port].page  = page;
      end
    end

    `FLU_ASSERT(OneHit_A, $onehot0(hit_vec))
  end

  // --------------------------------------------------------------------------
  // Walk
  // --------------------------------------------------------------------------

  logic      req_valid_q;
  logic      req_valid_d;
  logic      busy_q;
  logic      busy_d;
  logic      discard_q;
  logic      discard_d;
  walk_req_t req_q;
  walk_req_t req_d;
  logic      resp_take;
  logic      start;

  assign start     = walk_start_i && !busy_q;
  assign resp_take = walk_resp_valid_i && walk_resp_ready_o;

  always_comb begin
    req_valid_d = req_valid_q;
    busy_d      = busy_q;
    discard_d   = discard_q;
    req_d       = req_q;

    if (req_valid_q && walk_req_ready_i) begin
      req_valid_d = 1'b0;
    end

    if (resp_take) begin
      busy_d    = 1'b0;
      discard_d = 1'b0;
    end

    if (start) begin
      req_valid_d = 1'b1;
      busy_d      = 1'b1;
      discard_d   = 1'b0;
      req_d.vpn   = walk_vpn_i;
      req_d.satp  = context_i.satp;
    end

    // A walk in flight at sfence.vma answers for the old tables
    if (sfence_valid_i && (busy_q || start) && !resp_take) begin
      discard_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      busy_q      <= 1'b0;
      discard_q   <= 1'b0;
      req_q       <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      busy_q      <= busy_d;
      discard_q   <= discard_d;
      req_q       <= req_d;
    end
  end

  assign walk_req_valid_o  = req_valid_q;
  assign walk_req_o        = req_q;
  assign walk_resp_ready_o = rst_ni;
  assign walk_busy_o       = busy_q;

  // --------------------------------------------------------------------------
  // Walk result
  // --------------------------------------------------------------------------

  fetch_fault_e resp_fault;
  logic         misaligned;
  logic         dropped;

  always_comb begin
    case (walk_resp_i.level)
      2'd0:    misaligned = 1'b0;
      2'd1:    misaligned = |walk_resp_i.ppn[LevelBits-1:0];
      2'd2:    misaligned = |walk_resp_i.ppn[2*LevelBits-1:0];
      default: misaligned = |walk_resp_i.ppn[3*LevelBits-1:0];
    endcase
  end

  always_comb begin
    if (walk_resp_i.access_fault) begin
      resp_fault = FF_ACCESS_FAULT;
    end else if (walk_resp_i.page_fault || misaligned) begin
      resp_fault = FF_PAGE_FAULT;
    end else if (|walk_resp_i.ppn[PpnWidth-1:PageNumWidth]) begin
      resp_fault = FF_ACCESS_FAULT;
    end else if (!walk_resp_i.x || !walk_resp_i.a) begin
      resp_fault = FF_PAGE_FAULT;
    end else begin
      resp_fault = FF_NONE;
    end
  end

  // A restart can change satp while a walk is in flight. The walk answers
  // only for the translation that started it, so its fault goes to no
  // fetch of the new context, which then walks again.
  assign dropped           = discard_q || sfence_valid_i || (req_q.satp != context_i.satp);
  assign walk_done_o       = resp_take;
  assign walk_done_vpn_o   = req_q.vpn;
  assign walk_done_fault_o = dropped ? FF_NONE : resp_fault;
  assign install           = resp_take && !dropped && (resp_fault == FF_NONE);

  // Leaves above 1 GiB are kept as the 1 GiB part that holds the address
  always_comb begin
    install_entry            = '0;
    install_entry.vpn        = req_q.vpn;
    install_entry.asid       = req_q.satp.asid;
    install_entry.global_bit = walk_resp_i.g;
    install_entry.user       = walk_resp_i.u;
    install_entry.page       = walk_resp_i.ppn[PageNumWidth-1:0];
    if (walk_resp_i.level == 2'd3) begin
      install_entry.level = 2'd2;
      install_entry.page[3*LevelBits-1:2*LevelBits] = req_q.vpn[3*LevelBits-1:2*LevelBits];
    end else begin
      install_entry.level = walk_resp_i.level;
    end
  end

  // --------------------------------------------------------------------------
  // Replacement and flush
  // --------------------------------------------------------------------------

  // An entry that already maps the page is replaced, so that two walks of
  // one page never leave two hits
  logic [ ItlbEntries-1:0] same_page;
  logic                    replace;
  logic [ItlbIdxWidth-1:0] replace_idx;

  always_comb begin
    replace_idx = '0;
    for (int e = 0; e < ItlbEntries; e++) begin
      same_page[e] = valid_q[e] && vpn_match(entry_q[e].vpn, entry_q[e].level, req_q.vpn) &&
          (entry_q[e].global_bit || (entry_q[e].asid == req_q.satp.asid));
      if (same_page[e]) begin
        replace_idx = ItlbIdxWidth'(e);
      end
    end
  end

  assign replace = |same_page;

  always_comb begin
    install_idx = victim_q;
    for (int e = ItlbEntries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        install_idx = ItlbIdxWidth'(e);
      end
    end
    if (replace) begin
      install_idx = replace_idx;
    end
  end

  always_comb begin
    victim_d = victim_q;
    if (install && (install_idx == victim_q)) begin
      victim_d = (victim_q == ItlbIdxWidth'(ItlbEntries - 1)) ? '0 : victim_q + 1'b1;
    end
  end

  logic [ItlbEntries-1:0] flush_addr_match;
  logic [ItlbEntries-1:0] flush_asid_match;

  always_comb begin
    for (int e = 0; e < ItlbEntries; e++) begin
      flush_addr_match[e] = !sfence_i.addr_valid ||
          vpn_match(entry_q[e].vpn, entry_q[e].level, sfence_i.addr[VaWidth-1:PageLsb]);
      flush_asid_match[e] = !sfence_i.asid_valid ||
                            (!entry_q[e].global_bit && (entry_q[e].asid == sfence_i.asid));
    end
  end

  always_comb begin
    valid_d = valid_q;
    if (sfence_valid_i) begin
      valid_d = valid_q & ~(flush_addr_match & flush_asid_match);
    end
    if (install) begin
      valid_d[install_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q  <= valid_d;
      victim_q <= victim_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install) begin
      entry_q[install_idx] <= install_entry;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic unused_inputs;
  assign unused_inputs = ^{context_i.single_step, sfence_i.addr[PageLsb-1:0]};

  `FLU_ASSERT(RespHasRequest_A, walk_resp_valid_i |-> busy_q)
  `FLU_ASSERT(RespAfterRequest_A, walk_resp_valid_i |-> !req_valid_q)
  `FLU_ASSERT(ReqStable_A, walk_req_valid_o && !walk_req_ready_i |=> walk_req_valid_o && $stable
                           (walk_req_o))
  `FLU_ASSERT_KNOWN(ReqValidKnown_A, walk_req_valid_o)
  `FLU_ASSERT_KNOWN(RespValidKnown_A, walk_resp_valid_i)

endmodule
