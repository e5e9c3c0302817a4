-f rtl/gx_lib.f
dv/unit/lib/gx_credit_tb.sv
