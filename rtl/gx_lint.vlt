`verilator_config

// The package holds constants and build values that each build and unit uses
// only in part, and testbenches use the rest.
lint_off -rule UNUSEDPARAM -file "*/gx_pkg.sv"

// Every unit takes the whole register struct and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of signal are not used: 'regs'*"
