set clk_period 2500

# Port budgets as fractions of the period (ASAP7 units are ps)
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# rst_n is asynchronous and enters through the reset synchronizer, so it is not timed
set_false_path -from [get_ports rst_n]
