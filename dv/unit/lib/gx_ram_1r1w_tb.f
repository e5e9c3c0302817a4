-f rtl/gx_lib.f
dv/unit/lib/gx_ram_1r1w_tb.sv
