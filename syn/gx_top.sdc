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

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
