-f dv/macros/macros.f
-f dv/unit/chan/tb_chan_subq.f
