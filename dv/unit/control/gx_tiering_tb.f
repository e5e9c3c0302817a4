rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_control.f
dv/unit/control/gx_control_tracker.sv
dv/unit/control/gx_control_scanner.sv
dv/unit/control/gx_tiering_tb.sv
