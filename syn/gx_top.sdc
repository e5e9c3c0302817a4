# Groix-MTC timing constraints
#
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries.

# Clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Clock of the registers outside
# The registers on the other side of the ports are a virtual clock of the same
# period, because their clock comes through a tree like this block's own. The
# router gives it the arrival of this block's tree, so that the insertion delay
# that both sides share is not charged to the port paths.
create_clock -name clk_ports -period $clock_period

# Port budgets
# The host link controllers, the memory controllers and the APB bridge run on
# clk. Each side of a port path gets a fifth of the period, and the minimum
# values are the earliest launch outside (input) and the hold time of the
# register outside (output).
set input_max [expr {0.2 * $clock_period}]
set input_min 50
set output_max [expr {0.2 * $clock_period}]
set output_min -20

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk_ports -max $input_max $data_inputs
set_input_delay -clock clk_ports -min $input_min $data_inputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]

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
