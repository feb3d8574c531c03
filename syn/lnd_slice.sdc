# Slice constraints for synthesis

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Link times
# Each link to another unit has the time after the clock edge by which its driver settles it, the
# same as in the layout's constraints (syn/pnr/constraint.sdc), which give the split of the block's
# synthesis for each. An output must settle by its time (output -max is the period less the time),
# and an input arrives at it (input -max), so the slice and its partner share one period on each
# link. The crossbar's request link comes from a queue head at 745 ps, and the issue grant that
# the S0 arbiter returns must settle by 2,005 ps, which leaves the crossbar 599 ps for its issue
# pointer. The prefill requests of the stash engine arrive at 1,925 ps.
array set link_time {
  xbar_slice_req_valid       745
  xbar_slice_req             745
  xbar_slice_rsp_credit      900
  slice_xbar_req_issue      2005
  slice_xbar_req_commit     1635
  slice_xbar_req_rewind     1425
  slice_xbar_rsp_valid       790
  slice_xbar_rsp_beat       1650
  slice_xbar_wack_valid     1490
  slice_xbar_wack           1490
  slice_ctrl_clear_done      680
  slice_ctrl_wb_err_valid    725
  slice_ctrl_wb_err          725
  slice_ctrl_hit_valid      1335
  slice_ctrl_hit_part       1335
  slice_ctrl_occ             480
  slice_ctrl_ecc_err_valid   720
  slice_ctrl_ecc_err         720
  slice_ctrl_ecc_corr_valid  320
  slice_maint_done          1235
  slice_stash_pf_ready       965
  slice_stash_pf_done_valid 1235
  slice_stash_pf_done_err   1235
  maint_slice_start          985
  maint_slice_cmd            985
  stash_slice_pf_valid      1925
  stash_slice_pf            1925
}

# Memory-side AXI4 ports
# The memory partner registers its side of each channel, which leaves it a fifth of the period
# for its clock-to-output or setup and the wires, as in the block's constraints.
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
