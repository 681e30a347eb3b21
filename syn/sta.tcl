# Loimaa-MC timing report

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(LMC_STA_STAGE)
set ps 1e12

# Load the netlist of the stage
set corners $::env(CORNERS)
if { $stage == "synth" } {
  load_design 1_synth.odb 1_synth.sdc
  set corners {WC}

  # Time data pins only, because the reset nets are not buffered until placement
  sta::set_recovery_removal_checks_enabled 0
} elseif { $stage == "place" } {
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
} elseif { $stage == "grt" } {
  load_design 5_1_grt.odb 5_1_grt.sdc
  set_propagated_clock [all_clocks]
  if { ![grt::have_routes] } {
    read_guides $::env(RESULTS_DIR)/route.guide
  }
  estimate_parasitics -global_routing
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

# Turn path ends into rows at once, because the next search frees them
proc find_rows { args } {
  global ps
  set rows {}
  foreach path_end [find_timing_paths {*}$args] {
    set path [$path_end path]
    set pins [$path pins]
    set start [[$path start_path] pin]
    set end [lindex $pins 0]

    # Count the cells after the launch point
    set levels 0
    foreach pin $pins {
      if { $pin == $start } {
        break
      }
      if { [$pin is_driver] && ![$pin is_top_level_port] } {
        incr levels
      }
    }

    # Name the boundary the path crosses
    set kind [expr { [$start is_top_level_port] ? "in" : "reg" }]
    append kind 2 [expr { [$end is_top_level_port] ? "out" : "reg" }]
    lappend rows [list [expr { [$path_end slack] * $ps }] $levels $kind \
      [get_full_name $start] [get_full_name $end]]
  }
  return [lsort -real -index 0 $rows]
}

proc print_rows { title rows } {
  puts $title
  puts [format "%9s %6s %-8s %s" "slack/ps" "levels" "kind" "startpoint -> endpoint"]
  foreach row [lrange $rows 0 9] {
    lassign $row slack levels kind start end
    puts [format "%9.1f %6d %-8s %s -> %s" $slack $levels $kind $start $end]
  }
}

# Strip bit indices, cell suffixes and pin names to get the RTL signal
proc bus_name { name } {
  regsub {/[^/]*$} $name {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc print_buses { title rows } {
  set worst [dict create]
  set count [dict create]
  foreach row $rows {
    lassign $row slack levels kind start end
    set key [list [bus_name $start] [bus_name $end]]
    if { ![dict exists $worst $key] } {
      dict set worst $key $slack
      dict set count $key 0
    }
    dict incr count $key
  }
  if { [dict size $worst] == 0 } {
    return
  }
  puts $title
  puts [format "%9s %9s  %s" "slack/ps" "endpoints" "source -> destination"]
  set shown 0
  dict for {key slack} $worst {
    if { [incr shown] > 15 } {
      break
    }
    puts [format "%9.1f %9d  %s -> %s" $slack [dict get $count $key] {*}$key]
  }
}

# Report size, with macros apart from standard cells
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($micron * $micron) }]
  incr cell_count
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr { $macro_area + $area }]
  } else {
    set cell_area [expr { $cell_area + $area }]
  }
}
puts "\nDesign $::env(DESIGN_NAME) $::env(VERILOG_TOP_PARAMS), stage $stage"
puts "Cells $cell_count, of which macros $macro_count"
puts [format "Area of standard cells %.1f um^2, of macros %.1f um^2" $cell_area $macro_area]
report_design_area

