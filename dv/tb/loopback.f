+define+GX_TB_LOOPBACK
rtl/gx_pkg.sv
-f dv/tb/tb.f
dv/tb/gx_tb_loopback.sv
