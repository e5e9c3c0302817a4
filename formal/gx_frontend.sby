[tasks]
bmc: first
bound: both
cover: covers
boundcover: boundcovers
tagbmc: first
tagbound: both
tagcover: covers
tagboundcover: boundcovers
safe: safety
tagsafe: safety
live: liveness
taglive: liveness
livecover: livecovers

[options]
timeout 3600
first: mode bmc
first: depth 12
both: mode bmc
both: depth 18
covers: mode cover
covers: depth 20
boundcovers: mode cover
boundcovers: depth 16
safety: mode prove
safety: depth 2
liveness: mode prove
liveness: depth 17
livecovers: mode cover
livecovers: depth 24

[engines]
first: abc bmc3
both: abc bmc3
covers: smtbmc yices
boundcovers: smtbmc yices
safe: smtbmc yices
tagsafe: smtbmc bitwuzla
liveness: smtbmc yices
livecovers: smtbmc yices

[script]
bmc: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal
cover: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal
bound: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1
boundcover: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1
tagbmc: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G ROW_PER_TAG=1
tagcover: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G ROW_PER_TAG=1
tagbound: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1 -G ROW_PER_TAG=1
tagboundcover: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1 -G ROW_PER_TAG=1
safe: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal
tagsafe: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G ROW_PER_TAG=1
live: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1 -G ROUTE_WAIT=2 -G ANSWER_WAIT=2 -G CREDIT_WAIT=2 -G RESPONSE_BOUND=15
taglive: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1 -G ROUTE_WAIT=2 -G ANSWER_WAIT=2 -G CREDIT_WAIT=2 -G RESPONSE_BOUND=15 -G ROW_PER_TAG=1
livecover: read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_credit.sv gx_ram_1r1w.sv gx_host_ingress.sv gx_decode.sv gx_host_egress.sv gx_frontend_formal.sv --top gx_frontend_formal -G TAG_BITS=1 -G CHECK_BOUND=1 -G ROUTE_WAIT=2 -G ANSWER_WAIT=2 -G CREDIT_WAIT=2 -G RESPONSE_BOUND=15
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
