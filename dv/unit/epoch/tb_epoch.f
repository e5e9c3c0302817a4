rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_epoch.f
dv/unit/epoch/tb_epoch_memory.sv
dv/unit/epoch/tb_epoch_bench.sv
dv/unit/epoch/tb_epoch.sv
dv/unit/epoch/tb_epoch_small.sv
dv/unit/epoch/tb_epoch_layout.sv
