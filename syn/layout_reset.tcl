# ============================================================================
# layout_reset.tcl
# Times the buffered reset net before the clock tree
# ============================================================================

# Placement has buffered the reset net by now, so the cut of flu.sdc on the
# recovery and removal checks is taken back and every later step, and the
# sign-off, times the reset.
set ::env(FLU_TIME_RESET) 1
unset_path_exceptions -to [all_registers -async_pins]

set reset_net [get_nets -of_objects [get_ports rst_ni]]
set reset_loads [llength [get_pins -of_objects $reset_net -filter "direction == input"]]
puts "flu: reset timed from here, rst_ni drives $reset_loads pins"
