# ============================================================================
# tools/pnr_ports.tcl
# Aligns the port clock with the clock tree in laypnr
# ============================================================================

# Kept in the design database, so every later step follows the tree
if {[llength [get_clocks -quiet clk_ports]] > 0} {
  align_virtual_clocks -follow clk_ports
  puts "flu: clk_ports follows the clock tree"
}
