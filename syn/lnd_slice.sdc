# Slice constraints for synthesis

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# The crossbar queues drive the request inputs through their bypass choice and read the issue,
# commit and rewind outputs in their pointer logic, and the memory-side links register once
# further on. The logic outside gets 30% of the period on either side (input and output -max).
# A partner flip-flop can launch as early as 30 ps after the edge at the fast corner (input
# -min), and one that captures holds for 10 ps (output -min).
set port_max_delay [expr {0.3 * $clock_period}]
set input_min_delay 30
set output_min_delay 10

set data_inputs [get_ports {
  xbar_slice_req_valid xbar_slice_req xbar_slice_rsp_credit
  m_axi_awready m_axi_wready
  m_axi_bvalid m_axi_bid m_axi_bresp
  m_axi_arready
  m_axi_rvalid m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast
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
