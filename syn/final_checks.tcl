# Checks of the routed layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set path_count 20
set report $::env(REPORTS_DIR)/final_checks.rpt
file delete -force $::env(REPORTS_DIR)/final_paths.rpt
set out [open $report w]
set failures {}

proc note {out text} {
  puts "final_checks: $text"
  puts $out $text
}

# Count signal nets with two or more pins and no routed wire
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr open_nets
    if {$open_nets <= $path_count} {
      puts $out "open net [$net getName]"
    }
  }
}
note $out "nets without a route: $open_nets"
if {$open_nets > 0} {
  lappend failures "open nets"
}

# Count the violations that the router left
set drc_count 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $handle
} else {
  lappend failures "no router DRC report"
}
note $out "router DRC violations: $drc_count"
if {$drc_count > 0} {
  lappend failures "router DRC"
}

# Count the transition and load violations, the limits at the ports included
set slew_count [sta::max_slew_violation_count]
set cap_count [sta::max_capacitance_violation_count]
note $out "transition limit violations: $slew_count"
note $out "capacitance limit violations: $cap_count"
if {$slew_count > 0} {
  lappend failures "transition limits"
}
if {$cap_count > 0} {
  lappend failures "capacitance limits"
}

# Name the block of a pin by up to two levels of its instance path
proc block_of {pin} {
  set instance [string range $pin 0 [expr {[string last / $pin] - 1}]]
  set levels [lrange [split $instance .] 0 end-1]
  if {[llength $levels] == 0} {
    return "(top)"
  }
  return [join [lrange $levels 0 1] .]
}

# Take setup and hold at each corner, with the failing endpoints by block
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    note $out [format "%s %s: worst slack %.1f ps, total negative slack %.1f ps" \
      $corner $check $worst $total]
    if {$worst >= 0} {
      continue
    }
    lappend failures "$corner $check"

    set rows {}
    array unset blocks
    foreach path_end [find_timing_paths -path_delay $min_max -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set slack [get_property $path_end slack]
      set endpoint [get_full_name [get_property $path_end endpoint]]
      lappend rows [list $slack \
        [get_full_name [get_property $path_end startpoint]] $endpoint]
      set block [block_of $endpoint]
      if {![info exists blocks($block)]} {
        set blocks($block) [list 0 $slack]
      }
      lassign $blocks($block) count block_worst
      set blocks($block) [list [incr count] [expr {min($block_worst, $slack)}]]
    }
    note $out "$corner $check: [llength $rows] failing endpoints"
    foreach block [lsort [array names blocks]] {
      lassign $blocks($block) count block_worst
      puts $out [format "  %-40s %6d endpoints, worst %8.1f ps" $block $count $block_worst]
    }
    foreach row [lrange [lsort -real -index 0 $rows] 0 [expr {$path_count - 1}]] {
      puts $out [format "  %s %s %9.1f  %s -> %s" $corner $check {*}$row]
    }
  }
}

# Write the worst paths in full, for the cases that go back to the designers
set paths_report $::env(REPORTS_DIR)/final_paths.rpt
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -path_delay $min_max -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $paths_report
  }
}
report_check_types -max_slew -max_capacitance -violators >> $paths_report
note $out "worst paths in full: $paths_report"

# Pass only with every check met
if {[llength $failures] == 0} {
  note $out "PASS"
  close $out
  exit 0
}
note $out "FAIL: [join $failures {, }]"
close $out
exit 1
