# Groix-MTC timing constraints
#
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries.

# Clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# The host link controllers, the memory controllers and the APB bridge run on
# clk. Each side of a port path gets a fifth of the period, and the minimum
# values are the earliest launch outside (input) and the hold time of the
# register outside (output).
set input_max [expr {0.2 * $clock_period}]
set input_min 50
set output_max [expr {0.2 * $clock_period}]
set output_min -20

# Clock of the registers outside
# The registers on the other side of the ports sit behind a clock tree like
# this block's own, so the port delays count from the arrival of clk at one of
# the block's registers, a control register of the APB unit. That arrival is
# propagated at each corner, so hold at BC sees the BC tree and setup at WC the
# WC tree. A virtual clock cannot do this, because its one latency range
# covers both corners. Synthesis, whose clocks are ideal, takes the reference
# as the clock itself.
set reference_register {u_top.u_csr.init_start$_DFF_PN0_}
set reference_pins [get_pins -quiet "$reference_register/CLK"]
set reference {}
if {[llength $reference_pins] == 1} {
  set reference [list -reference_pin $reference_pins]
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_max {*}$reference $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference $data_inputs
set_output_delay -clock clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset pins
# The reset net has no buffer tree before placement, so synthesis and the
# layout steps up to placement time data pins only, and their recovery and
# removal figures would be those of one unbuffered net. The layout adds that
# exception after reading this file (syn/reset_untimed.tcl) and takes it back
# before the clock tree is built (syn/reset_timed.tcl), so the routed design is
# timed on every reset pin.
