// ============================================================================
// flu_decoder_bind.sv
// Attaches the decoder property to every decoder
// ============================================================================

bind flu_decoder flu_decoder_props u_decoder_props (.*);
