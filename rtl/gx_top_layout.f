rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_frontend.f
-f rtl/gx_remap.f
-f rtl/gx_chan.f
-f rtl/gx_migrate.f
-f rtl/gx_epoch.f
-f rtl/gx_tracker.f
-f rtl/gx_scanner.f
-f rtl/gx_control.f
rtl/gx_cfg_check.sv
rtl/gx_top.sv
rtl/gx_top_layout.sv
