# Crossbar constraints for synthesis

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# The ports drive the request links from their link registers. The slices take the queue
# heads into their input arbitration and return issue, commit and rewind from it, and drive
# the response and write-ack links from their registers. As in the slice constraints, the logic
# outside gets 30% of the period on either side, because the slice's arbitration reads the
# queue heads (input and output -max). A partner flip-flop can launch as early as 30 ps after
# the edge at the fast corner (input -min), and one that captures holds for 10 ps (output -min).
set port_max_delay [expr {0.3 * $clock_period}]
set input_min_delay 30
set output_min_delay 10

set data_inputs [get_ports {
  port_xbar_req_valid port_xbar_req_slice port_xbar_req_flit
  slice_xbar_req_issue slice_xbar_req_commit slice_xbar_req_rewind
  slice_xbar_rsp_valid slice_xbar_rsp_beat
  slice_xbar_wack_valid slice_xbar_wack
}]

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]

# Reset
# The reset comes from the block's reset synchronizer and is not buffered before placement, so
# synthesis times data pins only. The layout times recovery and removal once the reset tree is
# built.
set_input_delay -max $port_max_delay -clock clk [get_ports rst_n]
set_input_delay -min $input_min_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
