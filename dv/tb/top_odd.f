+define+GX_TB_ODD
-f dv/tb/gx_top_odd.f
-f dv/tb/tb.f
