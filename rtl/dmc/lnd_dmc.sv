// DRAM controller top level

module lnd_dmc
  import lnd_dmc_pkg::*;
(
    input  logic                                                   aclk,
    input  logic                                                   aresetn,
    input  logic                                                   core_clk,
    input  logic                                                   core_rst_n,
    // AXI4 slave ports
    input  logic [    NumPorts-1:0]                                s_axi_awvalid,
    output logic [    NumPorts-1:0]                                s_axi_awready,
    input  logic [    NumPorts-1:0][     IdWidth-1:0]              s_axi_awid,
    input  logic [    NumPorts-1:0][   AddrWidth-1:0]              s_axi_awaddr,
    input  logic [    NumPorts-1:0][             7:0]              s_axi_awlen,
    input  logic [    NumPorts-1:0][             2:0]              s_axi_awsize,
    input  logic [    NumPorts-1:0][             1:0]              s_axi_awburst,
    input  logic [    NumPorts-1:0]                                s_axi_awlock,
    input  logic [    NumPorts-1:0][             3:0]              s_axi_awcache,
    input  logic [    NumPorts-1:0][             2:0]              s_axi_awprot,
    input  logic [    NumPorts-1:0][             3:0]              s_axi_awqos,
    input  logic [    NumPorts-1:0][             3:0]              s_axi_awregion,
    input  logic [    NumPorts-1:0]                                s_axi_wvalid,
    output logic [    NumPorts-1:0]                                s_axi_wready,
    input  logic [    NumPorts-1:0][   DataWidth-1:0]              s_axi_wdata,
    input  logic [    NumPorts-1:0][   StrbWidth-1:0]              s_axi_wstrb,
    input  logic [    NumPorts-1:0]                                s_axi_wlast,
    output logic [    NumPorts-1:0]                                s_axi_bvalid,
    input  logic [    NumPorts-1:0]                                s_axi_bready,
    output logic [    NumPorts-1:0][     IdWidth-1:0]              s_axi_bid,
    output logic [    NumPorts-1:0][             1:0]              s_axi_bresp,
    input  logic [    NumPorts-1:0]                                s_axi_arvalid,
    output logic [    NumPorts-1:0]                                s_axi_arready,
    input  logic [    NumPorts-1:0][     IdWidth-1:0]              s_axi_arid,
    input  logic [    NumPorts-1:0][   AddrWidth-1:0]              s_axi_araddr,
    input  logic [    NumPorts-1:0][             7:0]              s_axi_arlen,
    input  logic [    NumPorts-1:0][             2:0]              s_axi_arsize,
    input  logic [    NumPorts-1:0][             1:0]              s_axi_arburst,
    input  logic [    NumPorts-1:0]                                s_axi_arlock,
    input  logic [    NumPorts-1:0][             3:0]              s_axi_arcache,
    input  logic [    NumPorts-1:0][             2:0]              s_axi_arprot,
    input  logic [    NumPorts-1:0][             3:0]              s_axi_arqos,
    input  logic [    NumPorts-1:0][             3:0]              s_axi_arregion,
    output logic [    NumPorts-1:0]                                s_axi_rvalid,
    input  logic [    NumPorts-1:0]                                s_axi_rready,
    output logic [    NumPorts-1:0][     IdWidth-1:0]              s_axi_rid,
    output logic [    NumPorts-1:0][   DataWidth-1:0]              s_axi_rdata,
    output logic [    NumPorts-1:0][             1:0]              s_axi_rresp,
    output logic [    NumPorts-1:0]                                s_axi_rlast,
    // APB slave and interrupt, on aclk
    input  logic                                                   psel,
    input  logic                                                   penable,
    input  logic                                                   pwrite,
    input  logic [ApbAddrWidth-1:0]                                paddr,
    input  logic [ApbDataWidth-1:0]                                pwdata,
    output logic [ApbDataWidth-1:0]                                prdata,
    output logic                                                   pready,
    output logic                                                   pslverr,
    output logic                                                   irq,
    // DFI, one interface a channel, on core_clk
    output logic [ NumChannels-1:0]                                dfi_reset_n,
    output logic [ NumChannels-1:0][   NumPhases-1:0]              dfi_cke,
    output logic [ NumChannels-1:0][   NumPhases-1:0]              dfi_cs,
    output logic [ NumChannels-1:0][   NumPhases-1:0][CaWidth-1:0] dfi_address,
    output logic [ NumChannels-1:0]                                dfi_wrdata_en,
    output logic [ NumChannels-1:0][DfiDataWidth-1:0]              dfi_wrdata,
    output logic [ NumChannels-1:0][DfiMaskWidth-1:0]              dfi_wrdata_mask,
    output logic [ NumChannels-1:0]                                dfi_rddata_en,
    input  logic [ NumChannels-1:0][DfiDataWidth-1:0]              dfi_rddata,
    input  logic [ NumChannels-1:0]                                dfi_rddata_valid,
    output logic [ NumChannels-1:0]                                dfi_init_start,
    output logic [ NumChannels-1:0][DfiFreqWidth-1:0]              dfi_frequency,
    input  logic [ NumChannels-1:0]                                dfi_init_complete,
    input  logic [ NumChannels-1:0]                                dfi_phyupd_req,
    output logic [ NumChannels-1:0]                                dfi_phyupd_ack,
    output logic [ NumChannels-1:0]                                dfi_ctrlupd_req,
    input  logic [ NumChannels-1:0]                                dfi_ctrlupd_ack
);

  // Resets
  logic aclk_rst_n;
  logic core_rst_n_sync;
  logic xing_aclk_rst_n;
  logic xing_core_rst_n;

  // Port to crossings, aclk side
  logic [NumPorts-1:0][NumChannels-1:0] port_xing_ar_valid;
  ar_req_t [NumPorts-1:0][NumChannels-1:0] port_xing_ar;
  logic [NumPorts-1:0][NumChannels-1:0] xing_port_ar_ready;
  logic [NumPorts-1:0] port_xing_wr_valid;
  wr_pkt_t [NumPorts-1:0] port_xing_wr;
  logic [NumPorts-1:0] xing_port_wr_ready;
  logic [NumPorts-1:0] xing_port_rd_valid;
  rd_line_t [NumPorts-1:0] xing_port_rd;
  logic [NumPorts-1:0] port_xing_rd_ready;
  logic [NumPorts-1:0] xing_port_b_valid;
  wr_resp_t [NumPorts-1:0] xing_port_b;
  logic [NumPorts-1:0] port_xing_b_ready;

  // Crossings to dispatcher, core side
  logic [NumPorts-1:0][NumChannels-1:0] xing_disp_ar_valid;
  ar_req_t [NumPorts-1:0][NumChannels-1:0] xing_disp_ar;
  logic [NumPorts-1:0][NumChannels-1:0] disp_xing_ar_ready;
  logic [NumPorts-1:0] xing_disp_wr_valid;
  wr_pkt_t [NumPorts-1:0] xing_disp_wr;
  logic [NumPorts-1:0] disp_xing_wr_ready;
  logic [NumPorts-1:0] disp_xing_rd_valid;
  rd_line_t [NumPorts-1:0] disp_xing_rd;
  logic [NumPorts-1:0] xing_disp_rd_ready;
  logic [NumPorts-1:0] disp_xing_b_valid;
  wr_resp_t [NumPorts-1:0] disp_xing_b;
  logic [NumPorts-1:0] xing_disp_b_ready;

  // Purge handshake and core status
  logic [NumPorts-1:0] port_disp_purge_req;
  logic [NumPorts-1:0] port_disp_purge_req_sync;
  logic [NumPorts-1:0] disp_port_purge_done;
  logic [NumPorts-1:0] disp_port_purge_done_sync;
  logic core_up;
  logic core_in_reset;
  logic aclk_up;

  // Register bridge
  logic [8:0] apb_port_window_base;
  logic apb_port_row17;
  logic apb_port_cfg_valid;
  logic apb_regs_req_valid;
  logic [ApbAddrWidth+ApbDataWidth:0] apb_regs_req;
  logic apb_regs_req_busy;
  logic regs_apb_rsp_valid;
  logic [ApbDataWidth:0] regs_apb_rsp;
  logic xing_regs_req_valid;
  logic [ApbAddrWidth+ApbDataWidth:0] xing_regs_req;
  logic regs_xing_rsp_valid;
  logic [ApbDataWidth:0] regs_xing_rsp;
  logic regs_irq;
  logic irq_sync;

  // Configuration from registers
  dmc_cfg_t regs_cfg;
  timing_t regs_timing;
  set_mrs_t [NumFreqSets-1:0] regs_set_mrs;
  seq_op_t regs_seq_op;
  logic regs_maint_mr_cmd_valid;
  mr_cmd_t regs_maint_mr_cmd;

  // Dispatcher and channel queues
  logic [NumChannels-1:0] disp_queue_rd_valid;
  rd_entry_t [NumChannels-1:0] disp_queue_rd;
  logic [NumChannels-1:0] queue_disp_rd_ready;
  logic [NumChannels-1:0] disp_queue_wr_valid;
  wr_entry_t [NumChannels-1:0] disp_queue_wr;
  wdb_line_t [NumChannels-1:0] disp_queue_wdb;
  logic [NumChannels-1:0] queue_disp_wr_ready;
  logic disp_seq_pending;

  // Queues and schedulers
  q_view_t [NumChannels-1:0][ReadQueueDepth-1:0] queue_sched_rd_view;
  q_view_t [NumChannels-1:0][WriteQueueDepth-1:0] queue_sched_wr_view;
  logic [NumChannels-1:0][ReadQueueDepth-1:0][ReadQueueDepth-1:0] queue_sched_rd_older;
  logic [NumChannels-1:0][WriteQueueDepth-1:0][WriteQueueDepth-1:0] queue_sched_wr_older;
  logic [NumChannels-1:0][ReadIdxWidth:0] queue_sched_rd_count;
  logic [NumChannels-1:0][WriteIdxWidth:0] queue_sched_wr_count;
  logic [NumChannels-1:0] queue_seq_empty;
  logic [NumChannels-1:0] sched_queue_issue_valid;
  q_issue_t [NumChannels-1:0] sched_queue_issue;
  logic [NumChannels-1:0][NumBanks-1:0] sched_queue_bank_open;
  row_t [NumChannels-1:0][NumBanks-1:0] sched_queue_bank_row;

  // Write data buffer reads
  logic [NumChannels-1:0] dfi_queue_wdb_rd_en;
  write_idx_t [NumChannels-1:0] dfi_queue_wdb_rd_index;
  wdb_line_t [NumChannels-1:0] queue_dfi_wdb_rd_data;
  logic [NumChannels-1:0] dfi_queue_wdb_release_valid;
  write_idx_t [NumChannels-1:0] dfi_queue_wdb_release_index;

  // Returned lines
  logic [NumChannels-1:0] dfi_disp_ret_valid;
  ret_line_t [NumChannels-1:0] dfi_disp_ret;

  // Scheduler to DFI, maintenance and sequencer
  logic [NumChannels-1:0] sched_dfi_cmd_valid;
  dfi_cmd_t [NumChannels-1:0] sched_dfi_cmd;
  logic [NumChannels-1:0] maint_sched_req_valid;
  mnt_req_t [NumChannels-1:0] maint_sched_req;
  logic [NumChannels-1:0] sched_maint_req_ack;
  logic [NumChannels-1:0] seq_sched_req_valid;
  mnt_req_t [NumChannels-1:0] seq_sched_req;
  logic [NumChannels-1:0] sched_seq_req_ack;
  logic [NumChannels-1:0] seq_sched_hold;
  logic [NumChannels-1:0] sched_seq_banks_closed;
  logic [NumChannels-1:0] sched_maint_ref_done;
  logic [NumChannels-1:0] sched_maint_ref_all_bank;
  logic [NumChannels-1:0][NumBanks-1:0] sched_maint_bank_pending;
  logic [NumChannels-1:0] sched_maint_busy;
  chan_event_t [NumChannels-1:0] sched_regs_event;

  // DFI unit status
  logic [NumChannels-1:0] dfi_stopped;
  logic [NumChannels-1:0] dfi_seq_idle;
  logic [NumChannels-1:0] dfi_regs_timeout_valid;
  rd_timeout_t [NumChannels-1:0] dfi_regs_timeout;
  logic [NumChannels-1:0] dfi_maint_mrr_valid;
  mr_data_t [NumChannels-1:0] dfi_maint_mrr_data;

  // Maintenance
  logic [NumChannels-1:0][7:0] maint_seq_debt;
  logic [NumChannels-1:0] maint_seq_ref_due;
  logic [NumChannels-1:0] maint_regs_mr_done;
  mr_data_t [NumChannels-1:0] maint_regs_mr_data;
  logic [NumChannels-1:0] maint_regs_mr4_valid;
  mr_data_t [NumChannels-1:0] maint_regs_mr4;

  // Sequencer
  seq_state_t seq_state;
  freq_set_t seq_active_set;
  seq_event_t seq_regs_event;
  logic seq_dfi_recover;

  logic unused_axi_fields;

  // Ignore the cache, protection, QoS and region fields; exclusives are answered OKAY
  assign unused_axi_fields = ^{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos,
                               s_axi_awregion, s_axi_arlock, s_axi_arcache, s_axi_arprot,
                               s_axi_arqos, s_axi_arregion};

  // Reset synchronizers
  lnd_rst_sync u_aclk_rst (
      .clk        (aclk),
      .rst_n_async(aresetn),
      .rst_n_sync (aclk_rst_n)
  );

  lnd_rst_sync u_core_rst (
      .clk        (core_clk),
      .rst_n_async(core_rst_n),
      .rst_n_sync (core_rst_n_sync)
  );

  // Crossing resets. Each side is cleared at once by its own reset, and on its own clock after
  // it has closed when the other side resets.
  lnd_cdc_reset u_xing_rst (
      .lead_clk          (aclk),
      .lead_rst_n        (aclk_rst_n),
      .lead_xing_rst_n   (xing_aclk_rst_n),
      .lead_open         (core_up),
      .lead_peer_in_reset(core_in_reset),
      .follow_clk        (core_clk),
      .follow_rst_n      (core_rst_n_sync),
      .follow_xing_rst_n (xing_core_rst_n),
      .follow_open       (aclk_up)
  );

  // Purge handshake, both directions
  lnd_cdc_sync #(
      .Width     (NumPorts),
      .ResetValue(1'b0)
  ) u_purge_req_sync (
      .clk     (core_clk),
      .rst_n   (core_rst_n_sync),
      .in_async(port_disp_purge_req),
      .out_sync(port_disp_purge_req_sync)
  );

  lnd_cdc_sync #(
      .Width     (NumPorts),
      .ResetValue(1'b0)
  ) u_purge_done_sync (
      .clk     (aclk),
      .rst_n   (aclk_rst_n),
      .in_async(disp_port_purge_done),
      .out_sync(disp_port_purge_done_sync)
  );

  // Ports and their crossings
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    lnd_dmc_port #(
        .PortIndex(port)
    ) u_port (
        .aclk                (aclk),
        .rst_n               (aclk_rst_n),
        .core_up             (core_up),
        .cfg_window_base     (apb_port_window_base),
        .cfg_row17           (apb_port_row17),
        .cfg_valid           (apb_port_cfg_valid),
        .s_axi_awvalid       (s_axi_awvalid[port]),
        .s_axi_awready       (s_axi_awready[port]),
        .s_axi_awid          (s_axi_awid[port]),
        .s_axi_awaddr        (s_axi_awaddr[port]),
        .s_axi_awlen         (s_axi_awlen[port]),
        .s_axi_awsize        (s_axi_awsize[port]),
        .s_axi_awburst       (s_axi_awburst[port]),
        .s_axi_wvalid        (s_axi_wvalid[port]),
        .s_axi_wready        (s_axi_wready[port]),
        .s_axi_wdata         (s_axi_wdata[port]),
        .s_axi_wstrb         (s_axi_wstrb[port]),
        .s_axi_wlast         (s_axi_wlast[port]),
        .s_axi_bvalid        (s_axi_bvalid[port]),
        .s_axi_bready        (s_axi_bready[port]),
        .s_axi_bid           (s_axi_bid[port]),
        .s_axi_bresp         (s_axi_bresp[port]),
        .s_axi_arvalid       (s_axi_arvalid[port]),
        .s_axi_arready       (s_axi_arready[port]),
        .s_axi_arid          (s_axi_arid[port]),
        .s_axi_araddr        (s_axi_araddr[port]),
        .s_axi_arlen         (s_axi_arlen[port]),
        .s_axi_arsize        (s_axi_arsize[port]),
        .s_axi_arburst       (s_axi_arburst[port]),
        .s_axi_rvalid        (s_axi_rvalid[port]),
        .s_axi_rready        (s_axi_rready[port]),
        .s_axi_rid           (s_axi_rid[port]),
        .s_axi_rdata         (s_axi_rdata[port]),
        .s_axi_rresp         (s_axi_rresp[port]),
        .s_axi_rlast         (s_axi_rlast[port]),
        .port_xing_ar_valid  (port_xing_ar_valid[port]),
        .port_xing_ar        (port_xing_ar[port]),
        .xing_port_ar_ready  (xing_port_ar_ready[port]),
        .port_xing_wr_valid  (port_xing_wr_valid[port]),
        .port_xing_wr        (port_xing_wr[port]),
        .xing_port_wr_ready  (xing_port_wr_ready[port]),
        .xing_port_rd_valid  (xing_port_rd_valid[port]),
        .xing_port_rd        (xing_port_rd[port]),
        .port_xing_rd_ready  (port_xing_rd_ready[port]),
        .xing_port_b_valid   (xing_port_b_valid[port]),
        .xing_port_b         (xing_port_b[port]),
        .port_xing_b_ready   (port_xing_b_ready[port]),
        .port_disp_purge_req (port_disp_purge_req[port]),
        .disp_port_purge_done(disp_port_purge_done_sync[port])
    );

    for (genvar chan = 0; chan < NumChannels; chan++) begin : g_ar
      lnd_cdc_fifo #(
          .Width($bits(ar_req_t)),
          .Depth(ArFifoDepth)
      ) u_ar_fifo (
          .wr_clk  (aclk),
          .wr_rst_n(xing_aclk_rst_n),
          .wr_open (core_up),
          .wr_valid(port_xing_ar_valid[port][chan]),
          .wr_ready(xing_port_ar_ready[port][chan]),
          .wr_data (port_xing_ar[port][chan]),
          .rd_clk  (core_clk),
          .rd_rst_n(xing_core_rst_n),
          .rd_open (aclk_up),
          .rd_valid(xing_disp_ar_valid[port][chan]),
          .rd_ready(disp_xing_ar_ready[port][chan]),
          .rd_data (xing_disp_ar[port][chan])
      );
    end

    lnd_cdc_fifo #(
        .Width($bits(wr_pkt_t)),
        .Depth(WrFifoDepth)
    ) u_wr_fifo (
        .wr_clk  (aclk),
        .wr_rst_n(xing_aclk_rst_n),
        .wr_open (core_up),
        .wr_valid(port_xing_wr_valid[port]),
        .wr_ready(xing_port_wr_ready[port]),
        .wr_data (port_xing_wr[port]),
        .rd_clk  (core_clk),
        .rd_rst_n(xing_core_rst_n),
        .rd_open (aclk_up),
        .rd_valid(xing_disp_wr_valid[port]),
        .rd_ready(disp_xing_wr_ready[port]),
        .rd_data (xing_disp_wr[port])
    );

    lnd_cdc_fifo #(
        .Width($bits(rd_line_t)),
        .Depth(RdFifoDepth)
    ) u_rd_fifo (
        .wr_clk  (core_clk),
        .wr_rst_n(xing_core_rst_n),
        .wr_open (aclk_up),
        .wr_valid(disp_xing_rd_valid[port]),
        .wr_ready(xing_disp_rd_ready[port]),
        .wr_data (disp_xing_rd[port]),
        .rd_clk  (aclk),
        .rd_rst_n(xing_aclk_rst_n),
        .rd_open (core_up),
        .rd_valid(xing_port_rd_valid[port]),
        .rd_ready(port_xing_rd_ready[port]),
        .rd_data (xing_port_rd[port])
    );

    lnd_cdc_fifo #(
        .Width($bits(wr_resp_t)),
        .Depth(BFifoDepth)
    ) u_b_fifo (
        .wr_clk  (core_clk),
        .wr_rst_n(xing_core_rst_n),
        .wr_open (aclk_up),
        .wr_valid(disp_xing_b_valid[port]),
        .wr_ready(xing_disp_b_ready[port]),
        .wr_data (disp_xing_b[port]),
        .rd_clk  (aclk),
        .rd_rst_n(xing_aclk_rst_n),
        .rd_open (core_up),
        .rd_valid(xing_port_b_valid[port]),
        .rd_ready(port_xing_b_ready[port]),
        .rd_data (xing_port_b[port])
    );
  end

  // Register bridge, the register crossing and the interrupt
  lnd_dmc_apb u_apb (
      .aclk                (aclk),
      .rst_n               (aclk_rst_n),
      .core_up             (core_up),
      .core_in_reset       (core_in_reset),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .apb_regs_req_valid  (apb_regs_req_valid),
      .apb_regs_req        (apb_regs_req),
      .apb_regs_req_busy   (apb_regs_req_busy),
      .regs_apb_rsp_valid  (regs_apb_rsp_valid),
      .regs_apb_rsp        (regs_apb_rsp),
      .apb_port_window_base(apb_port_window_base),
      .apb_port_row17      (apb_port_row17),
      .apb_port_cfg_valid  (apb_port_cfg_valid)
  );

  lnd_cdc_handshake #(
      .ReqWidth(ApbAddrWidth + ApbDataWidth + 1),
      .RspWidth(ApbDataWidth + 1)
  ) u_reg_xing (
      .src_clk      (aclk),
      .src_rst_n    (xing_aclk_rst_n),
      .src_open     (core_up),
      .src_req_valid(apb_regs_req_valid),
      .src_req_data (apb_regs_req),
      .src_req_busy (apb_regs_req_busy),
      .src_rsp_valid(regs_apb_rsp_valid),
      .src_rsp_data (regs_apb_rsp),
      .dst_clk      (core_clk),
      .dst_rst_n    (xing_core_rst_n),
      .dst_open     (aclk_up),
      .dst_req_valid(xing_regs_req_valid),
      .dst_req_data (xing_regs_req),
      .dst_rsp_valid(regs_xing_rsp_valid),
      .dst_rsp_data (regs_xing_rsp)
  );

  lnd_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_irq_sync (
      .clk     (aclk),
      .rst_n   (aclk_rst_n),
      .in_async(regs_irq),
      .out_sync(irq_sync)
  );

  assign irq = irq_sync;

  lnd_dmc_regs u_regs (
      .clk                    (core_clk),
      .rst_n                  (core_rst_n_sync),
      .xing_regs_req_valid    (xing_regs_req_valid),
      .xing_regs_req          (xing_regs_req),
      .regs_xing_rsp_valid    (regs_xing_rsp_valid),
      .regs_xing_rsp          (regs_xing_rsp),
      .regs_cfg               (regs_cfg),
      .regs_timing            (regs_timing),
      .regs_set_mrs           (regs_set_mrs),
      .regs_seq_op            (regs_seq_op),
      .regs_maint_mr_cmd_valid(regs_maint_mr_cmd_valid),
      .regs_maint_mr_cmd      (regs_maint_mr_cmd),
      .seq_state              (seq_state),
      .seq_active_set         (seq_active_set),
      .seq_regs_event         (seq_regs_event),
      .sched_regs_event       (sched_regs_event),
      .dfi_stopped            (dfi_stopped),
      .dfi_regs_timeout_valid (dfi_regs_timeout_valid),
      .dfi_regs_timeout       (dfi_regs_timeout),
      .maint_seq_debt         (maint_seq_debt),
      .maint_regs_mr_done     (maint_regs_mr_done),
      .maint_regs_mr_data     (maint_regs_mr_data),
      .maint_regs_mr4_valid   (maint_regs_mr4_valid),
      .maint_regs_mr4         (maint_regs_mr4),
      .regs_irq               (regs_irq)
  );

  // Dispatcher and return buffers
  lnd_dmc_dispatch u_dispatch (
      .clk                 (core_clk),
      .rst_n               (core_rst_n_sync),
      .cfg_row17           (regs_cfg.row17),
      .xing_disp_ar_valid  (xing_disp_ar_valid),
      .xing_disp_ar        (xing_disp_ar),
      .disp_xing_ar_ready  (disp_xing_ar_ready),
      .xing_disp_wr_valid  (xing_disp_wr_valid),
      .xing_disp_wr        (xing_disp_wr),
      .disp_xing_wr_ready  (disp_xing_wr_ready),
      .disp_xing_rd_valid  (disp_xing_rd_valid),
      .disp_xing_rd        (disp_xing_rd),
      .xing_disp_rd_ready  (xing_disp_rd_ready),
      .disp_xing_b_valid   (disp_xing_b_valid),
      .disp_xing_b         (disp_xing_b),
      .xing_disp_b_ready   (xing_disp_b_ready),
      .port_disp_purge_req (port_disp_purge_req_sync),
      .disp_port_purge_done(disp_port_purge_done),
      .disp_queue_rd_valid (disp_queue_rd_valid),
      .disp_queue_rd       (disp_queue_rd),
      .queue_disp_rd_ready (queue_disp_rd_ready),
      .disp_queue_wr_valid (disp_queue_wr_valid),
      .disp_queue_wr       (disp_queue_wr),
      .disp_queue_wdb      (disp_queue_wdb),
      .queue_disp_wr_ready (queue_disp_wr_ready),
      .dfi_stopped         (dfi_stopped),
      .dfi_disp_ret_valid  (dfi_disp_ret_valid),
      .dfi_disp_ret        (dfi_disp_ret),
      .disp_seq_pending    (disp_seq_pending)
  );

  // Channels
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    lnd_dmc_queue #(
        .ChannelIndex(chan)
    ) u_queue (
        .clk                        (core_clk),
        .rst_n                      (core_rst_n_sync),
        .cfg_age_limit              (regs_cfg.age_limit),
        .disp_queue_rd_valid        (disp_queue_rd_valid[chan]),
        .disp_queue_rd              (disp_queue_rd[chan]),
        .queue_disp_rd_ready        (queue_disp_rd_ready[chan]),
        .disp_queue_wr_valid        (disp_queue_wr_valid[chan]),
        .disp_queue_wr              (disp_queue_wr[chan]),
        .disp_queue_wdb             (disp_queue_wdb[chan]),
        .queue_disp_wr_ready        (queue_disp_wr_ready[chan]),
        .queue_sched_rd_view        (queue_sched_rd_view[chan]),
        .queue_sched_wr_view        (queue_sched_wr_view[chan]),
        .queue_sched_rd_older       (queue_sched_rd_older[chan]),
        .queue_sched_wr_older       (queue_sched_wr_older[chan]),
        .queue_sched_rd_count       (queue_sched_rd_count[chan]),
        .queue_sched_wr_count       (queue_sched_wr_count[chan]),
        .queue_seq_empty            (queue_seq_empty[chan]),
        .sched_queue_issue_valid    (sched_queue_issue_valid[chan]),
        .sched_queue_issue          (sched_queue_issue[chan]),
        .sched_queue_bank_open      (sched_queue_bank_open[chan]),
        .sched_queue_bank_row       (sched_queue_bank_row[chan]),
        .dfi_queue_wdb_rd_en        (dfi_queue_wdb_rd_en[chan]),
        .dfi_queue_wdb_rd_index     (dfi_queue_wdb_rd_index[chan]),
        .queue_dfi_wdb_rd_data      (queue_dfi_wdb_rd_data[chan]),
        .dfi_queue_wdb_release_valid(dfi_queue_wdb_release_valid[chan]),
        .dfi_queue_wdb_release_index(dfi_queue_wdb_release_index[chan])
    );

    lnd_dmc_sched #(
        .ChannelIndex(chan)
    ) u_sched (
        .clk                     (core_clk),
        .rst_n                   (core_rst_n_sync),
        .cfg                     (regs_cfg),
        .timing                  (regs_timing),
        .queue_sched_rd_view     (queue_sched_rd_view[chan]),
        .queue_sched_wr_view     (queue_sched_wr_view[chan]),
        .queue_sched_rd_older    (queue_sched_rd_older[chan]),
        .queue_sched_wr_older    (queue_sched_wr_older[chan]),
        .queue_sched_rd_count    (queue_sched_rd_count[chan]),
        .queue_sched_wr_count    (queue_sched_wr_count[chan]),
        .sched_queue_issue_valid (sched_queue_issue_valid[chan]),
        .sched_queue_issue       (sched_queue_issue[chan]),
        .sched_queue_bank_open   (sched_queue_bank_open[chan]),
        .sched_queue_bank_row    (sched_queue_bank_row[chan]),
        .maint_sched_req_valid   (maint_sched_req_valid[chan]),
        .maint_sched_req         (maint_sched_req[chan]),
        .sched_maint_req_ack     (sched_maint_req_ack[chan]),
        .seq_sched_req_valid     (seq_sched_req_valid[chan]),
        .seq_sched_req           (seq_sched_req[chan]),
        .sched_seq_req_ack       (sched_seq_req_ack[chan]),
        .seq_sched_hold          (seq_sched_hold[chan]),
        .sched_seq_banks_closed  (sched_seq_banks_closed[chan]),
        .sched_maint_ref_done    (sched_maint_ref_done[chan]),
        .sched_maint_ref_all_bank(sched_maint_ref_all_bank[chan]),
        .sched_maint_bank_pending(sched_maint_bank_pending[chan]),
        .sched_maint_busy        (sched_maint_busy[chan]),
        .dfi_stopped             (dfi_stopped[chan]),
        .sched_dfi_cmd_valid     (sched_dfi_cmd_valid[chan]),
        .sched_dfi_cmd           (sched_dfi_cmd[chan]),
        .sched_regs_event        (sched_regs_event[chan])
    );

    lnd_dmc_dfi #(
        .ChannelIndex(chan)
    ) u_dfi (
        .clk                        (core_clk),
        .rst_n                      (core_rst_n_sync),
        .timing                     (regs_timing),
        .sched_dfi_cmd_valid        (sched_dfi_cmd_valid[chan]),
        .sched_dfi_cmd              (sched_dfi_cmd[chan]),
        .dfi_queue_wdb_rd_en        (dfi_queue_wdb_rd_en[chan]),
        .dfi_queue_wdb_rd_index     (dfi_queue_wdb_rd_index[chan]),
        .queue_dfi_wdb_rd_data      (queue_dfi_wdb_rd_data[chan]),
        .dfi_queue_wdb_release_valid(dfi_queue_wdb_release_valid[chan]),
        .dfi_queue_wdb_release_index(dfi_queue_wdb_release_index[chan]),
        .dfi_disp_ret_valid         (dfi_disp_ret_valid[chan]),
        .dfi_disp_ret               (dfi_disp_ret[chan]),
        .dfi_maint_mrr_valid        (dfi_maint_mrr_valid[chan]),
        .dfi_maint_mrr_data         (dfi_maint_mrr_data[chan]),
        .seq_dfi_recover            (seq_dfi_recover),
        .dfi_stopped                (dfi_stopped[chan]),
        .dfi_seq_idle               (dfi_seq_idle[chan]),
        .dfi_regs_timeout_valid     (dfi_regs_timeout_valid[chan]),
        .dfi_regs_timeout           (dfi_regs_timeout[chan]),
        .dfi_cke                    (dfi_cke[chan]),
        .dfi_cs                     (dfi_cs[chan]),
        .dfi_address                (dfi_address[chan]),
        .dfi_wrdata_en              (dfi_wrdata_en[chan]),
        .dfi_wrdata                 (dfi_wrdata[chan]),
        .dfi_wrdata_mask            (dfi_wrdata_mask[chan]),
        .dfi_rddata_en              (dfi_rddata_en[chan]),
        .dfi_rddata                 (dfi_rddata[chan]),
        .dfi_rddata_valid           (dfi_rddata_valid[chan])
    );

    lnd_dmc_maint #(
        .ChannelIndex(chan)
    ) u_maint (
        .clk                     (core_clk),
        .rst_n                   (core_rst_n_sync),
        .cfg                     (regs_cfg),
        .timing                  (regs_timing),
        .seq_state               (seq_state),
        .maint_sched_req_valid   (maint_sched_req_valid[chan]),
        .maint_sched_req         (maint_sched_req[chan]),
        .sched_maint_req_ack     (sched_maint_req_ack[chan]),
        .sched_maint_ref_done    (sched_maint_ref_done[chan]),
        .sched_maint_ref_all_bank(sched_maint_ref_all_bank[chan]),
        .sched_maint_bank_pending(sched_maint_bank_pending[chan]),
        .sched_maint_busy        (sched_maint_busy[chan]),
        .dfi_maint_mrr_valid     (dfi_maint_mrr_valid[chan]),
        .dfi_maint_mrr_data      (dfi_maint_mrr_data[chan]),
        .regs_maint_mr_cmd_valid (regs_maint_mr_cmd_valid),
        .regs_maint_mr_cmd       (regs_maint_mr_cmd),
        .maint_regs_mr_done      (maint_regs_mr_done[chan]),
        .maint_regs_mr_data      (maint_regs_mr_data[chan]),
        .maint_regs_mr4_valid    (maint_regs_mr4_valid[chan]),
        .maint_regs_mr4          (maint_regs_mr4[chan]),
        .maint_seq_debt          (maint_seq_debt[chan]),
        .maint_seq_ref_due       (maint_seq_ref_due[chan])
    );
  end

  // Sequencer for both channels
  lnd_dmc_seq u_seq (
      .clk                   (core_clk),
      .rst_n                 (core_rst_n_sync),
      .cfg                   (regs_cfg),
      .timing                (regs_timing),
      .regs_set_mrs          (regs_set_mrs),
      .regs_seq_op           (regs_seq_op),
      .seq_state             (seq_state),
      .seq_active_set        (seq_active_set),
      .seq_regs_event        (seq_regs_event),
      .seq_sched_req_valid   (seq_sched_req_valid),
      .seq_sched_req         (seq_sched_req),
      .sched_seq_req_ack     (sched_seq_req_ack),
      .seq_sched_hold        (seq_sched_hold),
      .sched_seq_banks_closed(sched_seq_banks_closed),
      .maint_sched_req_valid (maint_sched_req_valid),
      .dfi_seq_idle          (dfi_seq_idle),
      .dfi_stopped           (dfi_stopped),
      .seq_dfi_recover       (seq_dfi_recover),
      .maint_seq_debt        (maint_seq_debt),
      .maint_seq_ref_due     (maint_seq_ref_due),
      .queue_seq_empty       (queue_seq_empty),
      .disp_seq_pending      (disp_seq_pending),
      .dfi_reset_n           (dfi_reset_n),
      .dfi_init_start        (dfi_init_start),
      .dfi_frequency         (dfi_frequency),
      .dfi_init_complete     (dfi_init_complete),
      .dfi_phyupd_req        (dfi_phyupd_req),
      .dfi_phyupd_ack        (dfi_phyupd_ack),
      .dfi_ctrlupd_req       (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack       (dfi_ctrlupd_ack)
  );

endmodule
