# gatesyn script of make synth, driven by the SYN_* variables of syn/synth.mk

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Flatten a .f list into include folders and sources
proc read_list {list_file incdirs_var files_var} {
  upvar $incdirs_var incdirs
  upvar $files_var files
  set handle [open $list_file r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_list [lindex $words $index] incdirs files
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] "+"] {
        if {$dir ne "" && [lsearch -exact $incdirs $dir] < 0} {
          lappend incdirs $dir
        }
      }
    } else {
      lappend files $word
    }
  }
}

set top [env_or SYN_TOP bz_central_top]
set reset [env_or SYN_RESET rst_n]
set file_list [env_or SYN_FILES syn/central_syn.f]
set sdc [env_or SYN_SDC syn/bz.sdc]
set libs [env_or SYN_LIBS ""]
set lefs [env_or SYN_LEFS ""]
set dont_use [env_or SYN_DONT_USE ""]
set threads [env_or SYN_THREADS 2]
set out [env_or SYN_OUT build/synth]
set margin [env_or SYN_MARGIN 0.15]
set stages [env_or SYN_STAGES ""]

file mkdir $out
set_thread_count $threads

# Libraries, macros last because the first file sets the units
foreach lib $libs {
  read_liberty $lib
}
foreach lef $lefs {
  read_lef $lef
}
if {$dont_use ne ""} {
  set_dont_use -quiet $dont_use
}
set_design_rules -same_polarity
set_reset_inputs $reset

set incdirs {}
set files {}
read_list $file_list incdirs files
set read_args [list -top $top]
foreach dir $incdirs {
  lappend read_args -include $dir
}
read_rtl {*}$read_args $files
link_design $top

read_sdc $sdc

# gatesyn keeps no margin and trades every spare picosecond for area, while
# the reports below time wires by fan-out and leave buffers out, so that long
# adder chains come out 5 to 10% late there. It takes paths between
# registers as 15% longer; the reports still time the constraints as given.
set_layout_estimate -figures [list derate $margin]

set start [clock seconds]
# The stage folder carries the hints of the equivalence check
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}
set elapsed [expr {[clock seconds] - $start}]

write_netlist $out/$top.v

# Reports
set summary [open $out/summary.rpt w]
puts $summary "top $top"
puts $summary "synthesize_seconds $elapsed"
puts $summary "margin $margin"
close $summary

report_results > $out/results.rpt
report_worst_slack -max > $out/wns.rpt
report_tns -max >> $out/wns.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 40 > $out/timing_paths.rpt
report_checks -group_path_count 100000 -slack_max 0 -format end > $out/timing_violators.rpt
report_cell_usage -flat > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt

# Setup at data pins only. Before placement the reset nets are unbuffered, so
# recovery checks at asynchronous pins are left to the timing after layout.
proc data_endpoints {} {
  set pins [dict create]
  foreach pin [all_registers -data_pins] {
    dict set pins [get_full_name $pin] $pin
  }
  foreach cell [get_cells -filter "is_macro==true"] {
    foreach pin [get_pins -of_objects $cell -filter "direction==input"] {
      if {![get_property $pin is_register_clock]} {
        dict set pins [get_full_name $pin] $pin
      }
    }
  }
  foreach port [all_outputs] {
    dict set pins [get_full_name $port] $port
  }
  return [dict values $pins]
}

set endpoints [data_endpoints]
set worst 1e30
set failing 0
set timed 0
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  incr timed
  if {$slack < $worst} {
    set worst $slack
  }
  if {$slack < 0} {
    incr failing
  }
}
set summary [open $out/data_setup.rpt w]
puts $summary "endpoints [llength $endpoints]"
puts $summary "timed $timed"
puts $summary "worst_slack [format %.4f $worst]"
puts $summary "failing $failing"
close $summary
report_checks -to $endpoints -group_path_count 10000000 -slack_max 0 -format end -as_given > $out/data_violators.rpt
report_checks -to $endpoints -path_count 1 -as_given > $out/data_worst_path.rpt
