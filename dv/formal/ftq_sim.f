rtl/flu_pkg.sv
rtl/flu_ftq_pkg.sv
rtl/flu_uop_cache_pkg.sv
rtl/flu_uop_queue_pkg.sv
rtl/flu_ftq_store.sv
rtl/flu_ftq_fetch.sv
rtl/flu_ftq_path.sv
rtl/flu_ftq_loop.sv
rtl/flu_ftq_cut.sv
rtl/flu_ftq_flush.sv
rtl/flu_ftq_tail.sv
rtl/flu_ftq_train.sv
rtl/flu_ftq.sv
dv/formal/flu_ftq_props.sv
dv/formal/flu_ftq_bind.sv
dv/unit/ftq/tb_ftq.sv
