// ============================================================================
// tb_icache_pkg.sv
// Memory image, page tables and reference translation
// ============================================================================

package tb_icache_pkg;

  import flu_pkg::*;

  // --------------------------------------------------------------------------
  // Memory image
  // --------------------------------------------------------------------------

  typedef logic [PaWidth-1:5] half_addr_t;

  // Bytes of a line are a function of the half-line address and the line's
  // version; a store by another agent raises the version
  int unsigned line_version[line_addr_t];
  bit error_line[line_addr_t];

  // Fixed read latency of chosen lines, in place of the random one
  int unsigned line_latency[line_addr_t];

  function automatic logic [31:0] mix32(logic [63:0] value);
    logic [63:0] x;
    x = value ^ 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 31);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 29);
    x = x * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  function automatic int unsigned version_of(line_addr_t line);
    return line_version.exists(line) ? line_version[line] : 0;
  endfunction

  function automatic logic [255:0] half_data(half_addr_t half, int unsigned version);
    logic [255:0] data;
    for (int word = 0; word < 8; word++) begin
      data[word*32+:32] = mix32(64'({half, 3'(word)}) ^ (64'(version) << 50));
    end
    return data;
  endfunction

  function automatic logic [255:0] current_half(half_addr_t half);
    return half_data(half, version_of(half[PaWidth-1:6]));
  endfunction

  function automatic void store_line(line_addr_t line);
    line_version[line] = version_of(line) + 1;
  endfunction

  // --------------------------------------------------------------------------
  // Page tables
  // --------------------------------------------------------------------------

  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteX = 3;
  localparam int unsigned PteU = 4;
  localparam int unsigned PteG = 5;
  localparam int unsigned PteA = 6;

  localparam logic [7:0] FlagsRx = 8'b0100_1011;
  localparam logic [7:0] FlagsRxU = 8'b0101_1011;

  logic [63:0] pte_mem[logic [PaWidth-1:0]];
  bit pte_bad[logic [PaWidth-1:0]];
  logic [43:0] next_table = 44'h80000;

  function automatic logic [43:0] new_table();
    next_table = next_table + 1;
    return next_table;
  endfunction

  function automatic int unsigned levels_of(satp_mode_e mode);
    return (mode == SATP_SV48) ? 4 : 3;
  endfunction

  function automatic logic [PaWidth-1:0] pte_address(logic [43:0] table_ppn, vaddr_t va,
                                                     int unsigned level);
    return PaWidth'({table_ppn, 12'h000}) + PaWidth'(va[12+9*level+:9]) * 8;
  endfunction

  // Maps va to the leaf ppn at the given level, building tables as needed
  function automatic void map_page(satp_t satp, vaddr_t va, logic [43:0] ppn, int unsigned level,
                                   logic [7:0] flags);
    logic [       43:0] table_ppn;
    logic [PaWidth-1:0] address;
    table_ppn = satp.ppn;
    for (int lvl = int'(levels_of(satp.mode)) - 1; lvl > int'(level); lvl--) begin
      address = pte_address(table_ppn, va, lvl);
      if (!pte_mem.exists(
              address
          ) || !pte_mem[address][PteV] || pte_mem[address][PteR] || pte_mem[address][PteX]) begin
        pte_mem[address] = {10'b0, new_table(), 10'b00_0000_0001};
      end
      table_ppn = pte_mem[address][53:10];
    end
    address = pte_address(table_ppn, va, level);
    pte_mem[address] = {10'b0, ppn, 2'b00, flags};
  endfunction

  function automatic void unmap_page(satp_t satp, vaddr_t va, int unsigned level);
    map_page(satp, va, '0, level, 8'h00);
  endfunction

  typedef struct packed {
    logic        found;
    logic        page_fault;
    logic        access_fault;
    logic [43:0] ppn;
    logic [1:0]  level;
    logic [7:0]  flags;
  } walk_result_t;

  // Walker answers set by a case for one virtual page, in place of the tables
  walk_result_t walk_override[logic [VaWidth-1:12]];

  // Table walk as a walker does it, without the leaf permission checks
  function automatic walk_result_t table_walk(satp_t satp, vaddr_t va);
    walk_result_t               result;
    logic         [       43:0] table_ppn;
    logic         [PaWidth-1:0] address;
    logic         [       63:0] pte;
    if (walk_override.exists(va[VaWidth-1:12])) begin
      return walk_override[va[VaWidth-1:12]];
    end
    result    = '0;
    table_ppn = satp.ppn;
    for (int lvl = int'(levels_of(satp.mode)) - 1; lvl >= 0; lvl--) begin
      address = pte_address(table_ppn, va, lvl);
      if (pte_bad.exists(address)) begin
        result.access_fault = 1'b1;
        return result;
      end
      pte = pte_mem.exists(address) ? pte_mem[address] : 64'h0;
      if (!pte[PteV] || (!pte[PteR] && pte[2])) begin
        result.page_fault = 1'b1;
        return result;
      end
      if (pte[PteR] || pte[PteX]) begin
        result.found = 1'b1;
        result.ppn   = pte[53:10];
        result.level = 2'(lvl);
        result.flags = pte[7:0];
        if ((lvl > 0) && (pte[10+:27] & ((27'h1 << (9 * lvl)) - 1)) != 0) begin
          result.page_fault = 1'b1;
        end
        return result;
      end
      if (lvl == 0) begin
        result.page_fault = 1'b1;
        return result;
      end
      table_ppn = pte[53:10];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Reference translation
  // --------------------------------------------------------------------------

  typedef struct packed {
    fetch_fault_e       fault;
    logic [PaWidth-1:0] pa;
  } translation_t;

  function automatic translation_t translate(context_t ctx, vaddr_t va, logic noncanonical);
    translation_t        result;
    walk_result_t        walk;
    logic         [43:0] page;
    logic                translated;
    result     = '0;
    translated = (ctx.priv != PRIV_M) && (ctx.satp.mode != SATP_BARE);
    if (noncanonical) begin
      result.fault = translated ? FF_PAGE_FAULT : FF_ACCESS_FAULT;
      return result;
    end
    if (!translated) begin
      result.pa = va;
      return result;
    end
    if ((ctx.satp.mode == SATP_SV39) && !((&va[47:38]) || !(|va[47:38]))) begin
      result.fault = FF_PAGE_FAULT;
      return result;
    end
    walk = table_walk(ctx.satp, va);
    if (walk.access_fault) begin
      result.fault = FF_ACCESS_FAULT;
    end else if (walk.page_fault) begin
      result.fault = FF_PAGE_FAULT;
    end else if ((walk.level != 0) &&
                 ((walk.ppn[26:0] & ((27'h1 << (9 * walk.level)) - 1)) != 0)) begin
      // Misaligned superpage
      result.fault = FF_PAGE_FAULT;
    end else if (|walk.ppn[43:36]) begin
      result.fault = FF_ACCESS_FAULT;
    end else if (!walk.flags[PteX] || !walk.flags[PteA]) begin
      result.fault = FF_PAGE_FAULT;
    end else if ((ctx.priv == PRIV_U) != walk.flags[PteU]) begin
      result.fault = FF_PAGE_FAULT;
    end else begin
      page = walk.ppn;
      for (int lvl = 0; lvl < int'(walk.level); lvl++) begin
        page[9*lvl+:9] = va[12+9*lvl+:9];
      end
      result.pa = {page[35:0], va[11:0]};
    end
    return result;
  endfunction

endpackage
