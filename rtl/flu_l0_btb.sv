// ============================================================================
// flu_l0_btb.sv
// Fully associative taken-branch buffer for zero-bubble prediction
// ============================================================================

module flu_l0_btb
  import flu_pkg::*;
  import flu_bpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup of three consecutive windows, from the running or restart PC
    input  logic                           lookup_enable_i,
    input  window_addr_t                   lookup_window_i,
    input  parcel_t                        lookup_start_i,
    input  logic                           lookup_stale_i,
    input  logic                           restart_i,
    input  window_addr_t                   restart_window_i,
    input  parcel_t                        restart_start_i,
    input  logic                           restart_stale_i,
    output logic                           hit_o,
    output logic         [WinIdxWidth-1:0] hit_window_o,
    output parcel_t                        hit_parcel_o,
    output cf_type_e                       hit_cf_o,
    output vaddr_t                         hit_target_o,

    // Removal of a branch no longer predicted taken
    input logic         inval_valid_i,
    input window_addr_t inval_window_i,
    input parcel_t      inval_parcel_i,

    // Install or refresh of a taken branch
    input logic         install_valid_i,
    input window_addr_t install_window_i,
    input parcel_t      install_parcel_i,
    input cf_type_e     install_cf_i,
    input vaddr_t       install_target_i
);

  `include "flu_assert.svh"

  localparam int unsigned Entries = L0BtbEntries;

  logic      [    Entries-1:0] valid_q;
  logic      [    Entries-1:0] valid_d;
  l0_entry_t                   entry_q     [    Entries];
  logic      [ L0IdxWidth-1:0] victim_q;
  logic      [ L0IdxWidth-1:0] victim_d;

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------

  logic      [ L0TagWidth-1:0] entry_tag   [PredWindows][Entries];
  logic      [    Entries-1:0] match       [PredWindows];
  logic      [    Entries-1:0] first       [PredWindows];
  logic      [    Entries-1:0] earlier     [Entries];
  logic      [PredWindows-1:0] window_hit;
  logic      [PredWindows-1:0] window_pick;
  logic      [    Entries-1:0] select;

  // Each entry's tag is kept moved back by each window number, written at
  // install, so that neither the looked-up PC nor the entry passes an adder
  // before the compare.
  logic [L0TagWidth-1:0] moved_tag_q[PredWindows-1][Entries];

  for (genvar window = 0; window < PredWindows; window++) begin : g_entry_tag
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      if (window == 0) begin : g_own
        assign entry_tag[window][entry] = entry_q[entry].tag;
      end else begin : g_moved
        assign entry_tag[window][entry] = moved_tag_q[window-1][entry];
      end
    end
  end

  // Parcel order of every pair of entries, from registers alone, so that the
  // first hit of a window is found by one AND-OR after the match. Equal
  // parcels are ordered by index.
  for (genvar entry = 0; entry < Entries; entry++) begin : g_order
    for (genvar other = 0; other < Entries; other++) begin : g_other
      if (other < entry) begin : g_below
        assign earlier[entry][other] = (entry_q[other].parcel <= entry_q[entry].parcel);
      end else begin : g_above
        assign earlier[entry][other] = (entry_q[other].parcel < entry_q[entry].parcel);
      end
    end
  end

  // Both PCs are compared and the restart picks the result, so that the
  // restart valid, a late input, skips the tag compare. A stale start parcel
  // takes no entry at that parcel.
  for (genvar window = 0; window < PredWindows; window++) begin : g_lookup
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      logic run_match;
      logic restart_match;

      assign run_match = (entry_tag[window][entry] == lookup_window_i[L0TagWidth-1:0])
          && ((window != 0) || in_group(entry_q[entry].parcel, lookup_start_i, lookup_stale_i));
      assign restart_match = (entry_tag[window][entry] == restart_window_i[L0TagWidth-1:0])
          && ((window != 0) || in_group(entry_q[entry].parcel, restart_start_i, restart_stale_i));
      assign match[window][entry] = valid_q[entry] && lookup_enable_i
          && (restart_i ? restart_match : run_match);
      assign first[window][entry] = match[window][entry]
          && !(|(match[window] & earlier[entry]));
    end

    assign window_hit[window] = |match[window];
  end

  // First window with a hit, then its first entry
  always_comb begin
    logic found;
    found = 1'b0;
    for (int window = 0; window < PredWindows; window++) begin
      window_pick[window] = window_hit[window] && !found;
      found               = found || window_hit[window];
    end
  end

  always_comb begin
    hit_window_o = '0;
    select       = '0;
    for (int window = 0; window < PredWindows; window++) begin
      hit_window_o = hit_window_o | ({WinIdxWidth{window_pick[window]}} & WinIdxWidth'(window));
      select       = select | ({Entries{window_pick[window]}} & first[window]);
    end
  end

  assign hit_o = |window_hit;

  always_comb begin
    logic [TargetWidth-1:0] target;
    logic [            2:0] cf;
    parcel_t                parcel;
    target = '0;
    cf     = '0;
    parcel = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      target = target | ({TargetWidth{select[entry]}} & entry_q[entry].target);
      cf     = cf | ({3{select[entry]}} & entry_q[entry].cf);
      parcel = parcel | ({ParcelWidth{select[entry]}} & entry_q[entry].parcel);
    end
    hit_target_o = target_to_vaddr(target);
    hit_cf_o     = cf_type_e'(cf);
    hit_parcel_o = parcel;
  end

  // --------------------------------------------------------------------------
  // Write
  // --------------------------------------------------------------------------

  logic [   Entries-1:0] inval_match;
  logic [   Entries-1:0] install_match;
  logic [L0IdxWidth-1:0] install_index;
  logic                  install_hit;
  logic                  free_found;
  logic [L0IdxWidth-1:0] free_index;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_cam
    assign inval_match[entry] = valid_q[entry]
        && (entry_q[entry].tag == inval_window_i[L0TagWidth-1:0])
        && (entry_q[entry].parcel == inval_parcel_i);
    assign install_match[entry] = valid_q[entry]
        && (entry_q[entry].tag == install_window_i[L0TagWidth-1:0])
        && (entry_q[entry].parcel == install_parcel_i);
  end

  always_comb begin
    install_hit   = 1'b0;
    install_index = '0;
    free_found    = 1'b0;
    free_index    = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (install_match[entry]) begin
        install_hit   = 1'b1;
        install_index = L0IdxWidth'(entry);
      end
      if (!valid_q[entry]) begin
        free_found = 1'b1;
        free_index = L0IdxWidth'(entry);
      end
    end
    if (!install_hit) begin
      install_index = free_found ? free_index : victim_q;
    end
  end

  always_comb begin
    valid_d  = valid_q;
    victim_d = victim_q;
    if (inval_valid_i) begin
      valid_d = valid_q & ~inval_match;
    end
    if (install_valid_i) begin
      valid_d[install_index] = 1'b1;
      if (!install_hit && !free_found) begin
        victim_d = victim_q + 1'b1;
      end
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
    if (install_valid_i) begin
      entry_q[install_index] <= '{
          tag: install_window_i[L0TagWidth-1:0],
          parcel: install_parcel_i,
          cf: install_cf_i,
          target: install_target_i[VaWidth-1:1]
      };
      for (int window = 1; window < PredWindows; window++) begin
        moved_tag_q[window-1][install_index] <= install_window_i[L0TagWidth-1:0]
            - L0TagWidth'(window);
      end
    end
  end

  // Tags hold only the low window bits, and BP1 corrects an alias
  logic unused_window;
  assign unused_window = ^{lookup_window_i[WindowAddrWidth-1:L0TagWidth],
                           restart_window_i[WindowAddrWidth-1:L0TagWidth],
                           inval_window_i[WindowAddrWidth-1:L0TagWidth],
                           install_window_i[WindowAddrWidth-1:L0TagWidth],
                           install_target_i[0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar window = 1; window < PredWindows; window++) begin : g_moved_check
    for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
      `FLU_ASSERT(MovedTag_A, valid_q[entry] |->
                  (entry_tag[window][entry] == entry_q[entry].tag - L0TagWidth'(window)))
    end
  end

  `FLU_ASSERT(SelectOneHot_A, $onehot0(select))
  `FLU_ASSERT(HitSelects_A, hit_o == (select != '0))
  `FLU_ASSERT(NoDuplicate_A, $onehot0(install_match))
  `FLU_ASSERT(InstallKnown_A, install_valid_i |-> !$isunknown({install_window_i, install_parcel_i,
                                                               install_target_i}))

endmodule
