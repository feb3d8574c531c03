# Unit constraints for the layout

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Clock of the partner flip-flops at the unit's ports
# The partners sit on the block's clock tree with this unit's registers. Up to the clock tree
# both clocks are ideal. From then on syn/pnr/port_clock.tcl takes the port clock from the tree at
# the unit's median flip-flop, so the port budgets are not spent on the tree's insertion delay.
create_clock -name port_clk -period $clock_period

# Port budgets
# A unit port faces another unit, or an AXI4 or APB partner that registers its side, as in the
# block's synthesis constraints. The slice and the crossbar give the logic beyond their links 30%
# of the period, the other units 20% (input and output -max). A flip-flop on the far side can
# launch 30 ps after the edge at the fast corner (input -min), and one that captures holds for
# 10 ps (output -min).
set design_name [current_design]
if {$design_name in {lnd_slice lnd_xbar}} {
  set port_max_delay [expr {0.3 * $clock_period}]
} else {
  set port_max_delay [expr {0.2 * $clock_period}]
}
set input_min_delay 30
set output_min_delay 10

set clock_port [get_ports clk]
set reset_port [get_ports rst_n]
set data_inputs [list]
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}

set_input_delay -max $port_max_delay -clock port_clk $data_inputs
set_input_delay -min $input_min_delay -clock port_clk $data_inputs
set_output_delay -max $port_max_delay -clock port_clk [all_outputs]
set_output_delay -min $output_min_delay -clock port_clk [all_outputs]

# Reset
# The reset comes from the block's reset synchronizer, a flip-flop on the same clock. Before
# placement its net is not buffered, so only data pins are timed and recovery and removal are
# false paths. The clock tree step takes these paths back and times them on the buffered net.
set_input_delay -max $port_max_delay -clock port_clk $reset_port
set_input_delay -min $input_min_delay -clock port_clk $reset_port
set_false_path -from $reset_port
