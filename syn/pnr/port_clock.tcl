# Port delays from the built clock tree
#
# The port budgets are set against clk_ports, which stands for the registers
# of the scheduler and front end on a tree like ours. Once our tree is built,
# the budgets are moved onto the clk register whose arrival is nearest the
# tree's mean, with -reference_pin, so that a path through a port is charged
# the tree once and the reference follows the tree at every corner. A virtual
# clock's latency would be one number for both corners. The stock repair of
# this step is skipped and run here afterwards, so that hold is not padded
# against port delays that leave out the tree.
set_propagated_clock [get_clocks clk]

set arrival_sum 0.0
set arrival_count 0
set arrival_min ""
set arrival_max ""
set arrivals {}
foreach pin [get_pins [all_registers -clock [get_clocks clk] -clock_pins]] {
  set arrival [get_property $pin arrival_max_rise]
  if {![string is double -strict $arrival] || abs($arrival) > 1e6} {
    continue
  }
  lappend arrivals $pin $arrival
  set arrival_sum [expr {$arrival_sum + $arrival}]
  incr arrival_count
  if {$arrival_min eq "" || $arrival < $arrival_min} { set arrival_min $arrival }
  if {$arrival_max eq "" || $arrival > $arrival_max} { set arrival_max $arrival }
}
if {$arrival_count == 0} {
  error "port_clock.tcl: no register clock pin of clk has an arrival"
}
set arrival_mean [expr {$arrival_sum / $arrival_count}]
set reference ""
foreach {pin arrival} $arrivals {
  if {$reference eq "" || abs($arrival - $arrival_mean) < abs($reference_arrival - $arrival_mean)} {
    set reference $pin
    set reference_arrival $arrival
  }
}

# The shares of the period are those of the constraints' port budgets. The
# PRAC alert keeps its false path on clk_ports.
set period [get_property [get_clocks clk] period]
set inputs [get_ports rst_ni]
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ni {rst_ni prac_alert_i}} {
    lappend inputs $port
  }
}
unset_input_delay -clock [get_clocks clk_ports] $inputs
unset_output_delay -clock [get_clocks clk_ports] [all_outputs]
foreach {limit share} {-max 0.40 -min 0.05} {
  set_input_delay -clock [get_clocks clk] -reference_pin $reference $limit \
    [expr {$share * $period}] $inputs
  set_output_delay -clock [get_clocks clk] -reference_pin $reference $limit \
    [expr {$share * $period}] [all_outputs]
}

set report [open $::env(REPORTS_DIR)/port_clock.rpt w]
puts $report [format "sinks %d" $arrival_count]
puts $report [format "arrival %.1f %.1f" $arrival_min $arrival_max]
puts $report [format "mean %.1f" $arrival_mean]
puts $report [format "reference %s %.1f" [get_full_name $reference] $reference_arrival]
close $report
puts [format "port delays on %s at %.1f ps, tree mean %.1f ps from %d sinks (%.1f to %.1f ps)" \
        [get_full_name $reference] $reference_arrival $arrival_mean $arrival_count \
        $arrival_min $arrival_max]

# Stock repair of the clock tree step
repair_timing_helper
detailed_placement
check_placement -verbose
