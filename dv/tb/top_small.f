+define+GX_TB_SMALL
-f rtl/gx_top_small.f
-f dv/tb/tb.f
