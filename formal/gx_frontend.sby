[tasks]
bmc
bound
cover
boundcover

[options]
bmc: mode bmc
bmc: depth 12
bmc: timeout 480
bound: mode bmc
bound: depth 18
bound: timeout 480
cover: mode cover
cover: depth 20
cover: timeout 300
boundcover: mode cover
boundcover: depth 16
boundcover: timeout 300

[engines]
bmc: abc bmc3
bound: abc bmc3
cover: smtbmc yices
boundcover: smtbmc yices

[script]
bmc: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal
cover: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal
bound: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1
boundcover: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1
prep -top gx_frontend_formal
# Replace flip-flops that can hold only one value, word by word first
# The bit-level pass alone crashed now and then on this harness.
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
