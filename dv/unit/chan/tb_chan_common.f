+incdir+dv/unit/chan
rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_chan.f
dv/unit/chan/tb_chan_pkg.sv
dv/unit/chan/tb_chan_mem.sv
