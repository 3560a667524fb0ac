set clk_period 2500

# Port budgets (ASAP7 units are ps and fF)
# Each port is taken to meet a DFFHQNx1 flop of the neighbouring block through one BUFx2, with
# that flop clocked at our clk pin and no tree of its own. Hold at the input flops is therefore
# repaired against the whole insertion delay of our own clock tree.
set input_delay_max [expr {0.30 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 31   ;# fastest clock-to-Q of the flop, fast corner, 5 ps clock edge, BUFx2 load
set output_delay_min -38 ;# largest hold of the flop, slow corner, clock edges up to 80 ps
set port_driver BUFx2_ASAP7_75t_R
set port_load 0.58       ;# input pin of the BUFx2, larger at the fast corner

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# The cell is named without its library, so that each corner takes its own copy
set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]

# rst_n is asynchronous and enters through the reset synchronizer, so it is not timed
set_false_path -from [get_ports rst_n]
