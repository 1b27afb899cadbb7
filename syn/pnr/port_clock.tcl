# Port clock latency from the built tree
#
# The port budgets are set against clk_ports, which stands for the registers
# of the scheduler and front end on a tree like ours. Once our tree is built,
# its source latency is set to the mean arrival of clk at our registers. A
# virtual clock keeps only a source latency past this step, so -source is
# needed. The stock repair of this step is skipped and run here afterwards,
# so that hold is not padded against a port clock of latency 0.
set_propagated_clock [get_clocks clk]

set arrival_sum 0.0
set arrival_count 0
set arrival_min ""
set arrival_max ""
foreach pin [get_pins [all_registers -clock [get_clocks clk] -clock_pins]] {
  set arrival [get_property $pin arrival_max_rise]
  if {![string is double -strict $arrival] || abs($arrival) > 1e6} {
    continue
  }
  set arrival_sum [expr {$arrival_sum + $arrival}]
  incr arrival_count
  if {$arrival_min eq "" || $arrival < $arrival_min} { set arrival_min $arrival }
  if {$arrival_max eq "" || $arrival > $arrival_max} { set arrival_max $arrival }
}
if {$arrival_count == 0} {
  error "port_clock.tcl: no register clock pin of clk has an arrival"
}
set port_latency [expr {$arrival_sum / $arrival_count}]
set_clock_latency -source $port_latency [get_clocks clk_ports]

set report [open $::env(REPORTS_DIR)/port_clock.rpt w]
puts $report [format "sinks %d" $arrival_count]
puts $report [format "arrival %.1f %.1f" $arrival_min $arrival_max]
puts $report [format "port latency %.1f" $port_latency]
close $report
puts [format "port clock latency %.1f ps from %d sinks (%.1f to %.1f ps)" \
        $port_latency $arrival_count $arrival_min $arrival_max]

# Stock repair of the clock tree step
repair_timing_helper
detailed_placement
check_placement -verbose
