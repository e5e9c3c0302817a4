-f rtl/gx_top_large.f
--timescale 1ns/1ps
-f dv/tb/bench.f
dv/unit/copyrate/gx_test_copy_rate.sv
dv/unit/copyrate/gx_tests.sv
