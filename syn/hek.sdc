# Helike-EC timing constraints, one 75 MHz clock

set clock_port clk_i
set clock_period 13.333

# Port budgets in ns. The APB master, the PCS and the converters sit beside the
# block on the same die, and each side gets a third of the cycle.
set input_max [expr {$clock_period / 3.0}]
set input_min 0.4
set output_max [expr {$clock_period / 3.0}]
set output_min -0.4

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 0.2 [get_clocks clk]

# The setup figure covers the skew of a clock tree not yet built and the clock's
# jitter. Hold is repaired and signed off only after clock tree synthesis, when
# the skew is timed on the tree itself, and it compares two flops on the same
# edge, which jitter does not move. We keep 0.05 ns for the spread of the tree's
# own delays, and the repair adds its hold margin (HOLD_SLACK_MARGIN) on top.
set_clock_uncertainty -hold 0.05 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.01 [all_outputs]
