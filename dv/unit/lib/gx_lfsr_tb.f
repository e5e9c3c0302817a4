-f rtl/gx_lib.f
dv/unit/lib/gx_lfsr_tb.sv
