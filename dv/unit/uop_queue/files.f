rtl/flu_pkg.sv
rtl/flu_ram_flop.sv
rtl/flu_uop_queue_pkg.sv
rtl/flu_uop_queue_table.sv
rtl/flu_uop_queue_stream.sv
rtl/flu_uop_queue_replay.sv
rtl/flu_uop_queue_xfer.sv
rtl/flu_uop_queue_loop.sv
rtl/flu_uop_queue.sv
dv/unit/uop_queue/tb_uop_queue.sv
