# Port clock latency from the clock tree on

# Find the earliest and latest register clock over the corners
sta::with_output_to_variable latency_report { report_clock_latency -clock [get_clocks clk] }
set latency_low {}
set latency_high {}
foreach line [split $latency_report "\n"] {
  if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
    lappend latency_low $low
    lappend latency_high $high
  }
}
if {[llength $latency_low] == 0} {
  error "port latency: no latency line in the clock latency report"
}
set low [tcl::mathfunc::min {*}$latency_low]
set high [tcl::mathfunc::max {*}$latency_high]

# Time the port budgets from the middle of that range
set port_latency [format %.1f [expr {($low + $high) / 2.0}]]
puts "port latency: registers take the clock from $low to $high ps, partners at $port_latency ps"
set_clock_latency -source $port_latency [get_clocks port_clk]

# Repair setup and hold against it, as the clock tree step would, then legalize
repair_timing_helper
detailed_placement
check_placement -verbose
