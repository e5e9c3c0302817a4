rtl/gx_pkg.sv
rtl/gx_comp_decode.sv
syn/gx_comp_decode_timing.sv
