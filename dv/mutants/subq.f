rtl/gx_chan_subq.sv
rtl/gx_chan_subq_bank.sv
