# ============================================================================
# tools/synth.tcl
# gatesyn synthesis and timing reports of one top
# ============================================================================

# gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS MEMORY_BITS LIB..
# The first library sets the units, so the macro libraries come last.

if {[llength $argv] < 7} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS MEMORY_BITS LIB.."
  exit 2
}
lassign $argv top file_list sdc_file out_dir threads memory_bits
set libraries [lrange $argv 6 end]

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------

# Plain paths only, with // or # comments. Any option in the list stops the
# run, because it would be dropped here.
set sources {}
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
  regsub {(//|#).*$} $line {} line
  foreach word $line {
    if {[string match {[-+]*} $word]} {
      puts stderr "synth: option in $file_list not supported: $word"
      exit 2
    }
    lappend sources $word
  }
}
close $channel
if {[llength $sources] == 0} {
  puts stderr "synth: $file_list lists no sources"
  exit 2
}

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------

set_thread_count $threads
foreach library $libraries {
  read_liberty $library
}

# Same cells as the platform allows in layout
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_reset_inputs rst_ni
set_memory_limit $memory_bits
read_rtl -top $top -include rtl {*}$sources
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# The stages guide the equivalence search of the layout flow, which has no
# answer on the larger units without them
file mkdir $out_dir
synthesize -stages $out_dir/stages

write_netlist $out_dir/$top.v
report_results                > $out_dir/results.txt
report_cell_usage             > $out_dir/cells.txt
report_memories               > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types            > $out_dir/design_rules.txt

# Setup paths at the given clock, worst first, by kind of start and end
set registers [all_registers]
report_checks -as_given -path_count 20 > $out_dir/timing.txt
report_checks -as_given -path_count 10 -from $registers -to $registers > $out_dir/timing_reg_reg.txt
report_checks -as_given -path_count 10 -from [all_inputs] -to $registers > $out_dir/timing_in_reg.txt
report_checks -as_given -path_count 10 -from $registers -to [all_outputs] > $out_dir/timing_reg_out.txt
report_checks -as_given -path_count 10 -from [all_inputs] -to [all_outputs] > $out_dir/timing_in_out.txt

# Worst path to each register or port, bits of one name taken together
proc base_name {name} {
  regsub {\$.*$} $name {} name
  regsub {/[A-Z]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[]} name
  return $name
}

proc report_groups {out_dir tag args} {
  report_checks -as_given -path_count 20000 -format end {*}$args > $out_dir/endpoints_$tag.txt
  set channel [open $out_dir/endpoints_$tag.txt r]
  set groups {}
  foreach line [split [read $channel] "\n"] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      if {[string trim $line] ne ""} {
        puts stderr "synth: unparsed line in endpoints_$tag.txt: $line"
        exit 1
      }
      continue
    }
    set key "[base_name $start] -> [base_name $end]"
    if {![dict exists $groups $key]} {
      dict set groups $key [list $slack $start $end]
    }
  }
  close $channel

  set channel [open $out_dir/worst_groups_$tag.txt w]
  dict for {key value} $groups {
    lassign $value slack start end
    puts $channel [format "%10.1f  %s  (%s -> %s)" $slack $key $start $end]
  }
  close $channel

  # Full path of the ten worst groups
  set paths_file $out_dir/worst_paths_$tag.txt
  file delete $paths_file
  set shown 0
  dict for {key value} $groups {
    if {$shown == 10} {
      break
    }
    lassign $value slack start end
    set end_pins [get_pins -quiet $end]
    if {[llength $end_pins] == 0} {
      set end_pins [get_ports -quiet $end]
    }
    if {[llength $end_pins] == 0} {
      puts stderr "synth: endpoint not found: $end"
      exit 1
    }
    report_checks -as_given {*}$args -to $end_pins >> $paths_file
    incr shown
  }
}

report_groups $out_dir all
report_groups $out_dir from_reg -from $registers

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

set channel [open $out_dir/results.txt r]
set results [read $channel]
close $channel
if {![regexp -line {^cells (\d+)} $results -> cells] ||
    ![regexp -line {^area ([0-9.]+)} $results -> area]} {
  puts stderr "synth: cells or area missing from results.txt"
  exit 1
}

set worst [worst_slack -max -as_given]
if {$worst > 1e29} {
  puts stderr "synth: no path is timed"
  exit 1
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "%-28s %s" "top" $top]
puts $summary [format "%-28s %s" "cells" $cells]
puts $summary [format "%-28s %s" "area (um2)" $area]
puts $summary [format "%-28s %.1f" "worst setup slack (ps)" $worst]
puts $summary [format "%-28s %.1f" "total negative slack (ps)" [total_negative_slack -max -as_given]]
close $summary
