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

# Time ports against the clock at one register of the block, so that after clock tree
# synthesis they see the same insertion delay at every corner as a neighbouring block would
proc port_budget { clock period inputs outputs } {
  set reference [lindex [all_registers -clock $clock -clock_pins] 0]
  set_input_delay  -max [expr {0.4 * $period}] -clock $clock -reference_pin $reference $inputs
  set_input_delay  -min 20 -clock $clock -reference_pin $reference $inputs
  set_output_delay -max [expr {0.4 * $period}] -clock $clock -reference_pin $reference $outputs
  set_output_delay -min 20 -clock $clock -reference_pin $reference $outputs
}

port_budget clk $core_period $core_in $core_out
if {[llength $apb_ports] > 0} {
  port_budget pclk $apb_period [delete_from_list $apb_ports $out_ports] \
    [delete_from_list $apb_ports $in_ports]
}

# Drive inputs from a small buffer and load outputs with about four BUFx4f inputs
# (3.9 fF), so that high-fanout ports are not timed as ideal
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load 3.9 $out_ports

# Reset release is synchronized inside the block
set_false_path -from [get_ports -quiet {rst_n preset_n}]
