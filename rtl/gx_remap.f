rtl/gx_remap_pkg.sv
rtl/gx_bank_queue.sv
rtl/gx_remap_write_queue.sv
rtl/gx_remap_store.sv
rtl/gx_remap_lookup.sv
rtl/gx_remap_xlate_action.sv
rtl/gx_remap_xlate_place.sv
rtl/gx_remap_quota.sv
rtl/gx_remap_xlate.sv
rtl/gx_mshr.sv
rtl/gx_wb_buffer.sv
rtl/gx_walker_init.sv
rtl/gx_walker.sv
rtl/gx_remap_bank.sv
