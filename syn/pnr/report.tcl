# Sign-off figures of a routed unit, after the final extraction

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/bz_signoff.rpt w]

# Logic cells and macros, without taps, fillers and decaps
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller]
            && ![string match "TAPCELL*" [$master getName]]
            && ![string match "DECAP*" [$master getName]]} {
    incr cells
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

puts $out "section design"
puts $out "design [$block getName]"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "area_um2 [format %.1f [sta::format_area [rsz::design_area] 0]]"
puts $out "unrouted_nets $unrouted"

puts $out "section timing"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check way} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $way]]
    set tns [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $way]]
    puts $out "${check}_slack_ps $corner [format %.1f $slack]"
    puts $out "${check}_tns_ps $corner [format %.1f $tns]"
  }
}

# The same between registers alone, to tell port paths from internal ones
puts $out "section internal"
set registers [all_registers]
set data_pins [all_registers -data_pins]
foreach corner $::env(CORNERS) {
  foreach {check way} {setup max hold min} {
    set paths [find_timing_paths -from $registers -to $data_pins -path_delay $way \
      -scenes $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $out "${check}_slack_ps $corner none"
    } else {
      puts $out "${check}_slack_ps $corner [format %.1f [get_property [lindex $paths 0] slack]]"
    }
  }
}
puts $out "section end"
close $out

# Worst paths per corner, for reading
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/bz_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 5 \
    > $::env(REPORTS_DIR)/bz_hold_$corner.rpt
}

# Worst setup slack of every port at WC, for the budget check between units.
# A port with no timed path (a constant output, an unused input) reads none.
set out [open $::env(REPORTS_DIR)/bz_ports.rpt w]
puts $out "design [$block getName]"
puts $out "period_ps [format %.1f [get_property [get_clocks clk] period]]"
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  set slack [get_property $port slack_max]
  if {$slack eq "INF" || $slack eq "-INF" || abs($slack) > 1e6} {
    set slack none
  } else {
    set slack [format %.1f $slack]
  }
  puts $out "port $name [get_property $port direction] $slack"
}
puts $out "end"
close $out
