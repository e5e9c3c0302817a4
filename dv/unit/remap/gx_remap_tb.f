+incdir+dv/unit/remap
rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_remap.f
dv/unit/remap/gx_remap_tb.sv
