[tasks]
bmc
cover

[options]
timeout 900
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal
prep -top gx_frontend_formal
# Replace flip-flops that can hold only one value, word by word first
memory_map
opt -fast
opt_clean
opt_dff -sat
opt_clean
simplemap
opt_dff -sat
opt_clean

[files]
../rtl/gx_pkg.sv
../rtl/gx_fifo.sv
../rtl/gx_rr_arb.sv
../rtl/gx_credit.sv
../rtl/gx_ram_1r1w.sv
../rtl/gx_host_ingress.sv
../rtl/gx_decode.sv
../rtl/gx_host_egress.sv
gx_frontend_formal.sv
