[tasks]
prove
cover

[options]
timeout 3600
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang gx_pkg.sv gx_fifo.sv gx_rr_arb.sv gx_list_port_stub.sv gx_free_stack_stub.sv gx_dfq.sv gx_epoch.sv gx_epoch_formal.sv --top gx_epoch_formal
# Let an epoch expire in any cycle
cutpoint gx_epoch_formal/w:u_epoch.timer
prep -top gx_epoch_formal

[files]
../rtl/gx_pkg.sv
../rtl/gx_fifo.sv
../rtl/gx_rr_arb.sv
gx_list_port_stub.sv
gx_free_stack_stub.sv
../rtl/gx_dfq.sv
../rtl/gx_epoch.sv
gx_epoch_formal.sv
