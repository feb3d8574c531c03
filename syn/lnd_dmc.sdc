# DRAM controller constraints for synthesis

# Clocks; times are in picoseconds, the unit of the cell libraries. core_clk is the DFI clock of
# the LPDDR4X-4266 set, the fastest the controller runs.
set aclk_period 2604
set core_period 1875
create_clock -name aclk -period $aclk_period [get_ports aclk]
create_clock -name core_clk -period $core_period [get_ports core_clk]

# Crossings
# The clocks are unrelated. Every path between them runs through the crossing wrappers: into
# the first synchronizer flip-flop (sync_meta_q of lnd_cdc_sync) of a Gray pointer, toggle or
# flag, or from FIFO storage or handshake data that the reader takes only after its
# synchronized pointer or toggle, two clocks of its own or more after the write, says it is
# stable. That holds while each such path is shorter than the faster clock's period, so every
# path between the clocks gets that as its maximum delay, without the clock latencies. Clock
# groups are not used, because they would cut these limits. Hold between the clocks has no
# meaning and is not checked.
set crossing_max_delay [expr {min($aclk_period, $core_period)}]
set_max_delay $crossing_max_delay -ignore_clock_latency \
  -from [get_clocks aclk] -to [get_clocks core_clk]
set_max_delay $crossing_max_delay -ignore_clock_latency \
  -from [get_clocks core_clk] -to [get_clocks aclk]
set_false_path -hold -from [get_clocks aclk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks aclk]

# The bits of a Gray pointer must reach their first flip-flops within one period of each
# other, or the reader can take a pointer that was never written. Half the faster period on
# each bit keeps them that close and leaves the other half to the skew of the clocks that
# launch and take them. The pointers' synchronizers are the instances u_wr_gray_sync and
# u_rd_gray_sync of lnd_cdc_fifo.
set gray_max_delay [expr {$crossing_max_delay / 2}]
set_max_delay $gray_max_delay -ignore_clock_latency \
  -to [get_cells -hierarchical *_gray_sync*sync_meta_q*]

# Port budgets, as in the cache: every partner registers its side and leaves a fifth of the
# period to its clock-to-output or setup and the wires. The DFI partner is the PHY, which
# registers every DFI signal on core_clk.
set input_min_delay 30
set output_min_delay 10

set axi_inputs [get_ports {
  s_axi_awvalid s_axi_awid s_axi_awaddr s_axi_awlen s_axi_awsize s_axi_awburst s_axi_awlock
  s_axi_awcache s_axi_awprot s_axi_awqos s_axi_awregion
  s_axi_wvalid s_axi_wdata s_axi_wstrb s_axi_wlast
  s_axi_bready
  s_axi_arvalid s_axi_arid s_axi_araddr s_axi_arlen s_axi_arsize s_axi_arburst s_axi_arlock
  s_axi_arcache s_axi_arprot s_axi_arqos s_axi_arregion
  s_axi_rready
  psel penable pwrite paddr pwdata
}]
set axi_outputs [get_ports {
  s_axi_awready s_axi_wready s_axi_bvalid s_axi_bid s_axi_bresp s_axi_arready
  s_axi_rvalid s_axi_rid s_axi_rdata s_axi_rresp s_axi_rlast
  prdata pready pslverr irq
}]
set dfi_inputs [get_ports {
  dfi_rddata dfi_rddata_valid dfi_init_complete dfi_phyupd_req dfi_ctrlupd_ack
}]
set dfi_outputs [get_ports {
  dfi_reset_n dfi_cke dfi_cs dfi_address dfi_wrdata_en dfi_wrdata dfi_wrdata_mask dfi_rddata_en
  dfi_init_start dfi_frequency dfi_phyupd_ack dfi_ctrlupd_req
}]

set_input_delay -max [expr {0.2 * $aclk_period}] -clock aclk $axi_inputs
set_input_delay -min $input_min_delay -clock aclk $axi_inputs
set_output_delay -max [expr {0.2 * $aclk_period}] -clock aclk $axi_outputs
set_output_delay -min $output_min_delay -clock aclk $axi_outputs
set_input_delay -max [expr {0.2 * $core_period}] -clock core_clk $dfi_inputs
set_input_delay -min $input_min_delay -clock core_clk $dfi_inputs
set_output_delay -max [expr {0.2 * $core_period}] -clock core_clk $dfi_outputs
set_output_delay -min $output_min_delay -clock core_clk $dfi_outputs

# Resets
# Each reset input only clears reset synchronizers, which release it on their own clock. Their
# outputs are not buffered before placement, so synthesis times data pins only.
set_input_delay -max [expr {0.2 * $aclk_period}] -clock aclk [get_ports aresetn]
set_input_delay -min $input_min_delay -clock aclk [get_ports aresetn]
set_input_delay -max [expr {0.2 * $core_period}] -clock core_clk [get_ports core_rst_n]
set_input_delay -min $input_min_delay -clock core_clk [get_ports core_rst_n]
set_false_path -from [get_ports {aresetn core_rst_n}]
set_false_path -to [all_registers -async_pins]
