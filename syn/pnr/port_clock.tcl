# Port clock from the clock tree on

# Find the flip-flop whose clock arrives at the median of a sample of every eighth one
set arrivals {}
set index 0
foreach pin [all_registers -clock_pins] {
  incr index
  if {$index % 8 != 0 || [get_property $pin name] ne "CLK"} {
    continue
  }
  lappend arrivals [list [get_property $pin arrival_max] $pin]
}
if {[llength $arrivals] == 0} {
  error "port clock: no flip-flop clock pin found"
}
lassign [lindex [lsort -real -index 0 $arrivals] [expr {[llength $arrivals] / 2}]] arrival median_pin
puts "port clock: taken at [get_full_name $median_pin], the median of [llength $arrivals] flip-flops"

# Define the port clock anew on that pin, so that in every corner it comes with the tree's own
# latency; the port delays stay with it
create_generated_clock -name port_clk -master_clock clk -source [get_ports clk] -divide_by 1 \
  -add $median_pin
unset_clock_latency -source [get_clocks port_clk]
set_propagated_clock [get_clocks port_clk]

# Repair setup and hold against it, as the clock tree step would, then legalize
repair_timing_helper
detailed_placement
check_placement -verbose
