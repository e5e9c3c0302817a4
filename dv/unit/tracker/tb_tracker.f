rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_tracker.f
dv/unit/tracker/tb_tracker_model.sv
dv/unit/tracker/tb_tracker_bench.sv
dv/unit/tracker/tb_tracker.sv
dv/unit/tracker/tb_tracker_small.sv
