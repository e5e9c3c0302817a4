rtl/gx_cold_lists.sv
rtl/gx_cold_scanner.sv
