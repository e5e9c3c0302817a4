-f rtl/gx_lib.f
dv/unit/lib/gx_wrr_arb_tb.sv
