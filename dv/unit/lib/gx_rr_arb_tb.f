-f rtl/gx_lib.f
dv/unit/lib/gx_rr_arb_tb.sv
