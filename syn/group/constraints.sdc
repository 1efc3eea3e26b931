current_design mv_group_synth_top

set clk_name core_clock
set clk_period 2083
set clk_io_pct 0.2

create_clock -name $clk_name -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name $data_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]

# the reset net is unbuffered until placement, so it is not timed here
set_false_path -from [get_ports rst_n]
