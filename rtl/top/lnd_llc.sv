// Lindy-LLC top level

module lnd_llc
  import lnd_pkg::*;
#(
    parameter int SetsPerSlice  = 1024,
    parameter int InQueueDepth  = 16,
    parameter int RspQueueDepth = 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // AXI4 slave ports
    input  logic [    NumPorts-1:0]                 s_axi_awvalid,
    output logic [    NumPorts-1:0]                 s_axi_awready,
    input  logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_awid,
    input  logic [    NumPorts-1:0][ AddrWidth-1:0] s_axi_awaddr,
    input  logic [    NumPorts-1:0][           7:0] s_axi_awlen,
    input  logic [    NumPorts-1:0][           2:0] s_axi_awsize,
    input  logic [    NumPorts-1:0][           1:0] s_axi_awburst,
    input  logic [    NumPorts-1:0]                 s_axi_awlock,
    input  logic [    NumPorts-1:0][           3:0] s_axi_awcache,
    input  logic [    NumPorts-1:0][           2:0] s_axi_awprot,
    input  logic [    NumPorts-1:0][           3:0] s_axi_awqos,
    input  logic [    NumPorts-1:0][           3:0] s_axi_awregion,
    input  logic [    NumPorts-1:0][ UserWidth-1:0] s_axi_awuser,
    input  logic [    NumPorts-1:0]                 s_axi_wvalid,
    output logic [    NumPorts-1:0]                 s_axi_wready,
    input  logic [    NumPorts-1:0][ DataWidth-1:0] s_axi_wdata,
    input  logic [    NumPorts-1:0][ StrbWidth-1:0] s_axi_wstrb,
    input  logic [    NumPorts-1:0]                 s_axi_wlast,
    output logic [    NumPorts-1:0]                 s_axi_bvalid,
    input  logic [    NumPorts-1:0]                 s_axi_bready,
    output logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_bid,
    output logic [    NumPorts-1:0][           1:0] s_axi_bresp,
    input  logic [    NumPorts-1:0]                 s_axi_arvalid,
    output logic [    NumPorts-1:0]                 s_axi_arready,
    input  logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_arid,
    input  logic [    NumPorts-1:0][ AddrWidth-1:0] s_axi_araddr,
    input  logic [    NumPorts-1:0][           7:0] s_axi_arlen,
    input  logic [    NumPorts-1:0][           2:0] s_axi_arsize,
    input  logic [    NumPorts-1:0][           1:0] s_axi_arburst,
    input  logic [    NumPorts-1:0]                 s_axi_arlock,
    input  logic [    NumPorts-1:0][           3:0] s_axi_arcache,
    input  logic [    NumPorts-1:0][           2:0] s_axi_arprot,
    input  logic [    NumPorts-1:0][           3:0] s_axi_arqos,
    input  logic [    NumPorts-1:0][           3:0] s_axi_arregion,
    input  logic [    NumPorts-1:0][ UserWidth-1:0] s_axi_aruser,
    output logic [    NumPorts-1:0]                 s_axi_rvalid,
    input  logic [    NumPorts-1:0]                 s_axi_rready,
    output logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_rid,
    output logic [    NumPorts-1:0][ DataWidth-1:0] s_axi_rdata,
    output logic [    NumPorts-1:0][           1:0] s_axi_rresp,
    output logic [    NumPorts-1:0]                 s_axi_rlast,
    // AXI4 master ports
    output logic [   NumSlices-1:0]                 m_axi_awvalid,
    input  logic [   NumSlices-1:0]                 m_axi_awready,
    output logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_awid,
    output logic [   NumSlices-1:0][ AddrWidth-1:0] m_axi_awaddr,
    output logic [   NumSlices-1:0][           7:0] m_axi_awlen,
    output logic [   NumSlices-1:0][           2:0] m_axi_awsize,
    output logic [   NumSlices-1:0][           1:0] m_axi_awburst,
    output logic [   NumSlices-1:0][           3:0] m_axi_awcache,
    output logic [   NumSlices-1:0][           2:0] m_axi_awprot,
    output logic [   NumSlices-1:0]                 m_axi_wvalid,
    input  logic [   NumSlices-1:0]                 m_axi_wready,
    output logic [   NumSlices-1:0][ DataWidth-1:0] m_axi_wdata,
    output logic [   NumSlices-1:0][ StrbWidth-1:0] m_axi_wstrb,
    output logic [   NumSlices-1:0]                 m_axi_wlast,
    input  logic [   NumSlices-1:0]                 m_axi_bvalid,
    output logic [   NumSlices-1:0]                 m_axi_bready,
    input  logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_bid,
    input  logic [   NumSlices-1:0][           1:0] m_axi_bresp,
    output logic [   NumSlices-1:0]                 m_axi_arvalid,
    input  logic [   NumSlices-1:0]                 m_axi_arready,
    output logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_arid,
    output logic [   NumSlices-1:0][ AddrWidth-1:0] m_axi_araddr,
    output logic [   NumSlices-1:0][           7:0] m_axi_arlen,
    output logic [   NumSlices-1:0][           2:0] m_axi_arsize,
    output logic [   NumSlices-1:0][           1:0] m_axi_arburst,
    output logic [   NumSlices-1:0][           3:0] m_axi_arcache,
    output logic [   NumSlices-1:0][           2:0] m_axi_arprot,
    input  logic [   NumSlices-1:0]                 m_axi_rvalid,
    output logic [   NumSlices-1:0]                 m_axi_rready,
    input  logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_rid,
    input  logic [   NumSlices-1:0][ DataWidth-1:0] m_axi_rdata,
    input  logic [   NumSlices-1:0][           1:0] m_axi_rresp,
    input  logic [   NumSlices-1:0]                 m_axi_rlast,
    // APB slave
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [ApbAddrWidth-1:0]                 paddr,
    input  logic [ApbDataWidth-1:0]                 pwdata,
    output logic [ApbDataWidth-1:0]                 prdata,
    output logic                                    pready,
    output logic                                    pslverr,
    // Sideband
    input  logic                                    frame_sync,
    output logic                                    irq
);

  logic sync_rst_n;
  logic ctrl_port_enable;
  part_masks_t ctrl_port_masks;

  logic [NumPorts-1:0] port_xbar_req_valid;
  slice_idx_t [NumPorts-1:0] port_xbar_req_slice;
  req_flit_t [NumPorts-1:0] port_xbar_req_flit;
  logic [NumPorts-1:0][NumSlices-1:0] xbar_port_req_ready;
  logic [NumPorts-1:0] xbar_port_rsp_valid;
  rsp_beat_t [NumPorts-1:0] xbar_port_rsp_beat;
  logic [NumPorts-1:0][NumSlices-1:0] xbar_port_wack_valid;
  wack_t [NumPorts-1:0][NumSlices-1:0] xbar_port_wack;

  logic [NumSlices-1:0][NumPorts-1:0] xbar_slice_req_valid;
  line_req_t [NumSlices-1:0][NumPorts-1:0] xbar_slice_req;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_req_issue;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_req_commit;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_req_rewind;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_rsp_valid;
  rsp_beat_t [NumSlices-1:0][NumPorts-1:0] slice_xbar_rsp_beat;
  logic [NumSlices-1:0][NumPorts-1:0] xbar_slice_rsp_credit;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_wack_valid;
  wack_t [NumSlices-1:0][NumPorts-1:0] slice_xbar_wack;

  logic [NumSlices-1:0] slice_ctrl_clear_done;
  logic [NumSlices-1:0] slice_ctrl_wb_err_valid;
  wb_err_t [NumSlices-1:0] slice_ctrl_wb_err;
  logic [NumSlices-1:0] slice_ctrl_hit_valid;
  part_id_t [NumSlices-1:0] slice_ctrl_hit_part;
  part_occ_t [NumSlices-1:0] slice_ctrl_occ;
  logic [NumSlices-1:0] slice_ctrl_ecc_err_valid;
  ecc_err_t [NumSlices-1:0] slice_ctrl_ecc_err;
  logic [NumSlices-1:0] slice_ctrl_ecc_corr_valid;

  logic ctrl_maint_cmd_valid;
  maint_cmd_t ctrl_maint_cmd;
  logic ctrl_maint_reclaim_valid;
  part_masks_t ctrl_maint_reclaim_ways;
  logic maint_ctrl_busy;
  logic maint_ctrl_done;
  logic maint_ctrl_reclaim_done;
  logic maint_ctrl_err;
  logic maint_slice_start;
  maint_cmd_t maint_slice_cmd;
  logic [NumSlices-1:0] slice_maint_done;

  logic ctrl_stash_desc_valid;
  pf_desc_t ctrl_stash_desc;
  logic stash_ctrl_full;
  logic stash_ctrl_busy;
  logic stash_ctrl_done;
  logic stash_ctrl_err;
  logic [NumSlices-1:0] stash_slice_pf_valid;
  pf_req_t [NumSlices-1:0] stash_slice_pf;
  logic [NumSlices-1:0] slice_stash_pf_ready;
  logic [NumSlices-1:0] slice_stash_pf_done_valid;
  logic [NumSlices-1:0] slice_stash_pf_done_err;

  // Synchronize the reset release
  lnd_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (sync_rst_n)
  );

  // Open the ports once every slice has cleared its state
  assign ctrl_port_enable = &slice_ctrl_clear_done;

  // Port front ends
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    lnd_port u_port (
        .clk                 (clk),
        .rst_n               (sync_rst_n),
        .ctrl_port_enable    (ctrl_port_enable),
        .ctrl_port_masks     (ctrl_port_masks),
        .s_axi_awvalid       (s_axi_awvalid[port]),
        .s_axi_awready       (s_axi_awready[port]),
        .s_axi_awid          (s_axi_awid[port]),
        .s_axi_awaddr        (s_axi_awaddr[port]),
        .s_axi_awlen         (s_axi_awlen[port]),
        .s_axi_awsize        (s_axi_awsize[port]),
        .s_axi_awburst       (s_axi_awburst[port]),
        .s_axi_awlock        (s_axi_awlock[port]),
        .s_axi_awcache       (s_axi_awcache[port]),
        .s_axi_awprot        (s_axi_awprot[port]),
        .s_axi_awqos         (s_axi_awqos[port]),
        .s_axi_awregion      (s_axi_awregion[port]),
        .s_axi_awuser        (s_axi_awuser[port]),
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
        .s_axi_arlock        (s_axi_arlock[port]),
        .s_axi_arcache       (s_axi_arcache[port]),
        .s_axi_arprot        (s_axi_arprot[port]),
        .s_axi_arqos         (s_axi_arqos[port]),
        .s_axi_arregion      (s_axi_arregion[port]),
        .s_axi_aruser        (s_axi_aruser[port]),
        .s_axi_rvalid        (s_axi_rvalid[port]),
        .s_axi_rready        (s_axi_rready[port]),
        .s_axi_rid           (s_axi_rid[port]),
        .s_axi_rdata         (s_axi_rdata[port]),
        .s_axi_rresp         (s_axi_rresp[port]),
        .s_axi_rlast         (s_axi_rlast[port]),
        .port_xbar_req_valid (port_xbar_req_valid[port]),
        .port_xbar_req_slice (port_xbar_req_slice[port]),
        .port_xbar_req_flit  (port_xbar_req_flit[port]),
        .xbar_port_req_ready (xbar_port_req_ready[port]),
        .xbar_port_rsp_valid (xbar_port_rsp_valid[port]),
        .xbar_port_rsp_beat  (xbar_port_rsp_beat[port]),
        .xbar_port_wack_valid(xbar_port_wack_valid[port]),
        .xbar_port_wack      (xbar_port_wack[port])
    );
  end

  // Crossbar
  lnd_xbar #(
      .InQueueDepth (InQueueDepth),
      .RspQueueDepth(RspQueueDepth)
  ) u_xbar (
      .clk                  (clk),
      .rst_n                (sync_rst_n),
      .port_xbar_req_valid  (port_xbar_req_valid),
      .port_xbar_req_slice  (port_xbar_req_slice),
      .port_xbar_req_flit   (port_xbar_req_flit),
      .xbar_port_req_ready  (xbar_port_req_ready),
      .xbar_port_rsp_valid  (xbar_port_rsp_valid),
      .xbar_port_rsp_beat   (xbar_port_rsp_beat),
      .xbar_port_wack_valid (xbar_port_wack_valid),
      .xbar_port_wack       (xbar_port_wack),
      .xbar_slice_req_valid (xbar_slice_req_valid),
      .xbar_slice_req       (xbar_slice_req),
      .slice_xbar_req_issue (slice_xbar_req_issue),
      .slice_xbar_req_commit(slice_xbar_req_commit),
      .slice_xbar_req_rewind(slice_xbar_req_rewind),
      .slice_xbar_rsp_valid (slice_xbar_rsp_valid),
      .slice_xbar_rsp_beat  (slice_xbar_rsp_beat),
      .xbar_slice_rsp_credit(xbar_slice_rsp_credit),
      .slice_xbar_wack_valid(slice_xbar_wack_valid),
      .slice_xbar_wack      (slice_xbar_wack)
  );

  // Slices
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    lnd_slice #(
        .SliceIndex   (slice),
        .SetsPerSlice (SetsPerSlice),
        .RspQueueDepth(RspQueueDepth)
    ) u_slice (
        .clk                      (clk),
        .rst_n                    (sync_rst_n),
        .xbar_slice_req_valid     (xbar_slice_req_valid[slice]),
        .xbar_slice_req           (xbar_slice_req[slice]),
        .slice_xbar_req_issue     (slice_xbar_req_issue[slice]),
        .slice_xbar_req_commit    (slice_xbar_req_commit[slice]),
        .slice_xbar_req_rewind    (slice_xbar_req_rewind[slice]),
        .slice_xbar_rsp_valid     (slice_xbar_rsp_valid[slice]),
        .slice_xbar_rsp_beat      (slice_xbar_rsp_beat[slice]),
        .xbar_slice_rsp_credit    (xbar_slice_rsp_credit[slice]),
        .slice_xbar_wack_valid    (slice_xbar_wack_valid[slice]),
        .slice_xbar_wack          (slice_xbar_wack[slice]),
        .slice_ctrl_clear_done    (slice_ctrl_clear_done[slice]),
        .slice_ctrl_wb_err_valid  (slice_ctrl_wb_err_valid[slice]),
        .slice_ctrl_wb_err        (slice_ctrl_wb_err[slice]),
        .slice_ctrl_hit_valid     (slice_ctrl_hit_valid[slice]),
        .slice_ctrl_hit_part      (slice_ctrl_hit_part[slice]),
        .slice_ctrl_occ           (slice_ctrl_occ[slice]),
        .slice_ctrl_ecc_err_valid (slice_ctrl_ecc_err_valid[slice]),
        .slice_ctrl_ecc_err       (slice_ctrl_ecc_err[slice]),
        .slice_ctrl_ecc_corr_valid(slice_ctrl_ecc_corr_valid[slice]),
        .maint_slice_start        (maint_slice_start),
        .maint_slice_cmd          (maint_slice_cmd),
        .slice_maint_done         (slice_maint_done[slice]),
        .stash_slice_pf_valid     (stash_slice_pf_valid[slice]),
        .stash_slice_pf           (stash_slice_pf[slice]),
        .slice_stash_pf_ready     (slice_stash_pf_ready[slice]),
        .slice_stash_pf_done_valid(slice_stash_pf_done_valid[slice]),
        .slice_stash_pf_done_err  (slice_stash_pf_done_err[slice]),
        .m_axi_awvalid            (m_axi_awvalid[slice]),
        .m_axi_awready            (m_axi_awready[slice]),
        .m_axi_awid               (m_axi_awid[slice]),
        .m_axi_awaddr             (m_axi_awaddr[slice]),
        .m_axi_awlen              (m_axi_awlen[slice]),
        .m_axi_awsize             (m_axi_awsize[slice]),
        .m_axi_awburst            (m_axi_awburst[slice]),
        .m_axi_awcache            (m_axi_awcache[slice]),
        .m_axi_awprot             (m_axi_awprot[slice]),
        .m_axi_wvalid             (m_axi_wvalid[slice]),
        .m_axi_wready             (m_axi_wready[slice]),
        .m_axi_wdata              (m_axi_wdata[slice]),
        .m_axi_wstrb              (m_axi_wstrb[slice]),
        .m_axi_wlast              (m_axi_wlast[slice]),
        .m_axi_bvalid             (m_axi_bvalid[slice]),
        .m_axi_bready             (m_axi_bready[slice]),
        .m_axi_bid                (m_axi_bid[slice]),
        .m_axi_bresp              (m_axi_bresp[slice]),
        .m_axi_arvalid            (m_axi_arvalid[slice]),
        .m_axi_arready            (m_axi_arready[slice]),
        .m_axi_arid               (m_axi_arid[slice]),
        .m_axi_araddr             (m_axi_araddr[slice]),
        .m_axi_arlen              (m_axi_arlen[slice]),
        .m_axi_arsize             (m_axi_arsize[slice]),
        .m_axi_arburst            (m_axi_arburst[slice]),
        .m_axi_arcache            (m_axi_arcache[slice]),
        .m_axi_arprot             (m_axi_arprot[slice]),
        .m_axi_rvalid             (m_axi_rvalid[slice]),
        .m_axi_rready             (m_axi_rready[slice]),
        .m_axi_rid                (m_axi_rid[slice]),
        .m_axi_rdata              (m_axi_rdata[slice]),
        .m_axi_rresp              (m_axi_rresp[slice]),
        .m_axi_rlast              (m_axi_rlast[slice])
    );
  end

  // Partition control
  lnd_part_ctrl u_part_ctrl (
      .clk                      (clk),
      .rst_n                    (sync_rst_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .frame_sync               (frame_sync),
      .ctrl_clear_done          (ctrl_port_enable),
      .ctrl_port_masks          (ctrl_port_masks),
      .slice_ctrl_wb_err_valid  (slice_ctrl_wb_err_valid),
      .slice_ctrl_wb_err        (slice_ctrl_wb_err),
      .slice_ctrl_hit_valid     (slice_ctrl_hit_valid),
      .slice_ctrl_hit_part      (slice_ctrl_hit_part),
      .slice_ctrl_occ           (slice_ctrl_occ),
      .slice_ctrl_ecc_err_valid (slice_ctrl_ecc_err_valid),
      .slice_ctrl_ecc_err       (slice_ctrl_ecc_err),
      .slice_ctrl_ecc_corr_valid(slice_ctrl_ecc_corr_valid),
      .ctrl_maint_cmd_valid     (ctrl_maint_cmd_valid),
      .ctrl_maint_cmd           (ctrl_maint_cmd),
      .ctrl_maint_reclaim_valid (ctrl_maint_reclaim_valid),
      .ctrl_maint_reclaim_ways  (ctrl_maint_reclaim_ways),
      .maint_ctrl_busy          (maint_ctrl_busy),
      .maint_ctrl_done          (maint_ctrl_done),
      .maint_ctrl_reclaim_done  (maint_ctrl_reclaim_done),
      .maint_ctrl_err           (maint_ctrl_err),
      .ctrl_stash_desc_valid    (ctrl_stash_desc_valid),
      .ctrl_stash_desc          (ctrl_stash_desc),
      .stash_ctrl_full          (stash_ctrl_full),
      .stash_ctrl_busy          (stash_ctrl_busy),
      .stash_ctrl_done          (stash_ctrl_done),
      .stash_ctrl_err           (stash_ctrl_err),
      .irq                      (irq)
  );

  // Maintenance engine
  lnd_maint u_maint (
      .clk                     (clk),
      .rst_n                   (sync_rst_n),
      .ctrl_clear_done         (ctrl_port_enable),
      .ctrl_maint_cmd_valid    (ctrl_maint_cmd_valid),
      .ctrl_maint_cmd          (ctrl_maint_cmd),
      .ctrl_maint_reclaim_valid(ctrl_maint_reclaim_valid),
      .ctrl_maint_reclaim_ways (ctrl_maint_reclaim_ways),
      .ctrl_maint_masks        (ctrl_port_masks),
      .maint_ctrl_busy         (maint_ctrl_busy),
      .maint_ctrl_done         (maint_ctrl_done),
      .maint_ctrl_reclaim_done (maint_ctrl_reclaim_done),
      .maint_ctrl_err          (maint_ctrl_err),
      .slice_maint_wb_err_valid(slice_ctrl_wb_err_valid),
      .maint_slice_start       (maint_slice_start),
      .maint_slice_cmd         (maint_slice_cmd),
      .slice_maint_done        (slice_maint_done)
  );

  // Stash prefill engine
  lnd_stash u_stash (
      .clk                      (clk),
      .rst_n                    (sync_rst_n),
      .ctrl_clear_done          (ctrl_port_enable),
      .ctrl_stash_desc_valid    (ctrl_stash_desc_valid),
      .ctrl_stash_desc          (ctrl_stash_desc),
      .ctrl_stash_masks         (ctrl_port_masks),
      .stash_ctrl_full          (stash_ctrl_full),
      .stash_ctrl_busy          (stash_ctrl_busy),
      .stash_ctrl_done          (stash_ctrl_done),
      .stash_ctrl_err           (stash_ctrl_err),
      .stash_slice_pf_valid     (stash_slice_pf_valid),
      .stash_slice_pf           (stash_slice_pf),
      .slice_stash_pf_ready     (slice_stash_pf_ready),
      .slice_stash_pf_done_valid(slice_stash_pf_done_valid),
      .slice_stash_pf_done_err  (slice_stash_pf_done_err)
  );

endmodule
