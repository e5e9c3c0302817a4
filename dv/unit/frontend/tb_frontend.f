rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_frontend.f
dv/unit/frontend/tb_frontend_env.sv
dv/unit/frontend/tb_frontend.sv
