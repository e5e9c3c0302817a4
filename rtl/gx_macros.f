rtl/gx_macro_1r1w.sv
rtl/gx_macro_1p.sv
rtl/gx_ram_1r1w_macro.sv
rtl/gx_ram_1p_macro.sv
