# Report reader of a finished ribbon_trace layout (make pnr), run by openroad
# in the flow's environment: the router's and the final report's metrics, and
# the final database timed at each corner with its extracted parasitics.
# Prints the figures; exits 1 on a failed check or on anything it can't read.
package require json

set log_dir $::env(RT_PNR_LOGS)
set report_dir $::env(RT_PNR_REPORTS)
set failures {}

proc bail {msg} {
  puts "pnr: FAILED: $msg"
  exit 1
}

proc check {ok msg} {
  if { !$ok } {
    lappend ::failures $msg
  }
}

proc read_metrics {name} {
  set path $::log_dir/$name
  if { ![file readable $path] } {
    bail "no $path"
  }
  set fh [open $path]
  set text [read $fh]
  close $fh
  if { [catch { json::json2dict $text } metrics] } {
    bail "cannot parse $path"
  }
  return [list $name $metrics]
}

proc metric {source key} {
  lassign $source name metrics
  if { ![dict exists $metrics $key] } {
    bail "$name has no $key"
  }
  set value [dict get $metrics $key]
  if { ![string is double -strict $value] } {
    bail "$name: $key is not a number: $value"
  }
  return $value
}

# Router and final-report metrics.
set route [read_metrics 5_2_route.json]
set final [read_metrics 6_report.json]
set drc [metric $route detailedroute__route__drc_errors]
set cells [metric $final finish__design__instance__count__stdcell]
set area [metric $final finish__design__instance__area__stdcell]
set die [metric $final finish__design__die__area]
set util [metric $final finish__design__instance__utilization]
check [expr { $drc == 0 }] "router DRC violations: $drc"

# Cells after synthesis, from Yosys's statistics.
set stat_path $report_dir/synth_stat.txt
if { ![file readable $stat_path] } {
  bail "no $stat_path"
}
set fh [open $stat_path]
set stat_text [read $fh]
close $fh
if { ![regexp -line {^\s*([0-9]+)\s+\S+\s+cells$} $stat_text -> synth_cells] } {
  bail "no cell count in $stat_path"
}

# The final database, as the flow's final report loads it.
source $::env(SCRIPTS_DIR)/load.tcl
foreach file {6_final.odb 6_final.sdc 6_final.spef} {
  if { ![file readable $::env(RESULTS_DIR)/$file] } {
    bail "no $::env(RESULTS_DIR)/$file"
  }
}
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Every signal net with two or more pins has wires.
set n_nets 0
set n_open 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  incr n_nets
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr n_open
  }
}
check [expr { $n_nets > 0 && $n_open == 0 }] "nets without wires: $n_open"

set n_antenna [check_antennas]
check [expr { $n_antenna == 0 }] "antenna violations: $n_antenna"

# The constraints are the ones the requirements state: a 20 ns clock and a
# delay on every other port.
set clocks [all_clocks]
check [expr { [llength $clocks] == 1 }] "clocks: [llength $clocks], not one"
set period [get_property [lindex $clocks 0] period]
check [expr { abs($period - 20.0) < 1e-6 }] "clock period $period ns, not 20 ns"
check [check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints \
  -loops] "timing setup problems (above)"

set corner_text {}
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  check [expr { $setup >= 0 }] "setup slack $setup ns at the $corner corner"
  check [expr { $hold >= 0 }] "hold slack $hold ns at the $corner corner"
  lappend corner_text [format "%s setup %+.3f ns, hold %+.3f ns" $corner $setup $hold]
}
if { [llength $corner_text] < 2 } {
  bail "corners: $::env(CORNERS), not slow and fast"
}

# Host-bus ports (flow/constraint.sdc gives them the host's own figures):
# the worst path through them, per corner, setup and hold, for the record.
set bus_in [get_ports -quiet {i_bus_* i_hb_*}]
set bus_out [get_ports -quiet {o_hb_*}]
proc bus_slack {dir ports corner delay} {
  set paths [find_timing_paths $dir $ports -path_delay $delay -corner $corner]
  if { [llength $paths] == 0 } {
    bail "no timed path $dir the host-bus ports at the $corner corner"
  }
  return [get_property [lindex $paths 0] slack]
}
set bus_text {}
foreach corner $::env(CORNERS) {
  foreach {dir ports name} [list -from $bus_in inputs -to $bus_out outputs] {
    if { [llength $ports] == 0 } {
      continue
    }
    lappend bus_text [format "%s %s setup %+.3f ns, hold %+.3f ns" $corner $name \
      [bus_slack $dir $ports $corner max] [bus_slack $dir $ports $corner min]]
  }
}
# The flow's own figures, worst over the corners, for comparison.
set flow_setup [metric $final finish__timing__setup__ws]
set flow_hold [metric $final finish__timing__hold__ws]

puts [format "pnr: nets: %d signal nets, %d without wires" $n_nets $n_open]
puts [format "pnr: router DRC violations %d, antenna violations %d" $drc $n_antenna]
puts "pnr: worst slack at a [format %.1f $period] ns clock: [join $corner_text {; }]"
if { [llength $bus_text] > 0 } {
  puts "pnr: worst slack through the host-bus ports: [join $bus_text {; }]"
}
puts [format "pnr: worst slack in the flow's final report: setup %+.3f ns, hold %+.3f ns" \
  $flow_setup $flow_hold]
puts [format "pnr: %d cells after synthesis, %d standard cells placed, %.4f mm2 of cells on a %.4f mm2 die (%.0f %%)" \
  $synth_cells $cells [expr { $area / 1e6 }] [expr { $die / 1e6 }] [expr { $util * 100 }]]
if { [llength $failures] > 0 } {
  foreach failure $failures {
    puts "pnr: FAILED: $failure"
  }
  exit 1
}
puts "pnr: PASSED"
exit 0
