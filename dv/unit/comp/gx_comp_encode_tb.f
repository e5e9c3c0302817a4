-f rtl/gx_comp_encode.f
dv/tb/gx_check_pkg.sv
dv/model/gx_comp_model.sv
dv/unit/comp/gx_comp_lines_pkg.sv
dv/unit/comp/gx_comp_encode_tb.sv
