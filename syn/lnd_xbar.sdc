# Crossbar constraints for synthesis

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Link times
# Each link to a port or a slice has the time after the clock edge by which its driver settles
# it, the same as in the layout's constraints (syn/pnr/constraint.sdc), which give the split of
# the block's synthesis for each. An output must settle by its time (output -max is the period
# less the time), and an input arrives at it (input -max), so the crossbar and its partner share
# one period on each link. The queue heads must settle by 745 ps, because the slice's S0 arbiter
# turns them into the issue grant, which arrives back at 2,005 ps. The ports' request links
# arrive at 450 ps, and the ready that the crossbar computes from them must settle by 930 ps.
array set link_time {
  port_xbar_req_valid    450
  port_xbar_req_slice    450
  port_xbar_req_flit     450
  xbar_port_req_ready    930
  xbar_port_rsp_valid    600
  xbar_port_rsp_beat     600
  xbar_port_wack_valid  1335
  xbar_port_wack        1335
  xbar_slice_req_valid   745
  xbar_slice_req         745
  xbar_slice_rsp_credit  900
  slice_xbar_req_issue  2005
  slice_xbar_req_commit 1635
  slice_xbar_req_rewind 1425
  slice_xbar_rsp_valid   790
  slice_xbar_rsp_beat   1650
  slice_xbar_wack_valid 1490
  slice_xbar_wack       1490
}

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
  dict lappend input_groups $link_time([regsub {\[.*$} $name {}]) $port
}
dict for {delay ports} $input_groups {
  set_input_delay -max $delay -clock clk $ports
  set_input_delay -min $input_min_delay -clock clk $ports
}

set output_groups [dict create]
foreach port [all_outputs] {
  set link [regsub {\[.*$} [get_full_name $port] {}]
  dict lappend output_groups [expr {$clock_period - $link_time($link)}] $port
}
dict for {delay ports} $output_groups {
  set_output_delay -max $delay -clock clk $ports
  set_output_delay -min $output_min_delay -clock clk $ports
}

# Reset
# The reset comes from the block's reset synchronizer and is not buffered before placement, so
# synthesis times data pins only. The layout times recovery and removal once the reset tree is
# built.
set_input_delay -max [expr {0.2 * $clock_period}] -clock clk [get_ports rst_n]
set_input_delay -min $input_min_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
