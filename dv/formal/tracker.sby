[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 6
cover: mode cover
cover: depth 6
multiclock off

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

# The delta sums are cut to free values, so the order properties hold for
# any sync and overflow decision.
[script]
read_slang --blackboxed-module flu_sp_tracker_sums -DFLU_FORMAL -Irtl -Idv/formal --top flu_sp_tracker rtl/flu_pkg.sv rtl/flu_uop_cache_pkg.sv rtl/flu_sp_tracker_sums.sv rtl/flu_sp_tracker.sv dv/formal/flu_tracker_props.sv dv/formal/flu_tracker_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_tracker.sv
hierarchy -top flu_sp_tracker
proc
cutpoint -blackbox
setundef -undriven -anyseq
prep -top flu_sp_tracker
flatten

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_uop_cache_pkg.sv rtl/flu_uop_cache_pkg.sv
rtl/flu_sp_tracker_sums.sv rtl/flu_sp_tracker_sums.sv
rtl/flu_sp_tracker.sv rtl/flu_sp_tracker.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_tracker_props.sv dv/formal/flu_tracker_props.sv
dv/formal/flu_tracker_bind.sv dv/formal/flu_tracker_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_tracker.sv dv/formal/flu_formal_reset_bind_tracker.sv
