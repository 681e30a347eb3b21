# Loimaa-MC timing constraints

# Core clock 333 MHz, APB clock 200 MHz, asynchronous to each other
set core_period 3000
set apb_period  5000

# A block without a clock port (a combinational submodule) times its ports against
# a virtual clock, so that its budgets constrain the paths from input to output
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $core_period [get_ports clk]
} else {
  create_clock -name clk -period $core_period
}
set apb_ports [get_ports -quiet apb_*]
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
}

# Earliest input change after the edge and hold margin at outputs, in ps, the same
# for every port
set input_min   20
set hold_margin 20

# Port rules and the budget table of the interfaces between units
if {[info exists ::env(LMC_ROOT)]} {
  source [file join $::env(LMC_ROOT) syn budgets.tcl]
} else {
  source [file join [file dirname [file normalize [info script]]] budgets.tcl]
}

# Time ports against the clock at one register of the block, so that after clock tree
# synthesis they see the same insertion delay at every corner as a neighbouring block would
# (a block without registers times them against the ideal virtual clock)
proc port_budget { clock period share inputs outputs } {
  global input_min hold_margin
  set reference [lindex [all_registers -clock $clock -clock_pins] 0]
  set at {}
  if {$reference != ""} {
    set at [list -reference_pin $reference]
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$share * $period}] -clock $clock {*}$at $inputs
    set_input_delay -min $input_min -clock $clock {*}$at $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {(1.0 - $share) * $period}] -clock $clock {*}$at $outputs
    set_output_delay -min [expr {-$hold_margin}] -clock $clock {*}$at $outputs
  }
}

# Split the ports by clock
set in_ports  [delete_from_list [all_inputs] [get_ports -quiet {clk pclk rst_n preset_n}]]
set out_ports [all_outputs]

# Stop on a port that matches no row of the budget table, or several
set port_names {}
foreach port [concat [all_inputs] [all_outputs]] {
  lappend port_names [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
}
set problems [unmatched_ports $port_names]
if {[llength $problems] > 0} {
  error "constraints: no single budget row for [join $problems {, }]"
}

# Pins of lmc_top. Every PHY status input ends at a flop in lmc_phy_if. The read
# lanes do not, because the idle read latency has no cycle for a pin register. They
# are decoded at the pins, and the last beat of a burst is loaded into the R register
# in its own cycle (slot_host_early_cpl).
set pins     [get_ports -quiet $pin_patterns]
set core_in  [delete_from_list [delete_from_list $pins $out_ports] $apb_ports]
set core_out [delete_from_list [delete_from_list $pins $in_ports] $apb_ports]
port_budget clk $core_period $pin_outside_share $core_in {}
port_budget clk $core_period [expr {1.0 - $pin_outside_share}] {} $core_out
if {[llength $apb_ports] > 0} {
  port_budget pclk $apb_period $pin_outside_share [delete_from_list $apb_ports $out_ports] {}
  port_budget pclk $apb_period [expr {1.0 - $pin_outside_share}] {} \
    [delete_from_list $apb_ports $in_ports]
}

# Interfaces between units
foreach interface $interfaces {
  lassign $interface patterns share
  set ports [get_ports -quiet $patterns]
  port_budget clk $core_period $share [delete_from_list $ports $out_ports] \
    [delete_from_list $ports $in_ports]
}

# Registered copies that the block receives under an interface name
if {[info exists ::env(DESIGN_NAME)] && [dict exists $registered_copies $::env(DESIGN_NAME)]} {
  port_budget clk $core_period 0.1 \
    [get_ports [dict get $registered_copies $::env(DESIGN_NAME)]] {}
}

# APB crossing. The request, the acknowledge and the resets reach the other clock
# only through two-flop synchronizers, so paths into them from the other clock are
# false. The payload (address, write data, direction) and the response (read data,
# error) are sampled only after the synchronized handshake, so every other path
# between the clocks must settle within one clk period of data-path delay.
if {[llength [get_ports -quiet pclk]] > 0} {
  set clk_sync {}
  foreach cell [all_registers -cells -clock clk] {
    if {[string match *_sync.* [get_full_name $cell]]} {
      lappend clk_sync $cell
    }
  }
  set pclk_sync {}
  foreach cell [all_registers -cells -clock pclk] {
    if {[string match *_sync.* [get_full_name $cell]]} {
      lappend pclk_sync $cell
    }
  }
  if {[llength $clk_sync] == 0 || [llength $pclk_sync] == 0} {
    error "constraints: no synchronizer flops found on both sides of the APB crossing"
  }
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -from [get_clocks pclk] -to $clk_sync
  set_false_path -from [get_clocks clk] -to $pclk_sync
}

# Drive inputs from a small buffer and load outputs with about four BUFx4f inputs
# (3.9 fF), so that high-fanout ports are not timed as ideal
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load 3.9 $out_ports

# Resets. At the top the reset ports only clear the two reset synchronizers, whose
# release is timed from their own flops, so the ports are false paths. A unit gets its
# reset from a synchronizer flop, so its release is timed like any other flop output
# and the layout checks recovery and removal.
set reset_ports [get_ports -quiet {rst_n preset_n}]
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) == "lmc_top"} {
  set_false_path -from $reset_ports
} else {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_ports
  port_budget clk $core_period 0.1 [get_ports -quiet rst_n] {}
  if {[llength [get_ports -quiet pclk]] > 0} {
    port_budget pclk $apb_period 0.1 [get_ports -quiet preset_n] {}
  }
}
