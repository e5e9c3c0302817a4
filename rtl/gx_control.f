rtl/gx_csr_pkg.sv
rtl/gx_csr_file.sv
rtl/gx_fault_log.sv
rtl/gx_csr.sv
rtl/gx_policy.sv
