[tasks]
lock_prove
cover

[options]
lock_prove: mode prove
cover: mode cover
cover: depth 12
multiclock off

[engines]
lock_prove: abc pdr
cover: smtbmc bitwuzla

# The loop-buffer control is taken alone with every input free. Its detection
# front end, its replay unit and its table of locked entries are cut, so
# their outputs are free as well, because the lock timing must hold whatever
# they report. The uop queue
# passes its lock, active and flush signals through.
[script]
read_slang --blackboxed-module flu_uop_queue_xfer --blackboxed-module flu_uop_queue_replay --blackboxed-module flu_uop_queue_table -DFLU_FORMAL -Irtl -Idv/formal --top flu_uop_queue_loop rtl/flu_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_uop_queue_xfer.sv rtl/flu_uop_queue_stream.sv rtl/flu_uop_queue_replay.sv rtl/flu_uop_queue_table.sv rtl/flu_uop_queue_loop.sv dv/formal/flu_uq_lock_props.sv dv/formal/flu_uq_lock_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_uq.sv
hierarchy -top flu_uop_queue_loop
proc
cutpoint -blackbox
setundef -undriven -anyseq
prep -top flu_uop_queue_loop
flatten
opt_clean

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_uop_queue_pkg.sv rtl/flu_uop_queue_pkg.sv
rtl/flu_uop_queue_xfer.sv rtl/flu_uop_queue_xfer.sv
rtl/flu_uop_queue_stream.sv rtl/flu_uop_queue_stream.sv
rtl/flu_uop_queue_replay.sv rtl/flu_uop_queue_replay.sv
rtl/flu_uop_queue_table.sv rtl/flu_uop_queue_table.sv
rtl/flu_uop_queue_loop.sv rtl/flu_uop_queue_loop.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_uq_lock_props.sv dv/formal/flu_uq_lock_props.sv
dv/formal/flu_uq_lock_bind.sv dv/formal/flu_uq_lock_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_uq.sv dv/formal/flu_formal_reset_bind_uq.sv
