+define+GX_TB_SMALL
-f dv/tb/loopback.f
