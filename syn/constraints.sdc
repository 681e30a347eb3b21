# Core clock 333 MHz, APB clock 200 MHz, asynchronous to each other
set core_period 3000
set apb_period  5000

create_clock -name clk -period $core_period [get_ports clk]
set apb_ports [get_ports -quiet apb_*]
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# Port budgets: 40 % of the period outside the block, 20 ps hold margin
set in_ports  [delete_from_list [all_inputs] [get_ports -quiet {clk pclk rst_n preset_n}]]
set out_ports [all_outputs]
set core_in   [delete_from_list $in_ports $apb_ports]
set core_out  [delete_from_list $out_ports $apb_ports]
set_input_delay  -max [expr {0.4 * $core_period}] -clock clk $core_in
set_input_delay  -min 20 -clock clk $core_in
set_output_delay -max [expr {0.4 * $core_period}] -clock clk $core_out
set_output_delay -min 20 -clock clk $core_out
if {[llength $apb_ports] > 0} {
  set apb_in  [delete_from_list $apb_ports $out_ports]
  set apb_out [delete_from_list $apb_ports $in_ports]
  set_input_delay  -max [expr {0.4 * $apb_period}] -clock pclk $apb_in
  set_input_delay  -min 20 -clock pclk $apb_in
  set_output_delay -max [expr {0.4 * $apb_period}] -clock pclk $apb_out
  set_output_delay -min 20 -clock pclk $apb_out
}

# Reset release is synchronized inside the block
set_false_path -from [get_ports -quiet {rst_n preset_n}]
