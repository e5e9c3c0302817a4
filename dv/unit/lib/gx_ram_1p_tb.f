-f rtl/gx_lib.f
dv/unit/lib/gx_ram_1p_tb.sv
