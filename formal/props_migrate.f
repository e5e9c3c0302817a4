-f dv/unit/migrate/tb_migrate.f
formal/gx_migrate_props.sv
formal/gx_migrate_bind.sv
