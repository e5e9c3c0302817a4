-f dv/unit/frontend/tb_frontend.f
formal/gx_frontend_props.sv
formal/gx_frontend_bind.sv
