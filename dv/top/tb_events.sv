// ============================================================================
// tb_events.sv
// Event line counters
// ============================================================================

module tb_events
  import flu_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  logic   enable_i,
  input  logic   lookups_off_i,
  input  logic   stepped_i,
  input  logic   lookups_on_i,
  input  event_t events_i
);

  longint unsigned cycles;
  longint unsigned uops_uop_cache;
  longint unsigned uops_decoder;
  longint unsigned uops_rom;
  longint unsigned uops_loop;
  longint unsigned rename_empty_slots;
  longint unsigned icache_miss;
  longint unsigned itlb_miss;
  longint unsigned uop_cache_miss;
  longint unsigned path_switch;
  longint unsigned tag_parity_error;
  longint unsigned data_parity_error;
  longint unsigned bp1_override;
  longint unsigned bp2_override;
  longint unsigned decode_redirect;
  longint unsigned backend_redirect;

  // Counts of the cycles that the testbench marks as a stretch with
  // uop-cache lookups off, with single-step in force, or with lookups on
  longint unsigned off_cycles;
  longint unsigned off_uop_cache_miss;
  longint unsigned off_uops_uop_cache;
  longint unsigned step_cycles;
  longint unsigned step_uop_cache_miss;
  longint unsigned step_uops_uop_cache;
  longint unsigned step_uops_loop;
  longint unsigned on_cycles;
  longint unsigned on_uop_cache_miss;
  longint unsigned on_uops_uop_cache;

  function automatic void clear();
    cycles             = 0;
    uops_uop_cache     = 0;
    uops_decoder       = 0;
    uops_rom           = 0;
    uops_loop          = 0;
    rename_empty_slots = 0;
    icache_miss        = 0;
    itlb_miss          = 0;
    uop_cache_miss     = 0;
    path_switch        = 0;
    tag_parity_error   = 0;
    data_parity_error  = 0;
    bp1_override       = 0;
    bp2_override       = 0;
    decode_redirect    = 0;
    backend_redirect   = 0;
    off_cycles          = 0;
    off_uop_cache_miss  = 0;
    off_uops_uop_cache  = 0;
    step_cycles         = 0;
    step_uop_cache_miss = 0;
    step_uops_uop_cache = 0;
    step_uops_loop      = 0;
    on_cycles           = 0;
    on_uop_cache_miss   = 0;
    on_uops_uop_cache   = 0;
  endfunction

  initial clear();

  always @(posedge clk_i) begin
    if (rst_ni && enable_i && !$isunknown(events_i)) begin
      cycles++;
      uops_uop_cache     += events_i.uops_uop_cache;
      uops_decoder       += events_i.uops_decoder;
      uops_rom           += events_i.uops_rom;
      uops_loop          += events_i.uops_loop;
      rename_empty_slots += events_i.rename_empty_slots;
      icache_miss        += events_i.icache_miss;
      itlb_miss          += events_i.itlb_miss;
      uop_cache_miss     += events_i.uop_cache_miss;
      path_switch        += events_i.path_switch;
      tag_parity_error   += events_i.tag_parity_error;
      data_parity_error  += events_i.data_parity_error;
      bp1_override       += events_i.bp1_override;
      bp2_override       += events_i.bp2_override;
      decode_redirect    += events_i.decode_redirect;
      backend_redirect   += events_i.backend_redirect;

      // Stretches
      if (lookups_off_i) begin
        off_cycles++;
        off_uop_cache_miss += events_i.uop_cache_miss;
        off_uops_uop_cache += events_i.uops_uop_cache;
      end
      if (stepped_i) begin
        step_cycles++;
        step_uop_cache_miss += events_i.uop_cache_miss;
        step_uops_uop_cache += events_i.uops_uop_cache;
        step_uops_loop      += events_i.uops_loop;
      end
      if (lookups_on_i) begin
        on_cycles++;
        on_uop_cache_miss += events_i.uop_cache_miss;
        on_uops_uop_cache += events_i.uops_uop_cache;
      end
    end
  end

  events_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(events_i))
    else $error("events: unknown value on the event lines");

  function automatic void report();
    $display("events: cycles %0d uop_cache %0d decoder %0d rom %0d loop %0d empty_slots %0d",
             cycles, uops_uop_cache, uops_decoder, uops_rom, uops_loop, rename_empty_slots);
    $display("events: icache_miss %0d itlb_miss %0d uop_cache_miss %0d path_switch %0d",
             icache_miss, itlb_miss, uop_cache_miss, path_switch);
    $display("events: bp1 %0d bp2 %0d decode_redirect %0d backend_redirect %0d parity %0d/%0d",
             bp1_override, bp2_override, decode_redirect, backend_redirect,
             tag_parity_error, data_parity_error);
    $display("events: lookups off %0d cycles, uop_cache_miss %0d uop_cache %0d",
             off_cycles, off_uop_cache_miss, off_uops_uop_cache);
    $display("events: single-step %0d cycles, uop_cache_miss %0d uop_cache %0d loop %0d",
             step_cycles, step_uop_cache_miss, step_uops_uop_cache, step_uops_loop);
    $display("events: lookups on %0d cycles, uop_cache_miss %0d uop_cache %0d",
             on_cycles, on_uop_cache_miss, on_uops_uop_cache);
  endfunction

endmodule
