-f dv/top/files.f
dv/formal/flu_ftq_props.sv
dv/formal/flu_ftq_bind.sv
dv/formal/flu_bpu_props.sv
dv/formal/flu_bpu_bind.sv
dv/formal/flu_icache_props.sv
dv/formal/flu_icache_bind.sv
dv/formal/flu_icache_order_props.sv
dv/formal/flu_icache_order_bind.sv
dv/formal/flu_trim_props.sv
dv/formal/flu_trim_bind.sv
dv/formal/flu_trim_order_props.sv
dv/formal/flu_trim_order_bind.sv
dv/formal/flu_decoder_props.sv
dv/formal/flu_decoder_bind.sv
dv/formal/flu_decode_props.sv
dv/formal/flu_decode_bind.sv
dv/formal/flu_fusion_props.sv
dv/formal/flu_fusion_bind.sv
dv/formal/flu_seq_props.sv
dv/formal/flu_seq_bind.sv
dv/formal/flu_merge_props.sv
dv/formal/flu_merge_bind.sv
dv/formal/flu_uq_lock_props.sv
dv/formal/flu_uq_lock_bind.sv
dv/formal/flu_tracker_props.sv
dv/formal/flu_tracker_bind.sv
