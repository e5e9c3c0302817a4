-f dv/macros/macros.f
-f dv/unit/lib/gx_ram_1r1w_tb.f