# Report setup, and hold after layout, at every corner
set delays {max}
if { $stage == "grt" || $stage == "final" } {
  lappend delays min
}
set problems {}
set summary [dict create]
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach corner $corners {
  foreach delay $delays {
    set check [expr { $delay == "max" ? "setup" : "hold" }]
    set worst [find_rows -corner $corner -path_delay $delay -group_path_count 10 \
      -endpoint_path_count 1]
    set internal {}
    if { [llength $launch] > 0 } {
      set internal [find_rows -corner $corner -path_delay $delay -group_path_count 10 \
        -endpoint_path_count 1 -from $launch -to $capture]
    }
    set failing [find_rows -corner $corner -path_delay $delay -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0]

    # Sum the failing endpoints by boundary
    set tns [dict create all 0.0 reg2reg 0.0 in2reg 0.0 reg2out 0.0 in2out 0.0]
    set count [dict create all 0 reg2reg 0 in2reg 0 reg2out 0 in2out 0]
    foreach row $failing {
      lassign $row slack levels kind
      foreach key [list all $kind] {
        dict set tns $key [expr { [dict get $tns $key] + $slack }]
        dict incr count $key
      }
    }
    puts "\nCorner $corner $check"
    puts [format "  WNS %.1f ps, TNS %.1f ps, failing endpoints %d" \
      [lindex $worst 0 0] [dict get $tns all] [dict get $count all]]
    if { [llength $internal] > 0 } {
      puts [format "  register-to-register WNS %.1f ps" [lindex $internal 0 0]]
    }
    foreach kind {reg2reg in2reg reg2out in2out} {
      puts [format "  %-8s TNS %12.1f ps, failing endpoints %d" $kind \
        [dict get $tns $kind] [dict get $count $kind]]
    }
    if { [llength $failing] > 0 } {
      lappend problems "$check at $corner"
    }
    dict set summary "$check $corner" [list [lindex $worst 0] [lindex $internal 0 0]]
    print_rows "Ten worst $check paths at $corner" $worst
    print_rows "Ten worst register-to-register $check paths at $corner" $internal
    print_buses "Failing $check endpoints at $corner by source and destination bus" $failing
  }
}

# Report the worst setup path through every port bus, searching only from its worst bit
proc print_ports { title ports direction } {
  set worst [dict create]
  set block [ord::get_db_block]
  foreach port $ports {
    set name [get_full_name $port]
    set net [[$block findBTerm $name] getNet]
    set slack [get_property $port slack_max]

    # Skip ports that reach no cell, whose slack is only their external delay
    if { $slack == "INF" || $net == "NULL" || [$net getITermCount] == 0 } {
      continue
    }
    set bus [bus_name $name]
    if { ![dict exists $worst $bus] || $slack < [lindex [dict get $worst $bus] 0] } {
      dict set worst $bus [list $slack $port]
    }
  }
  puts $title
  puts [format "%9s %6s  %s" "slack/ps" "levels" "startpoint -> endpoint"]
  dict for {bus entry} $worst {
    set rows [find_rows -corner [lindex $::corners 0] -path_delay max -group_path_count 1 \
      -endpoint_path_count 1 $direction [lindex $entry 1]]
    if { [llength $rows] > 0 } {
      lassign [lindex $rows 0] slack levels kind start end
      puts [format "%9.1f %6d  %s -> %s" $slack $levels $start $end]
    }
  }
}

if { $stage == "synth" } {
  set clock_ports [get_ports -quiet {clk pclk rst_n preset_n}]
  puts ""
  print_ports "Worst setup path from each input bus" \
    [delete_from_list [all_inputs] $clock_ports] -from
  puts ""
  print_ports "Worst setup path to each output bus" [all_outputs] -to
}

