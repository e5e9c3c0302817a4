-f rtl/gx_lib.f
dv/unit/lib/gx_fifo_tb.sv
