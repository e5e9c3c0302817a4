+define+GX_TB_LAYOUT
-f rtl/gx_top_layout.f
-f dv/tb/tb.f
