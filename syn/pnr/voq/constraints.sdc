current_design mv_voq_pnr_top

set clk_period 2083
set input_max [expr {$clk_period * 0.2}]
set input_min 50
set output_max [expr {$clk_period * 0.2}]
set output_min 0

create_clock -name core_clock -period $clk_period [get_ports clk]

# Port delays are taken from the clock at one of the block's own registers,
# which stands for the registers of the neighbouring units on the same clock
# tree. Taken from the ideal edge, they would ask for the whole insertion
# delay in hold buffers on every input.
set reference [lindex [get_pins -hierarchical {*u_voq_mgr*voq_len_q*/CLK}] 0]

# every port but the clock, reset included
set inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
set_input_delay -max $input_max -clock core_clock -reference_pin $reference $inputs
set_input_delay -min $input_min -clock core_clock -reference_pin $reference $inputs
set_output_delay -max $output_max -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock core_clock -reference_pin $reference [all_outputs]
