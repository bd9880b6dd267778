# Port clock at the unit's own clock tree, then the repair after the tree

# The constraints give the port clock one latency for every unit and both
# corners. We set it to this unit's own tree at WC, the median late arrival at
# the register clock pins, and widen the output minimum delay by the tree's
# difference between WC and BC (median early arrival), so that an output at
# BC is held 30 ps after its own edge, as the constraints' figures intend.
proc align_port_clock {} {
  set clock_pins [all_registers -clock_pins]
  set stride [expr {max(1, [llength $clock_pins] / 20000)}]
  set late {}
  set early {}
  for {set index 0} {$index < [llength $clock_pins]} {incr index $stride} {
    set pin [lindex $clock_pins $index]
    lappend late [get_property $pin arrival_max_rise]
    lappend early [get_property $pin arrival_min_rise]
  }
  set late [lsort -real $late]
  set early [lsort -real $early]
  set tree_wc [lindex $late [expr {[llength $late] / 2}]]
  set tree_bc [lindex $early [expr {[llength $early] / 2}]]
  set port_out_min [expr {$tree_wc - $tree_bc + 20}]
  set_clock_latency -source $tree_wc [get_clocks clk_port]
  set_output_delay -min $port_out_min -clock clk_port [all_outputs]
  puts [format "port clock: tree %.1f ps at WC, %.1f ps at BC, output minimum delay %.1f ps" \
    $tree_wc $tree_bc $port_out_min]
}

# The sign-off report aligns the port clock again on the routed tree, which
# comes out up to 120 ps faster than the estimate after clock tree synthesis
if {[info exists ::port_clock_signoff]} {
  return
}

align_port_clock
if {[info exists ::env(BZ_HOLD_BUFFER_PERCENT)]} {
  repair_timing_helper -max_buffer_percent $::env(BZ_HOLD_BUFFER_PERCENT)
} else {
  repair_timing_helper
}
detailed_placement
check_placement -verbose
