# Port front end constraints for synthesis

# Clock of 384 MHz; times are in picoseconds, the unit of the cell libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# The AXI4 partner is taken to register its side of each channel, as for the block. The crossbar
# drives the response and write-ack links from its registers, and the ready from its counters and
# the write bit and halves of the flit in the port's own link register. It takes the request link
# into its link register, and the partition control drives the masks and the enable from
# registers. The same fifth of the period covers the wires and that logic on either side (input
# and output -max). A partner flip-flop can launch as early as 30 ps after the edge at the fast
# corner (input -min), and one that captures holds for 10 ps (output -min).
set port_max_delay [expr {0.2 * $clock_period}]
set input_min_delay 30
set output_min_delay 10

set data_inputs [get_ports {
  ctrl_port_enable ctrl_port_masks
  s_axi_awvalid s_axi_awid s_axi_awaddr s_axi_awlen s_axi_awsize s_axi_awburst s_axi_awlock
  s_axi_awcache s_axi_awprot s_axi_awqos s_axi_awregion s_axi_awuser
  s_axi_wvalid s_axi_wdata s_axi_wstrb s_axi_wlast
  s_axi_bready
  s_axi_arvalid s_axi_arid s_axi_araddr s_axi_arlen s_axi_arsize s_axi_arburst s_axi_arlock
  s_axi_arcache s_axi_arprot s_axi_arqos s_axi_arregion s_axi_aruser
  s_axi_rready
  xbar_port_req_ready
  xbar_port_rsp_valid xbar_port_rsp_beat
  xbar_port_wack_valid xbar_port_wack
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
