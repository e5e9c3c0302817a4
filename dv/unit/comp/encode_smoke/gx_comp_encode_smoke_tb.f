-f rtl/gx_comp_encode.f
dv/unit/comp/encode_smoke/gx_comp_encode_smoke_tb.sv
