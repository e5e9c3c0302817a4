rtl/gx_comp_encode_delta.sv
rtl/gx_comp_encode.sv
rtl/gx_comp_decode.sv
