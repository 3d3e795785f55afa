# ============================================================================
# layout_report.tcl
# Sign-off figures of the routed design
# ============================================================================

# Written after extraction of the routed design, one figure a line, for the
# report reader. Setup and hold are read at both corners.

set report_file $::env(REPORTS_DIR)/flu_signoff.rpt
set channel [open $report_file w]

proc put_figure {channel name value} {
  puts $channel [format "%-24s %s" $name $value]
}

# Timing
foreach corner {WC BC} {
  set suffix [string tolower $corner]
  put_figure $channel setup_wns_$suffix [format "%.1f" [worst_slack -max -corner $corner]]
  put_figure $channel setup_tns_$suffix [format "%.1f" [total_negative_slack -max -corner $corner]]
  put_figure $channel hold_wns_$suffix [format "%.1f" [worst_slack -min -corner $corner]]
  put_figure $channel hold_tns_$suffix [format "%.1f" [total_negative_slack -min -corner $corner]]
}

# Exceptions left in the constraints
set exceptions 0
set sdc_file $::env(RESULTS_DIR)/flu_final_check.sdc
write_sdc $sdc_file
set sdc_channel [open $sdc_file r]
foreach line [split [read $sdc_channel] "\n"] {
  if {[string match "set_false_path*" $line] || [string match "set_multicycle_path*" $line]} {
    incr exceptions
  }
}
close $sdc_channel
put_figure $channel path_exceptions $exceptions

# Area and cells
set block [ord::get_db_block]
set core [$block getCoreArea]
set die [$block getDieArea]
set dbu [$block getDefUnits]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

# Fillers, decaps and taps are left out of the cells and of the utilization
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
put_figure $channel cells $cells
put_figure $channel macros $macros
put_figure $channel cell_area_um2 [format "%.1f" $cell_area]
put_figure $channel core_area_um2 [format "%.1f" $core_area]
put_figure $channel die_area_um2 [format "%.1f" $die_area]
put_figure $channel utilization_pct [format "%.1f" [expr {100.0 * $cell_area / $core_area}]]
close $channel
puts "flu: sign-off figures in $report_file"
