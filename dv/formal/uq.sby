[tasks]
lock_prove

[options]
mode prove
multiclock off

[engines]
abc pdr

# The loop-buffer control is taken alone, with every input free, and its
# tables are cut to free values, since the lock timing must hold for any
# contents. The uop queue passes its lock, active and flush signals through.
[script]
read_slang -DFLU_FORMAL -Irtl -Idv/formal --top flu_uop_queue_loop rtl/flu_pkg.sv rtl/flu_uop_queue_pkg.sv rtl/flu_uop_queue_stream.sv rtl/flu_uop_queue_replay.sv rtl/flu_uop_queue_xfer.sv rtl/flu_uop_queue_loop.sv dv/formal/flu_uq_lock_props.sv dv/formal/flu_uq_lock_bind.sv dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset_bind_uq.sv
prep -top flu_uop_queue_loop
memory_collect
delete t:$mem_v2
setundef -undriven -anyseq
flatten
opt_clean

[files]
rtl/flu_assert.svh rtl/flu_assert.svh
rtl/flu_pkg.sv rtl/flu_pkg.sv
rtl/flu_uop_queue_pkg.sv rtl/flu_uop_queue_pkg.sv
rtl/flu_uop_queue_stream.sv rtl/flu_uop_queue_stream.sv
rtl/flu_uop_queue_replay.sv rtl/flu_uop_queue_replay.sv
rtl/flu_uop_queue_xfer.sv rtl/flu_uop_queue_xfer.sv
rtl/flu_uop_queue_loop.sv rtl/flu_uop_queue_loop.sv
dv/formal/flu_formal.svh dv/formal/flu_formal.svh
dv/formal/flu_uq_lock_props.sv dv/formal/flu_uq_lock_props.sv
dv/formal/flu_uq_lock_bind.sv dv/formal/flu_uq_lock_bind.sv
dv/formal/flu_formal_reset.sv dv/formal/flu_formal_reset.sv
dv/formal/flu_formal_reset_bind_uq.sv dv/formal/flu_formal_reset_bind_uq.sv
