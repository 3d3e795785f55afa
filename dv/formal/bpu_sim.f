-f dv/unit/bpu/files.f
dv/formal/flu_bpu_props.sv
dv/formal/flu_bpu_bind.sv
