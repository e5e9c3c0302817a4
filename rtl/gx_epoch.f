rtl/gx_list_port.sv
rtl/gx_free_stack.sv
rtl/gx_dfq.sv
rtl/gx_epoch.sv
