# DRAM controller constraints for synthesis

# Clocks; times are in picoseconds, the unit of the cell libraries. core_clk is the DFI clock of
# the LPDDR4X-4266 set, the fastest the controller runs.
set aclk_period 2604
set core_period 1875
create_clock -name aclk -period $aclk_period [get_ports aclk]
create_clock -name core_clk -period $core_period [get_ports core_clk]

# The clocks are unrelated. Every path between them runs through the crossing wrappers, whose
# first synchronizer flip-flops (sync_meta_q in lnd_cdc_sync, lnd_cdc_fifo and
# lnd_cdc_handshake) take the asynchronous input, and whose FIFO and handshake data are read
# only after their synchronized pointer or toggle says they are stable.
set_clock_groups -asynchronous -group [get_clocks aclk] -group [get_clocks core_clk]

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
