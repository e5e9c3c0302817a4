rtl/gx_fifo.sv
rtl/gx_credit.sv
rtl/gx_rr_arb.sv
rtl/gx_wrr_arb.sv
rtl/gx_rate_tier.sv
rtl/gx_lfsr.sv
rtl/gx_ram_1p.sv
rtl/gx_ram_1r1w.sv
