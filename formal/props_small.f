+define+GX_TB_SMALL
-f rtl/gx_top_small.f
formal/gx_wdrr_props.sv
formal/gx_reuse_props.sv
formal/gx_port_props.sv
formal/gx_migrate_props.sv
formal/gx_props_bind.sv
formal/gx_migrate_bind.sv
-f dv/tb/tb.f
