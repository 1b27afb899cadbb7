# Worst slack per corner and check, the reset's own paths, and whether every
# net is routed

# Worst slack of one path search, or an error when it finds no path
proc worst_path_slack {args} {
  set ends [find_timing_paths {*}$args -sort_by_slack -group_path_count 1]
  if {[llength $ends] == 0} {
    error "corner_report.tcl: no path for find_timing_paths $args"
  }
  return [get_property [lindex $ends 0] slack]
}

set report [open $::env(REPORTS_DIR)/corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "corner $corner hold [format %.1f [worst_slack -min -corner $corner]]"

  # Release into every register, and from the pin into the synchronizer
  foreach {check delay} {recovery max removal min} {
    set slack [worst_path_slack -path_group asynchronous -path_delay $delay -corner $corner]
    puts $report "corner $corner $check [format %.1f $slack]"
    set slack [worst_path_slack -from [get_ports rst_ni] -path_group asynchronous \
                 -path_delay $delay -corner $corner]
    puts $report "corner $corner pin_$check [format %.1f $slack]"
  }

  # The pin reaches no output, so no path is the expected answer
  set ends [find_timing_paths -from [get_ports rst_ni] -to [all_outputs] -unconstrained \
              -path_delay min_max -corner $corner -sort_by_slack -group_path_count 1]
  if {[llength $ends] == 0} {
    puts $report "corner $corner reset_to_port none"
  } else {
    set slack [get_property [lindex $ends 0] slack]
    if {![string is double -strict $slack]} {
      set slack untimed
    } else {
      set slack [format %.1f $slack]
    }
    puts $report "corner $corner reset_to_port $slack"
  }

  set paths $::env(REPORTS_DIR)/reset_paths_$corner.rpt
  report_checks -path_group asynchronous -path_delay max -corner $corner -digits 1 \
    -fields {fanout} > $paths
  report_checks -path_group asynchronous -path_delay min -corner $corner -digits 1 \
    >> $paths
  report_checks -from [get_ports rst_ni] -to [all_outputs] -unconstrained -corner $corner \
    -digits 1 >> $paths
}
puts $report "routed [design_is_routed]"
close $report
