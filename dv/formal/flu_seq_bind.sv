// ============================================================================
// flu_seq_bind.sv
// Attaches the order and count properties to every sequencer
// ============================================================================

bind flu_sequencer flu_seq_props u_seq_props (
    .*,
    .engine_pos  (u_crack.state_q.pos),
    .engine_total(u_crack.total)
);
