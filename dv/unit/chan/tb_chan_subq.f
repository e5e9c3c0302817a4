-f dv/unit/chan/tb_chan_common.f
dv/unit/chan/tb_chan_subq.sv
