# Block constraints for synthesis

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# Every AXI4 and APB partner is taken to register its side of each channel, which leaves a
# fifth of the period for its clock-to-output, or its setup, and the wires (input and output
# -max). A partner flip-flop can launch as early as 30 ps after the edge at the fast corner
# (input -min), and one that captures holds for 10 ps (output -min).
set port_max_delay [expr {0.2 * $clock_period}]
set input_min_delay 30
set output_min_delay 10

set data_inputs [get_ports {
  s_axi_awvalid s_axi_awid s_axi_awaddr s_axi_awlen s_axi_awsize s_axi_awburst s_axi_awlock
  s_axi_awcache s_axi_awprot s_axi_awqos s_axi_awregion s_axi_awuser
  s_axi_wvalid s_axi_wdata s_axi_wstrb s_axi_wlast
  s_axi_bready
  s_axi_arvalid s_axi_arid s_axi_araddr s_axi_arlen s_axi_arsize s_axi_arburst s_axi_arlock
  s_axi_arcache s_axi_arprot s_axi_arqos s_axi_arregion s_axi_aruser
  s_axi_rready
  m_axi_awready m_axi_wready
  m_axi_bvalid m_axi_bid m_axi_bresp
  m_axi_arready
  m_axi_rvalid m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast
  psel penable pwrite paddr pwdata
  frame_sync
}]

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]

# Reset
# The reset input only clears the reset synchronizer, which releases it on the clock. The
# synchronizer's output is not buffered before placement, so synthesis times data pins only, and
# the layout times recovery and removal once the reset tree is built.
set_input_delay -max $port_max_delay -clock clk [get_ports rst_n]
set_input_delay -min $input_min_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
