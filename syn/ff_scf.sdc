# times in ps, as the ASAP7 libraries give them
set clock_period 2083
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 20

# The AXI4 manager port has its own budget so that the interconnect's share can
# be set apart from the stream and APB sides.
set axi_input_delay_max [expr {0.30 * $clock_period}]
set axi_input_delay_min 20
set axi_output_delay_max [expr {0.30 * $clock_period}]
set axi_output_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# port groups, of which the AXI4 ones are empty in a top without the ring
set axi_inputs [get_ports -quiet axi_rsp_i*]
set axi_outputs [get_ports -quiet axi_req_o*]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk_i] $axi_inputs]]
set monitor_outputs [get_ports -quiet mon_o*]
set data_outputs [delete_from_list [all_outputs] [concat $axi_outputs $monitor_outputs]]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk $data_outputs
set_output_delay -min $output_delay_min -clock clk $data_outputs

if {[llength $axi_inputs] > 0} {
  set_input_delay -max $axi_input_delay_max -clock clk $axi_inputs
  set_input_delay -min $axi_input_delay_min -clock clk $axi_inputs
}
if {[llength $axi_outputs] > 0} {
  set_output_delay -max $axi_output_delay_max -clock clk $axi_outputs
  set_output_delay -min $axi_output_delay_min -clock clk $axi_outputs
}

# The reset net has no buffer tree until placement, so only data pins are
# timed before it. The layout sets RESET_TREE_BUILT to time recovery and removal.
if {![info exists ::env(RESET_TREE_BUILT)]} {
  set_false_path -from [get_ports rst_ni]
}

# The observation port of the core, present only when the core is synthesized alone, feeds the
# testbench and is removed in every top, so no path to it is timed.
if {[llength $monitor_outputs] > 0} {
  set_false_path -to $monitor_outputs
}
