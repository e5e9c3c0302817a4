rtl/gx_pkg.sv
-f rtl/gx_lib.f
-f rtl/gx_migrate.f
dv/unit/migrate/tb_migrate_bench.sv
dv/unit/migrate/tb_migrate.sv
dv/unit/migrate/tb_migrate_small.sv
