-f rtl/gx_lib.f
rtl/gx_chan_wdrr.sv
dv/unit/rate/gx_rate_tier_tb.sv
