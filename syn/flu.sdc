# ============================================================================
# flu.sdc
# Clock and port constraints of Fluela-IFU
# ============================================================================

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries, which synthesis and the router take from the first library.

# ----------------------------------------------------------------------------
# Clock and port budgets
# ----------------------------------------------------------------------------

set clock_period        2500
set input_delay_max      500
set input_delay_min       50
set output_delay_max     500
set output_delay_min       0
set port_load            2.0

create_clock -name clk -period $clock_period [get_ports clk_i]

# A unit's neighbours sit behind the same clock tree, so layout times the
# ports against a virtual clock that the router aligns with the tree, to
# avoid padding every input for hold against an ideal edge. Synthesis, with
# an ideal clock, times them against clk as before.
if {[info exists ::env(FLU_VIRTUAL_PORTS)] && $::env(FLU_VIRTUAL_PORTS) == 1} {
  create_clock -name clk_ports -period $clock_period
  set port_clock clk_ports
} else {
  set port_clock clk
}

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock $port_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock $port_clock $data_inputs
set_output_delay -max $output_delay_max -clock $port_clock [all_outputs]
set_output_delay -min $output_delay_min -clock $port_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# The asynchronous reset net has no buffer tree until placement, so its
# recovery and removal checks are cut before then and only data pins are
# timed. Layout sets FLU_TIME_RESET=1 once the tree is built.
if {![info exists ::env(FLU_TIME_RESET)] || $::env(FLU_TIME_RESET) == 0} {
  set_false_path -to [all_registers -async_pins]
}
