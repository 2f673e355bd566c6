# Pigeonhole-FH core clock

set clock_port clk
set clock_period 2353

# Create core clock
create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Set port budgets
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set input_max [expr {0.30 * $clock_period}]
set input_min 50
set output_max [expr {0.30 * $clock_period}]
set output_min 0

set_input_delay -clock core_clk -max $input_max $data_inputs
set_input_delay -clock core_clk -min $input_min $data_inputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]
