[tasks]
prove
cover

[options]
timeout 3600
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
read_slang gx_pkg.sv gx_free_stack.sv gx_stack_formal.sv --top gx_stack_formal
prep -top gx_stack_formal

[files]
../rtl/gx_pkg.sv
../rtl/gx_free_stack.sv
gx_stack_formal.sv
