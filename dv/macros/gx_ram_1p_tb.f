-f dv/macros/macros.f
-f dv/unit/lib/gx_ram_1p_tb.f
