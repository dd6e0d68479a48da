# times in ps, as the ASAP7 libraries give them
set clock_period 2083
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# The reset net has no buffer tree until placement, so only data pins are
# timed before it. The layout sets RESET_TREE_BUILT to time recovery and removal.
if {![info exists ::env(RESET_TREE_BUILT)]} {
  set_false_path -from [get_ports rst_ni]
}
