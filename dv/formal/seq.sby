[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 10
multiclock off

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

# The sequencer is taken as the top level connects it, without its output
# stage. The vtype tracker is cut to free values, so the properties hold for
# any vtype, tag and return.
[script]
read_slang --blackboxed-module flu_seq_vtype -G OutputStage=0 -DFLU_FORMAL -Irtl -Idv/formal --top flu_sequencer rtl/flu_pkg.sv rtl/flu_seq_pkg.sv rtl/flu_seq_rom.sv rtl/flu_seq_step.sv rtl/flu_seq_desc.sv rtl/flu_seq_crack.sv rtl/flu_seq_vtype.sv rtl/flu_sequencer.sv dv/formal/flu_seq_props.sv dv/formal/flu_seq_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_seq.sv
hierarchy -top flu_sequencer
proc
cutpoint -blackbox
setundef -undriven -anyseq
prep -top flu_sequencer
flatten

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_seq_pkg.sv rtl/flu_seq_pkg.sv
rtl/flu_seq_rom.sv rtl/flu_seq_rom.sv
rtl/flu_seq_step.sv rtl/flu_seq_step.sv
rtl/flu_seq_desc.sv rtl/flu_seq_desc.sv
rtl/flu_seq_crack.sv rtl/flu_seq_crack.sv
rtl/flu_seq_vtype.sv rtl/flu_seq_vtype.sv
rtl/flu_sequencer.sv rtl/flu_sequencer.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_seq_props.sv dv/formal/flu_seq_props.sv
dv/formal/flu_seq_bind.sv dv/formal/flu_seq_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_seq.sv dv/formal/flu_formal_reset_bind_seq.sv
