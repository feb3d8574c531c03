# Unit constraints for the layout

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Clock of the partner flip-flops at the unit's ports
# The partners sit on the block's clock tree with this unit's registers. Up to the clock tree
# both clocks are ideal. From then on syn/pnr/port_clock.tcl takes the port clock from the tree at
# the unit's median flip-flop, so the port budgets are not spent on the tree's insertion delay.
create_clock -name port_clk -period $clock_period

# Link times between units
# Each link between two units has one time after the clock edge by which its driver settles it.
# The driving unit gets that time as its output budget (output -max is the period less the
# time), and the receiving unit gets the rest of the period (input -max is the time), so the two
# sides of a link add up to one period. A path that passes through a unit and returns, such as a
# crossbar queue head through the slice's S0 arbiter into the issue pointer, gets the difference
# of its two link times in that unit.
#
# The times come from the worst paths over each link in the synthesis of the whole block at 1024
# sets with the unit borders kept in place (make pnr-links): the driver's arrival at the border,
# and the receiver's delay from there to its flip-flop with setup. Each side keeps its own delay
# plus half of the spare time, and the three parts of a round trip a third of it. The figures of
# synthesis (driver / receiver, ps) follow the table.
array set link_time {
  port_xbar_req_valid       450
  port_xbar_req_slice       450
  port_xbar_req_flit        450
  xbar_port_req_ready       930
  xbar_port_rsp_valid       600
  xbar_port_rsp_beat        600
  xbar_port_wack_valid     1335
  xbar_port_wack           1335
  xbar_slice_req_valid      745
  xbar_slice_req            745
  xbar_slice_rsp_credit     900
  slice_xbar_req_issue     2005
  slice_xbar_req_commit    1635
  slice_xbar_req_rewind    1425
  slice_xbar_rsp_valid      790
  slice_xbar_rsp_beat      1650
  slice_xbar_wack_valid    1490
  slice_xbar_wack          1490
  slice_ctrl_clear_done     680
  ctrl_clear_done           845
  ctrl_port_enable          845
  slice_ctrl_wb_err_valid   725
  slice_ctrl_wb_err         725
  slice_ctrl_hit_valid     1335
  slice_ctrl_hit_part      1335
  slice_ctrl_occ            480
  slice_ctrl_ecc_err_valid  720
  slice_ctrl_ecc_err        720
  slice_ctrl_ecc_corr_valid 320
  slice_maint_done         1235
  slice_stash_pf_ready      965
  slice_stash_pf_done_valid 1235
  slice_stash_pf_done_err  1235
  maint_slice_start         985
  maint_slice_cmd           985
  stash_slice_pf_valid     1925
  stash_slice_pf           1925
  ctrl_port_masks          1045
}
# Port request link: port 131 from its link register / crossbar 163 to the ready and 1,355 back
# in the port. Crossbar ready 288 / port 1,355. Responses and write acks: crossbar 278 / port
# 1,679, and 105 / 43.
# Slice request link: crossbar 613 from a queue head / slice 1,130 through the S0 arbiter to the
# issue grant / crossbar 465 into the issue pointer, the worst round trip. Paths from the request
# valid take up to 520 in the crossbar after the grant, within the 599 that the issue time
# leaves. Commit 1,065 / 396, rewind 1,090 / 844, response valid 490 / 1,516, response beat 894 /
# 198, write ack 521 / 150, credit 114 / 916.
# Reset clear: slice 206 / 165 in the block's AND of the slices / port 1,284. The receivers
# therefore take the link 165 ps later than the slice settles it.
# Slice to partition control: write-back errors 142 / 1,291, hits 105 / 43, occupancy 142 /
# 1,788, ECC errors 119 / 1,285, corrected ECC 121 / 2,081, flush done 104 / 235, prefill done
# 158 / 288.
# Prefill request: stash engine 1,732 through its slot choice / slice 490. Prefill ready: slice
# 199 / stash engine 872, and 357 through the engine back to the request.
# Maintenance command: maintenance engine 139 / slice 773. Partition masks: partition control
# 282 / at most 795 in the port.

# Ports of the block
# The AXI4 and APB partners register their side of each channel, which leaves them a fifth of
# the period for their clock-to-output or setup and the wires, as in the block's constraints.
set block_port_delay [expr {0.2 * $clock_period}]

# Port budgets
# A flip-flop on the far side can launch 30 ps after the edge at the fast corner (input -min),
# and one that captures holds for 10 ps (output -min).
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
  set_input_delay -max $delay -clock port_clk $ports
  set_input_delay -min $input_min_delay -clock port_clk $ports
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
  set_output_delay -max $delay -clock port_clk $ports
  set_output_delay -min $output_min_delay -clock port_clk $ports
}

# Reset
# The reset comes from the block's reset synchronizer, a flip-flop on the same clock. Before
# placement its net is not buffered, so only data pins are timed and recovery and removal are
# false paths. The clock tree step takes these paths back and times them on the buffered net.
set reset_port [get_ports rst_n]
set_input_delay -max $block_port_delay -clock port_clk $reset_port
set_input_delay -min $input_min_delay -clock port_clk $reset_port
set_false_path -from $reset_port
