-f dv/macros/macros.f
-f dv/unit/remap/gx_remap_large_tb.f
