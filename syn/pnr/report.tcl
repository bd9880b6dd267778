# Sign-off figures of a routed unit, after the final extraction

set block [ord::get_db_block]

# Port clock on the routed tree
set ::port_clock_signoff 1
source [file join [file dirname [info script]] port_clock.tcl]
align_port_clock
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

# Recovery and removal
# The timer puts these checks in the asynchronous path group. We also count
# the set and clear pins that are not tied off and the checks on them, so
# that a reset left untimed shows up as a count short rather than as an
# empty group. A unit with no such pin reads none.
proc worst_async_slack {corner way from} {
  if {$from eq ""} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $way \
      -scenes $corner -group_path_count 1]
  } else {
    set paths [find_timing_paths -from $from -path_group asynchronous -path_delay $way \
      -scenes $corner -group_path_count 1]
  }
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

proc timed {slack} {
  return [expr {[string is double -strict $slack] && abs($slack) < 1e29}]
}

set async_pins 0
set recovery_checks 0
set removal_checks 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] ne "X"} {
    continue
  }
  incr async_pins
  if {[timed [get_property $pin slack_max]]} {
    incr recovery_checks
  }
  if {[timed [get_property $pin slack_min]]} {
    incr removal_checks
  }
}
puts $out "async_pins $async_pins"
puts $out "recovery_checks $recovery_checks"
puts $out "removal_checks $removal_checks"
foreach corner $::env(CORNERS) {
  puts $out "recovery_slack_ps $corner [worst_async_slack $corner max {}]"
  puts $out "removal_slack_ps $corner [worst_async_slack $corner min {}]"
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
  puts $out "recovery_slack_ps $corner [worst_async_slack $corner max $registers]"
  puts $out "removal_slack_ps $corner [worst_async_slack $corner min $registers]"
}
puts $out "section end"
close $out

# Worst paths per corner, for reading
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/bz_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 5 \
    > $::env(REPORTS_DIR)/bz_hold_$corner.rpt
  report_checks -path_group asynchronous -path_delay min_max -scenes $corner \
    -group_path_count 5 > $::env(REPORTS_DIR)/bz_async_$corner.rpt
}

# Every port at WC, for the budget check between units: worst setup slack,
# then the clock arrival at the register behind the port (launch for an
# output, capture for an input) and the port's own delay measured from that
# register's clock. An output delay runs from the launch clock to the port. An
# input delay runs from the port to the capture clock and holds the setup time
# and the uncertainty. A port whose worst path goes through to another port
# reads "through", and one with no timed path (a constant output, an unused
# input) reads none.
proc port_figures {port direction period} {
  if {$direction eq "input"} {
    set ends [find_timing_paths -from $port -path_delay max -scenes WC -group_path_count 1]
  } else {
    set ends [find_timing_paths -to $port -path_delay max -scenes WC -group_path_count 1]
  }
  set worst {}
  foreach end $ends {
    if {$worst eq "" || [get_property $end slack] < [get_property $worst slack]} {
      set worst $end
    }
  }
  if {$worst eq "" || abs([get_property $worst slack]) > 1e6} {
    return "none none none"
  }
  set slack [format %.1f [get_property $worst slack]]
  set points [get_property $worst points]
  set port_arrival [get_property [lindex $points [expr {$direction eq "input" ? 0 : "end"}]] arrival]
  if {$direction eq "input"} {
    set clock_pin [get_property $worst endpoint_clock_pin]
    if {$clock_pin eq "" || [get_property $clock_pin is_port]} {
      return "$slack through through"
    }
    set latency [get_property $clock_pin arrival_max_rise]
    set delay [expr {[get_property $worst arrival] - $port_arrival
                     + $period + $latency - [get_property $worst required]}]
  } else {
    set start [get_property $worst startpoint]
    if {[get_property $start is_port]} {
      return "$slack through through"
    }
    # The startpoint is the register's output: take its clock pin
    set latency ""
    foreach pin [get_pins -of_objects [get_property $start instance]] {
      if {[get_property $pin is_register_clock] || [get_property $pin is_clock]} {
        set latency [get_property $pin arrival_max_rise]
      }
    }
    if {$latency eq ""} {
      return "$slack none none"
    }
    set delay [expr {$port_arrival - $latency}]
  }
  return "$slack [format %.1f $latency] [format %.1f $delay]"
}

set period [get_property [get_clocks clk] period]
set out [open $::env(REPORTS_DIR)/bz_ports.rpt w]
puts $out "design [$block getName]"
puts $out "period_ps [format %.1f $period]"
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  set direction [get_property $port direction]
  puts $out "port $name $direction [port_figures $port $direction $period]"
}
puts $out "end"
close $out
