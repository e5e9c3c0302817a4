--timescale 1ns/1ps
rtl/gx_pkg.sv
dv/tb/gx_check_pkg.sv
dv/tb/gx_reset_x_tb.sv
-f dv/macros/models.f
