# Feedthrough pin pairs

# Pair every output that one input drives through buffers alone, and keep the two
# pins side by side on the edge. The floorplan removes the buffers, so nothing else
# pulls such a pair together, and pins placed apart route straight across the die.
set pairs 0
foreach output [all_outputs] {
  set starts [get_fanin -to $output -flat -startpoints_only]
  if { [llength $starts] != 1 } {
    continue
  }
  set input [lindex $starts 0]
  if { ![$input is_top_level_port] || ![$input is_driver] } {
    continue
  }
  set_io_pin_constraint -group -order \
    -pin_names [list [get_full_name $input] [get_full_name [lindex $output 0]]]
  incr pairs
}
puts "io_feedthrough: $pairs input and output pins placed in pairs"
