rtl/gx_pkg.sv
-f rtl/gx_scanner.f
dv/unit/scanner/tb_scanner_model.sv
dv/unit/scanner/tb_scanner_bench.sv
dv/unit/scanner/tb_scanner.sv
dv/unit/scanner/tb_scanner_small.sv
dv/unit/scanner/tb_scanner_formal.sv
