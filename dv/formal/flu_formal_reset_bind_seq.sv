// ============================================================================
// flu_formal_reset_bind_seq.sv
// Attaches the proof reset to the sequencer
// ============================================================================

bind flu_sequencer flu_formal_reset u_formal_reset (.*);
