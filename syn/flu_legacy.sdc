# ============================================================================
# flu_legacy.sdc
# Port budgets of the legacy-path units built alone
# ============================================================================

# The units of the legacy path pass their late signals to each other within
# one cycle, so a unit built alone with the block's port budgets of flu.sdc
# never sees its real critical paths. These budgets place each such port at
# the time at which its neighbour delivers or needs it in the whole block.
# Times are in picoseconds.

source syn/flu.sdc

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------

set register_out    100
set entry_read     1100
set fused_group    1200
set sequencer_ready 2000

# ----------------------------------------------------------------------------
# Ports by unit
# ----------------------------------------------------------------------------

proc unit_has {port} {
  return [expr {[llength [get_ports -quiet $port]] > 0}]
}

proc budget_in {pattern delay} {
  set_input_delay -max $delay -clock clk [get_ports $pattern]
}

proc budget_out {pattern required} {
  set_output_delay -max [expr {$::clock_period - $required}] -clock clk [get_ports $pattern]
}

# Aligner: the FTQ entry read arrives through the FTQ's entry select
if {[unit_has align_info_i*]} {
  budget_in {align_info_i*} $entry_read
}

# Decode: slots from the aligner's register, ready after fusion and the
# sequencer
if {[unit_has slot_i*] && [unit_has dec_ready_i]} {
  budget_in {slot_i* slot_valid_i*} $register_out
  budget_in {dec_ready_i} $sequencer_ready
}

# Fusion: the decode stage register in, the sequencer behind the output
if {[unit_has fuse_suppress_i]} {
  budget_in {dec_i* dec_valid_i*} $register_out
  budget_in {dec_ready_i} $sequencer_ready
  budget_out {dec_o* dec_valid_o*} $fused_group
  budget_out {dec_ready_o} $clock_period
}

# Sequencer: the fused group, with its ready due back at decode
if {[unit_has uq_ready_i]} {
  budget_in {dec_i* dec_valid_i*} $fused_group
  budget_out {dec_ready_o} $sequencer_ready
}
