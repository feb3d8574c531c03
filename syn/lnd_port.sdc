# Port front end constraints for synthesis

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Link times
# Each link to the crossbar or the partition control has the time after the clock edge by which
# its driver settles it, the same as in the layout's constraints (syn/pnr/constraint.sdc), which
# give the split of the block's synthesis for each. An output must settle by its time (output -max
# is the period less the time), and an input arrives at it (input -max), so the port and its
# partner share one period on each link. The request link leaves the port's link register by
# 450 ps, and the crossbar's ready, which depends on it, arrives at 930 ps. The enable comes
# through the block's AND of the slices' reset clear.
array set link_time {
  port_xbar_req_valid   450
  port_xbar_req_slice   450
  port_xbar_req_flit    450
  xbar_port_req_ready   930
  xbar_port_rsp_valid   600
  xbar_port_rsp_beat    600
  xbar_port_wack_valid 1335
  xbar_port_wack       1335
  ctrl_port_enable      845
  ctrl_port_masks      1045
}

# AXI4 slave ports
# The AXI4 partner registers its side of each channel, which leaves it a fifth of the period for
# its clock-to-output or setup and the wires, as in the block's constraints.
set block_port_delay [expr {0.2 * $clock_period}]

# Port budgets
# Every input but the clock and the reset is timed. A partner flip-flop can launch as early as
# 30 ps after the edge at the fast corner (input -min), and one that captures holds for 10 ps
# (output -min).
set input_min_delay 30
set output_min_delay 10

set input_groups [dict create]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name in {clk rst_n}} {
    continue
  }
  set link [regsub {\[.*$} $name {}]
  if {[info exists link_time($link)]} {
    dict lappend input_groups $link_time($link) $port
  } else {
    dict lappend input_groups $block_port_delay $port
  }
}
dict for {delay ports} $input_groups {
  set_input_delay -max $delay -clock clk $ports
  set_input_delay -min $input_min_delay -clock clk $ports
}

set output_groups [dict create]
foreach port [all_outputs] {
  set link [regsub {\[.*$} [get_full_name $port] {}]
  if {[info exists link_time($link)]} {
    dict lappend output_groups [expr {$clock_period - $link_time($link)}] $port
  } else {
    dict lappend output_groups $block_port_delay $port
  }
}
dict for {delay ports} $output_groups {
  set_output_delay -max $delay -clock clk $ports
  set_output_delay -min $output_min_delay -clock clk $ports
}

# Reset
# The reset comes from the block's reset synchronizer and is not buffered before placement, so
# synthesis times data pins only. The layout times recovery and removal once the reset tree is
# built.
set_input_delay -max $block_port_delay -clock clk [get_ports rst_n]
set_input_delay -min $input_min_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
