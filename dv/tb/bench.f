dv/tb/gx_check_pkg.sv
dv/model/gx_ref_model.sv
dv/tb/gx_tb_pkg.sv
dv/tb/gx_tb_regs_pkg.sv
dv/tb/gx_tb_env.sv
dv/tb/gx_tb_axi_mem.sv
dv/tb/gx_tb_host.sv
dv/tb/gx_tb_apb.sv
dv/tb/gx_tb_monitor.sv
dv/tb/gx_tb_class_check.sv
dv/tb/tb.sv
