[tasks]
bmc
cover
prove

[options]
timeout 3600
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24
prove: mode prove
prove: depth 3

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: smtbmc yices

[script]
read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_ram_1r1w.sv gx_ram_1p.sv gx_migrate_slot.sv gx_copy_buffer.sv gx_migrate.sv gx_migrate_props.sv gx_migrate_formal.sv --top gx_migrate_formal
prep -top gx_migrate_formal
# Replace flip-flops that can hold only one value, bit by bit
# Yosys crashes in the word-level opt_dff -sat on this harness since the copy
# buffer has two output stages per part, so only the bit-level pass runs.
memory_map
opt -fast
opt_clean
simplemap
opt_dff -sat
opt_clean

[files]
../rtl/gx_pkg.sv
../rtl/gx_rr_arb.sv
../rtl/gx_fifo.sv
../rtl/gx_ram_1r1w.sv
../rtl/gx_ram_1p.sv
../rtl/gx_migrate_slot.sv
../rtl/gx_copy_buffer.sv
../rtl/gx_migrate.sv
gx_migrate_props.sv
gx_migrate_formal.sv
