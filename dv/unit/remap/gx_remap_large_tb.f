-f dv/unit/remap/gx_remap_tb.f
dv/unit/remap/gx_remap_large_tb.sv
