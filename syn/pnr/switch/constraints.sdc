current_design mv_switch

set clk_period 2083
set input_max [expr {$clk_period * 0.2}]
set input_min 50
set output_max [expr {$clk_period * 0.2}]
set output_min 0

create_clock -name core_clock -period $clk_period [get_ports clk]

# every port but the clock, reset included
set inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
set_input_delay -max $input_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
