# Threshold-voltage swap of the worst setup paths

source $::env(SCRIPTS_DIR)/load.tcl

set limit $::env(LMC_ECO_SLACK)
set lvt_lef $::env(PLATFORM_DIR)/lef/asap7sc7p5t_28_L_1x_220121a.lef

# Load the routed design with its extracted parasitics
load_design 6_final.odb 6_final.sdc
read_lef -library $lvt_lef
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Swap every cell of each WC setup path below the limit to its LVT twin. The LVT
# cells share the footprint and pin shapes of the RVT cells, so the routes and
# their parasitics stay as they are.
set swapped 0
for { set round 0 } { $round < 8 } { incr round } {
  set ends [find_timing_paths -corner WC -path_delay max -group_path_count 100 \
    -endpoint_path_count 1 -slack_max $limit]
  if { [llength $ends] == 0 } {
    break
  }
  puts "eco: round $round, [llength $ends] paths below $limit ps, worst [format %.1f [expr { [[lindex $ends 0] slack] * 1e12 }]] ps"
  set changed 0
  foreach path_end $ends {
    foreach pin [[$path_end path] pins] {
      if { [$pin is_top_level_port] } {
        continue
      }
      set inst [$pin instance]
      set cell [get_property $inst ref_name]
      if { ![regexp {^(.*)_ASAP7_75t_R$} $cell -> base] } {
        continue
      }
      if { [string match "DFF*" $base] || [string match "TAP*" $base] } {
        continue
      }
      set twin [get_lib_cells */${base}_ASAP7_75t_L]
      if { [llength $twin] == 0 } {
        continue
      }
      replace_cell [get_full_name $inst] [lindex $twin 0]
      incr swapped
      incr changed
    }
  }
  if { $changed == 0 } {
    break
  }
}
puts "eco: $swapped cells swapped to LVT"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
orfs_write_db $::env(RESULTS_DIR)/6_final.odb