# Time the paths that cross unit boundaries in the whole top, by the unit of the launching
# and the capturing register
if { $stage == "synth" && $::env(DESIGN_NAME) == "lmc_top" } {
  set unit_registers [dict create]
  foreach register [all_registers] {
    regexp {^[^/.]+} [get_full_name $register] unit
    dict lappend unit_registers $unit $register
  }
  set crossings {
    {u_scheduler u_cmd_queue "stage-2 issue to the queue"}
    {u_scheduler u_bank_timing "stage-2 issue to the bank engine"}
    {u_scheduler u_slot_engine "stage-2 issue to the slot engine"}
    {u_addr_map u_scheduler "idle fast path"}
    {u_cmd_queue u_scheduler "queue view to stage 1"}
    {u_bank_timing u_scheduler "bank readiness to the scheduler"}
    {phy_rd u_axi_host "PHY read pins to the R register"}
    {phy_rd u_slot_engine "PHY read pins to the read capture"}
    {u_slot_engine u_axi_host "read completion to the R register"}
    {u_slot_engine u_cmd_queue "read completion to the queue"}
  }

  # Name the PHY read pins as a source of their own, because the read lanes reach the
  # slot engine and the host port without a register in the PHY interface
  dict set unit_registers phy_rd [get_ports -quiet {phy_rd_data* phy_rd_check* phy_rd_valid*}]

  puts "\nWorst setup path between units at WC"
  puts [format "%9s %6s  %-36s %s" "slack/ps" "levels" "crossing" "startpoint -> endpoint"]
  foreach crossing $crossings {
    lassign $crossing from to title
    if { ![dict exists $unit_registers $from] || ![dict exists $unit_registers $to] } {
      puts [format "%9s %6s  %-36s %s" "-" "-" $title "no registers in $from or $to"]
      continue
    }
    set rows [find_rows -corner WC -path_delay max -group_path_count 1 -endpoint_path_count 1 \
      -from [dict get $unit_registers $from] -to [dict get $unit_registers $to]]
    if { [llength $rows] == 0 } {
      puts [format "%9s %6s  %-36s %s" "-" "-" $title "no path"]
      continue
    }
    lassign [lindex $rows 0] slack levels kind start end
    puts [format "%9.1f %6d  %-36s %s -> %s" $slack $levels $title $start $end]
  }

  # Time the worst path that ends in each unit, wherever it starts
  puts "\nWorst setup path into each unit at WC"
  puts [format "%9s %6s  %-36s %s" "slack/ps" "levels" "unit" "startpoint -> endpoint"]
  foreach unit [lsort [dict keys $unit_registers]] {
    if { $unit == "phy_rd" } {
      continue
    }
    set rows [find_rows -corner WC -path_delay max -group_path_count 1 -endpoint_path_count 1 \
      -to [dict get $unit_registers $unit]]
    if { [llength $rows] == 0 } {
      puts [format "%9s %6s  %-36s %s" "-" "-" $unit "no path"]
      continue
    }
    lassign [lindex $rows 0] slack levels kind start end
    puts [format "%9.1f %6d  %-36s %s -> %s" $slack $levels $unit $start $end]
  }
}

# Report electrical limits after placement
if { $stage != "synth" } {
  puts "\nSlew, capacitance and fanout violations"
  report_check_types -max_slew -max_capacitance -max_fanout -violators
}

# Check routing of the finished layout
if { $stage == "final" } {

  # Count signal nets without wires
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] } {
      continue
    }
    set pins [expr { [$net getITermCount] + [$net getBTermCount] }]
    if { $pins > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  puts "\nUnrouted signal nets $unrouted"
  if { $unrouted > 0 } {
    lappend problems "unrouted nets"
  }

  # Count the router's remaining violations
  set drc 0
  set drc_file [open $::env(REPORTS_DIR)/5_route_drc.rpt]
  foreach line [split [read $drc_file] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr drc
    }
  }
  close $drc_file
  puts "Router DRC violations $drc"
  if { $drc > 0 } {
    lappend problems "DRC violations"
  }

  if { [llength $problems] == 0 } {
    puts "Layout check passed"
  } else {
    puts "Layout check failed: [join $problems {, }]"
  }
}

# Write one tab-separated line for the summary table of the run script
proc slack_field { value } {
  if { $value == "" || $value == "-" } {
    return "-"
  }
  return [format "%.1f" $value]
}

if { [info exists ::env(LMC_SUMMARY)] } {
  lassign [dict get $summary "setup WC"] setup internal
  lassign $setup slack levels kind start end
  set hold "-"
  dict for {key entry} $summary {
    set value [lindex $entry 0 0]
    if { [lindex $key 0] == "hold" && ($hold == "-" || $value < $hold) } {
      set hold $value
    }
  }
  set fields [list $stage $cell_count $macro_count [format "%.1f" $cell_area] \
    [format "%.1f" $macro_area] [slack_field $slack] [slack_field $internal] \
    [slack_field $hold] $levels $kind $start $end]
  set summary_file [open $::env(LMC_SUMMARY) w]
  puts $summary_file [join $fields "\t"]
  close $summary_file
}

exit
