rtl/gx_pkg.sv
rtl/gx_comp_decode.sv
dv/tb/gx_check_pkg.sv
dv/model/gx_comp_model.sv
dv/unit/comp/gx_comp_lines_pkg.sv
dv/unit/comp/gx_comp_decode_tb.sv
