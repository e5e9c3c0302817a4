rtl/gx_share_limiter.sv
dv/unit/limiter/tb_share_limiter.sv
