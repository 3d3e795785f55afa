-f dv/top/files.f
dv/formal/flu_ftq_props.sv
dv/formal/flu_ftq_bind.sv
dv/formal/flu_bpu_props.sv
dv/formal/flu_bpu_bind.sv
