// ============================================================================
// flu_fetch_pkg.sv
// ITLB, I-cache and miss buffer types
// ============================================================================

package flu_fetch_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned PageLsb = 12;
  localparam int unsigned VpnWidth = VaWidth - PageLsb;
  localparam int unsigned PageNumWidth = PaWidth - PageLsb;
  localparam int unsigned LevelBits = 9;
  // Fetch, straddle and prefetch, so that no lookup waits for the straddle
  // check to pick its address
  localparam int unsigned ItlbPorts = 3;
  localparam int unsigned ItlbIdxWidth = $clog2(ItlbEntries);

  localparam int unsigned IcSetLsb = LineLsb;
  localparam int unsigned IcTagLsb = LineLsb + IcSetWidth;
  localparam int unsigned IcTagWidth = PaWidth - IcTagLsb;
  localparam int unsigned IcHalves = 2;
  localparam int unsigned IcTagPorts = 3;
  localparam int unsigned WordsPerHalf = WindowBits / 32;
  localparam int unsigned PlruWidth = IcWays - 1;

  localparam int unsigned ReplayDepth = 4;
  localparam int unsigned ReplayIdxWidth = $clog2(ReplayDepth);
  localparam int unsigned DemandReserve = 2;
  // Each replay entry can hold its own line and its next line
  localparam int unsigned RestartHolds = 2 * ReplayDepth;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  typedef logic [VpnWidth-1:0] vpn_t;
  typedef logic [PageNumWidth-1:0] page_num_t;
  typedef logic [IcTagWidth-1:0] ic_tag_t;
  typedef logic [IcSetWidth-1:0] ic_set_t;
  typedef logic [IcWayWidth-1:0] ic_way_t;
  typedef logic [PlruWidth-1:0] plru_t;
  typedef logic [MissIdWidth-1:0] miss_id_t;

  // Translation of one lookup port, valid in the lookup cycle
  typedef struct packed {
    logic         valid;
    fetch_fault_e fault;
    page_num_t    page;
  } itlb_result_t;

  typedef struct packed {
    vpn_t       vpn;
    logic [1:0] level;
    asid_t      asid;
    logic       global_bit;
    logic       user;
    page_num_t  page;
  } itlb_entry_t;

  // Tag array word, even parity over the tag
  typedef struct packed {
    logic    parity;
    ic_tag_t tag;
  } ic_tag_word_t;

  typedef enum logic [1:0] {
    WAIT_NONE   = 2'd0,
    WAIT_MISS   = 2'd1,
    WAIT_WALK   = 2'd2,
    WAIT_BUFFER = 2'd3
  } replay_wait_e;

  // The next window of a straddle is worked out when the entry is written.
  // restart_half marks the request after a redirect to the last parcel.
  typedef struct packed {
    fetch_req_t   req;
    vpn_t         next_vpn;
    replay_wait_e wait_kind;
    miss_id_t     wait_id;
    fetch_fault_e fault;
    logic         restart_half;
  } replay_entry_t;

  // Replay queue pointer with its wrap bit
  typedef logic [ReplayIdxWidth:0] replay_ptr_t;

  // --------------------------------------------------------------------------
  // Flush match
  // --------------------------------------------------------------------------

  function automatic logic is_flushed(ftq_ptr_t ftq, fetch_flush_t flush);
    return flush.valid && (flush.all || !ftq_older(ftq, flush.from));
  endfunction

  // --------------------------------------------------------------------------
  // Pseudo-LRU tree
  // --------------------------------------------------------------------------

  // Node n has children 2n+1 and 2n+2. A node bit of 0 points the victim
  // search at the lower-numbered half.
  function automatic plru_t plru_touch(plru_t tree, ic_way_t way);
    int unsigned node;
    node = 0;
    for (int level = 0; level < IcWayWidth; level++) begin
      tree[node] = !way[IcWayWidth-1-level];
      node = 2 * node + 1 + int'(way[IcWayWidth-1-level]);
    end
    return tree;
  endfunction

  function automatic ic_way_t plru_victim(plru_t tree, logic [IcWays-1:0] allowed);
    int unsigned node;
    ic_way_t     way;
    logic        low_ok;
    logic        high_ok;
    logic        dir;
    node = 0;
    way  = '0;
    for (int level = 0; level < IcWayWidth; level++) begin
      low_ok  = 1'b0;
      high_ok = 1'b0;
      for (int w = 0; w < IcWays; w++) begin
        if ((w >> (IcWayWidth - level)) == (int'(way) >> (IcWayWidth - level))) begin
          if (((w >> (IcWayWidth - level - 1)) & 1) == 0) begin
            low_ok |= allowed[w];
          end else begin
            high_ok |= allowed[w];
          end
        end
      end
      dir = tree[node];
      if (!dir && !low_ok) begin
        dir = 1'b1;
      end else if (dir && !high_ok) begin
        dir = 1'b0;
      end
      way[IcWayWidth-1-level] = dir;
      node = 2 * node + 1 + int'(dir);
    end
    return way;
  endfunction

  function automatic logic [WordsPerHalf-1:0] word_parity(logic [WindowBits-1:0] data);
    logic [WordsPerHalf-1:0] parity;
    for (int word = 0; word < WordsPerHalf; word++) begin
      parity[word] = ^data[word*32+:32];
    end
    return parity;
  endfunction

endpackage
