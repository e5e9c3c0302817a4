-f rtl/gx_top_small.f
dv/tb/gx_tb_cfg_pkg.sv
dv/tb/gx_top_odd.sv
