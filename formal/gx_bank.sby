[tasks]
prove free
w13 fixed
w23 fixed
cover

[options]
timeout 3600
free: mode prove
fixed: mode prove
cover: mode cover
cover: depth 30

[engines]
free: abc scorr; dc2; pdr
fixed: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
prove: read_slang -G WEIGHT_LIMIT=3 -G BURST_LIMIT=3 -G WINDOW_LIMIT=3 gx_pkg.sv gx_remap_pkg.sv gx_fifo.sv gx_credit.sv gx_rr_arb.sv gx_wrr_arb.sv gx_rate_tier.sv gx_bank_queue.sv gx_bank_props.sv gx_bank_formal.sv --top gx_bank_formal
w13: read_slang -G FIXED=1 -G WEIGHT0=1 -G WEIGHT1=3 -G BURST=3 -G WINDOW=3 gx_pkg.sv gx_remap_pkg.sv gx_fifo.sv gx_credit.sv gx_rr_arb.sv gx_wrr_arb.sv gx_rate_tier.sv gx_bank_queue.sv gx_bank_props.sv gx_bank_formal.sv --top gx_bank_formal
w23: read_slang -G FIXED=1 -G WEIGHT0=2 -G WEIGHT1=3 -G BURST=3 -G WINDOW=1 gx_pkg.sv gx_remap_pkg.sv gx_fifo.sv gx_credit.sv gx_rr_arb.sv gx_wrr_arb.sv gx_rate_tier.sv gx_bank_queue.sv gx_bank_props.sv gx_bank_formal.sv --top gx_bank_formal
cover: read_slang -G FIXED=1 -G WEIGHT0=1 -G WEIGHT1=2 -G BURST=2 -G WINDOW=1 gx_pkg.sv gx_remap_pkg.sv gx_fifo.sv gx_credit.sv gx_rr_arb.sv gx_wrr_arb.sv gx_rate_tier.sv gx_bank_queue.sv gx_bank_props.sv gx_bank_formal.sv --top gx_bank_formal
prep -top gx_bank_formal

[files]
../rtl/gx_pkg.sv
../rtl/gx_remap_pkg.sv
../rtl/gx_fifo.sv
../rtl/gx_credit.sv
../rtl/gx_rr_arb.sv
../rtl/gx_wrr_arb.sv
../rtl/gx_rate_tier.sv
../rtl/gx_bank_queue.sv
gx_bank_props.sv
gx_bank_formal.sv
