// ============================================================================
// flu_icache_store.sv
// I-cache tags, valid bits, replacement, data and parity
// ============================================================================

module flu_icache_store
  import flu_pkg::*;
  import flu_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tag and valid reads: fetch, straddle and prefetch
    input  ic_set_t                   tag_set_i[IcTagPorts],
    output ic_tag_word_t              tag_o    [IcTagPorts][IcWays],
    output logic         [IcWays-1:0] valid_o  [IcTagPorts],

    // Tag and valid read of one set as the next cycle finds it
    input  ic_set_t                   ahead_set_i,
    output ic_tag_word_t              ahead_tag_o  [IcWays],
    output logic         [IcWays-1:0] ahead_valid_o,

    // Data reads: the fetch half, and the other half for a straddle
    input  logic                     read_valid_i,
    input  logic                     read_half_i,
    input  ic_set_t                  read_set_i,
    input  logic                     read_other_i,
    input  ic_set_t                  read_other_set_i,
    output logic    [WindowBits-1:0] data_o          [  IcWays][IcHalves],
    output logic    [    IcWays-1:0] lost_o          [IcHalves],

    // Parity of the data read a cycle earlier
    input  ic_set_t                    parity_set_i[IcHalves],
    output logic    [WordsPerHalf-1:0] parity_o    [  IcWays][IcHalves],

    // Fill and install
    input logic                     fill_valid_i,
    input ic_set_t                  fill_set_i,
    input ic_way_t                  fill_way_i,
    input logic                     fill_half_i,
    input logic    [WindowBits-1:0] fill_data_i,
    input logic                     install_valid_i,
    input ic_set_t                  install_set_i,
    input ic_way_t                  install_way_i,
    input ic_tag_t                  install_tag_i,

    // Invalidation
    input logic    clear_valid_i,
    input ic_ref_t clear_i,
    input logic    clear_all_i,

    // Replacement
    input  logic                 hit_touch_i,
    input  ic_set_t              hit_set_i,
    input  ic_way_t              hit_way_i,
    input  logic                 victim_touch_i,
    input  ic_set_t              victim_set_i,
    input  ic_way_t              victim_way_i,
    output logic    [IcWays-1:0] victim_valid_o,
    output plru_t                victim_plru_o
);

  `include "flu_assert.svh"

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------

  ic_tag_word_t install_word;

  assign install_word.tag    = install_tag_i;
  assign install_word.parity = ^install_tag_i;

  for (genvar w = 0; w < IcWays; w++) begin : g_tag
    ic_set_t      raddr        [IcTagPorts+1];
    ic_tag_word_t rdata        [IcTagPorts+1];
    logic         install_here;

    for (genvar port = 0; port < IcTagPorts; port++) begin : g_port
      assign raddr[port]    = tag_set_i[port];
      assign tag_o[port][w] = rdata[port];
    end
    assign raddr[IcTagPorts] = ahead_set_i;

    flu_ram_flop #(
        .Depth    (IcSets),
        .Width    ($bits(ic_tag_word_t)),
        .ReadPorts(IcTagPorts + 1)
    ) u_tag (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (install_valid_i && (install_way_i == ic_way_t'(w))),
        .waddr_i(install_set_i),
        .wdata_i(install_word),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    // Install of this cycle forwarded
    assign install_here = install_valid_i && (install_way_i == ic_way_t'(w)) &&
        (install_set_i == ahead_set_i);
    assign ahead_tag_o[w] = install_here ? install_word : rdata[IcTagPorts];
  end

  // --------------------------------------------------------------------------
  // Valid bits and pseudo-LRU
  // --------------------------------------------------------------------------

  logic  [IcWays-1:0] valid_q[IcSets];
  plru_t              plru_q [IcSets];

  for (genvar port = 0; port < IcTagPorts; port++) begin : g_valid_port
    assign valid_o[port] = valid_q[tag_set_i[port]];
  end
  assign victim_valid_o = valid_q[victim_set_i];
  assign victim_plru_o  = plru_q[victim_set_i];

  // Valid bits after this cycle's updates, in the order of the register below
  always_comb begin
    for (int w = 0; w < IcWays; w++) begin
      ahead_valid_o[w] = valid_q[ahead_set_i][w];
      if (install_valid_i && (install_set_i == ahead_set_i) && (install_way_i == ic_way_t'(w))) begin
        ahead_valid_o[w] = 1'b1;
      end
      if (clear_valid_i && (clear_i.set == ahead_set_i) && (clear_i.way == ic_way_t'(w))) begin
        ahead_valid_o[w] = 1'b0;
      end
      if (clear_all_i) begin
        ahead_valid_o[w] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < IcSets; s++) begin
        valid_q[s] <= '0;
      end
    end else if (clear_all_i) begin
      for (int s = 0; s < IcSets; s++) begin
        valid_q[s] <= '0;
      end
    end else begin
      if (install_valid_i) begin
        valid_q[install_set_i][install_way_i] <= 1'b1;
      end
      if (clear_valid_i) begin
        valid_q[clear_i.set][clear_i.way] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < IcSets; s++) begin
        plru_q[s] <= '0;
      end
    end else if (hit_touch_i && victim_touch_i && (hit_set_i == victim_set_i)) begin
      plru_q[hit_set_i] <= plru_touch(plru_touch(plru_q[hit_set_i], hit_way_i), victim_way_i);
    end else begin
      if (hit_touch_i) begin
        plru_q[hit_set_i] <= plru_touch(plru_q[hit_set_i], hit_way_i);
      end
      if (victim_touch_i) begin
        plru_q[victim_set_i] <= plru_touch(plru_q[victim_set_i], victim_way_i);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data macros and parity
  // --------------------------------------------------------------------------

  logic [WordsPerHalf-1:0] fill_parity;

  assign fill_parity = word_parity(fill_data_i);

  // A fill write wins its macro, because read data beats cannot be held. The
  // read of that macro is reported lost and the fetch retries.
  for (genvar w = 0; w < IcWays; w++) begin : g_way
    for (genvar h = 0; h < IcHalves; h++) begin : g_half
      logic                       write;
      logic                       read;
      ic_set_t                    address;
      logic    [WordsPerHalf-1:0] parity_data[1];

      assign write = fill_valid_i && (fill_way_i == ic_way_t'(w)) && (fill_half_i == 1'(h));
      assign read = read_valid_i && ((read_half_i == 1'(h)) || read_other_i);
      assign address = write ? fill_set_i : (read_half_i == 1'(h)) ? read_set_i : read_other_set_i;

      assign lost_o[h][w] = read && write;

      flu_ram_sp #(
          .Depth(IcSets),
          .Width(WindowBits)
      ) u_data (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (write || read),
          .we_i   (write),
          .addr_i (address),
          .wdata_i(fill_data_i),
          .rdata_o(data_o[w][h])
      );

      flu_ram_flop #(
          .Depth    (IcSets),
          .Width    (WordsPerHalf),
          .ReadPorts(1)
      ) u_parity (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (write),
          .waddr_i(fill_set_i),
          .wdata_i(fill_parity),
          .raddr_i(parity_set_i[h:h]),
          .rdata_o(parity_data)
      );

      assign parity_o[w][h] = parity_data[0];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `FLU_ASSERT(InstallIntoEmpty_A, install_valid_i |-> !valid_q[install_set_i][install_way_i])
  `FLU_ASSERT(FillIntoEmpty_A, fill_valid_i |-> !valid_q[fill_set_i][fill_way_i])

  for (genvar w = 0; w < IcWays; w++) begin : g_unique
    `FLU_ASSERT(NoDuplicateLine_A,
                install_valid_i && valid_q[install_set_i][w] |->
                g_tag[w].u_tag.mem_q[install_set_i][IcTagWidth-1:0] != install_tag_i)
  end

`ifndef SYNTHESIS
  // No two valid ways of any set hold the same tag
  ic_tag_t stored_tag[IcWays][IcSets];
  logic    duplicate_tag;

  for (genvar w = 0; w < IcWays; w++) begin : g_stored
    for (genvar set = 0; set < IcSets; set++) begin : g_set
      assign stored_tag[w][set] = g_tag[w].u_tag.mem_q[set][IcTagWidth-1:0];
    end
  end

  always_comb begin
    duplicate_tag = 1'b0;
    for (int set = 0; set < IcSets; set++) begin
      for (int a = 0; a < IcWays; a++) begin
        for (int b = a + 1; b < IcWays; b++) begin
          if (valid_q[set][a] && valid_q[set][b] && (stored_tag[a][set] == stored_tag[b][set])) begin
            duplicate_tag = 1'b1;
          end
        end
      end
    end
  end

  `FLU_ASSERT(UniqueTags_A, !duplicate_tag)
`endif

endmodule
