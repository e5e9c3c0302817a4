rtl/gx_migrate_slot.sv
rtl/gx_copy_buffer.sv
rtl/gx_migrate.sv
