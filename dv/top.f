-f rtl/gx_top_large.f
-f dv/tb/tb.f
