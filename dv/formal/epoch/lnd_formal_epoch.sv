// Epoch commit proof harness

module lnd_formal_epoch
  import lnd_pkg::*;
  import lnd_port_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    // APB master
    input logic                                        psel,
    input logic                                        penable,
    input logic                                        pwrite,
    input logic                     [ApbAddrWidth-1:0] paddr,
    input logic                     [ApbDataWidth-1:0] pwdata,
    input logic                                        frame_sync,
    input logic                                        port_enable,
    // read and write address channels of one port
    input logic                                        s_axi_arvalid,
    input logic                     [             7:0] s_axi_arid,
    input logic                     [            39:0] s_axi_araddr,
    input logic                     [             7:0] s_axi_arlen,
    input logic                     [             2:0] s_axi_arsize,
    input logic                     [             1:0] s_axi_arburst,
    input logic                     [             4:0] s_axi_aruser,
    input logic                                        read_seg_take,
    input logic                                        s_axi_awvalid,
    input logic                     [             7:0] s_axi_awid,
    input logic                     [            39:0] s_axi_awaddr,
    input logic                     [             7:0] s_axi_awlen,
    input logic                     [             2:0] s_axi_awsize,
    input logic                     [             1:0] s_axi_awburst,
    input logic                     [             4:0] s_axi_awuser,
    input logic                                        s_axi_wvalid,
    input logic                     [           255:0] s_axi_wdata,
    input logic                     [            31:0] s_axi_wstrb,
    input logic                                        track_alloc_ready,
    input lnd_port_pkg::track_idx_t                    track_alloc_idx,
    input logic                                        write_line_pop
);

  localparam logic [ApbAddrWidth-1:0] CommitCtrlOffset = 12'h010;
  localparam logic [ApbAddrWidth-1:0] ShadowMaskOffset = 12'h040;
  localparam int ShadowBankBits = PartIdxWidth + 2;
  localparam logic [IdWidth-1:0] TrackedId = 8'd1;

  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  part_masks_t masks;
  logic maint_cmd_valid;
  maint_cmd_t maint_cmd;
  logic reclaim_valid;
  part_masks_t reclaim_ways;
  logic stash_desc_valid;
  pf_desc_t stash_desc;
  logic irq;

  logic s_axi_arready;
  logic read_seg_valid;
  read_seg_t read_seg;
  logic s_axi_awready;
  logic s_axi_wready;
  logic track_alloc_valid;
  logic [IdWidth-1:0] track_alloc_id;
  logic track_line_valid;
  logic track_done_valid;
  track_idx_t track_idx;
  logic write_line_valid;
  line_req_t write_line;

  // Partition control with idle slices and engines
  lnd_part_ctrl u_part_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .frame_sync               (frame_sync),
      .ctrl_clear_done          (1'b1),
      .ctrl_port_masks          (masks),
      .slice_ctrl_wb_err_valid  ('0),
      .slice_ctrl_wb_err        ('0),
      .slice_ctrl_hit_valid     ('0),
      .slice_ctrl_hit_part      ('0),
      .slice_ctrl_occ           ('0),
      .slice_ctrl_ecc_err_valid ('0),
      .slice_ctrl_ecc_err       ('0),
      .slice_ctrl_ecc_corr_valid('0),
      .ctrl_maint_cmd_valid     (maint_cmd_valid),
      .ctrl_maint_cmd           (maint_cmd),
      .ctrl_maint_reclaim_valid (reclaim_valid),
      .ctrl_maint_reclaim_ways  (reclaim_ways),
      .maint_ctrl_busy          (1'b0),
      .maint_ctrl_done          (1'b0),
      .maint_ctrl_reclaim_done  (1'b0),
      .maint_ctrl_err           (1'b0),
      .ctrl_stash_desc_valid    (stash_desc_valid),
      .ctrl_stash_desc          (stash_desc),
      .stash_ctrl_full          (1'b0),
      .stash_ctrl_busy          (1'b0),
      .stash_ctrl_done          (1'b0),
      .stash_ctrl_err           (1'b0),
      .irq                      (irq)
  );

  // The two splitters of one port, which take the mask snapshot
  lnd_port_rsplit u_rsplit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (port_enable),
      .masks               (masks),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_aruser        (s_axi_aruser),
      .split_port_seg_valid(read_seg_valid),
      .split_port_seg      (read_seg),
      .port_split_seg_take (read_seg_take)
  );

  lnd_port_wsplit u_wsplit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .enable                 (port_enable),
      .masks                  (masks),
      .s_axi_awvalid          (s_axi_awvalid),
      .s_axi_awready          (s_axi_awready),
      .s_axi_awid             (s_axi_awid),
      .s_axi_awaddr           (s_axi_awaddr),
      .s_axi_awlen            (s_axi_awlen),
      .s_axi_awsize           (s_axi_awsize),
      .s_axi_awburst          (s_axi_awburst),
      .s_axi_awuser           (s_axi_awuser),
      .s_axi_wvalid           (s_axi_wvalid),
      .s_axi_wready           (s_axi_wready),
      .s_axi_wdata            (s_axi_wdata),
      .s_axi_wstrb            (s_axi_wstrb),
      .split_track_alloc_valid(track_alloc_valid),
      .split_track_alloc_id   (track_alloc_id),
      .track_split_alloc_ready(track_alloc_ready),
      .track_split_alloc_idx  (track_alloc_idx),
      .split_track_line_valid (track_line_valid),
      .split_track_done_valid (track_done_valid),
      .split_track_idx        (track_idx),
      .split_port_line_valid  (write_line_valid),
      .split_port_line        (write_line),
      .port_split_line_pop    (write_line_pop)
  );

  // Start in reset for one cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  // APB master protocol
  logic apb_setup_q = 1'b0;
  logic [ApbAddrWidth+ApbDataWidth:0] apb_req_q;
  logic apb_access;
  assign apb_access = psel && penable && pready;
  always_ff @(posedge clk) begin
    apb_setup_q <= psel && !apb_access;
    apb_req_q   <= {pwrite, paddr, pwdata};
  end
  always_comb begin
    assume (!penable || psel);
    assume (!penable || apb_setup_q);
    assume (!apb_setup_q || (psel && penable));
    assume (!apb_setup_q || apb_req_q == {pwrite, paddr, pwdata});
  end

  // Reference model of the arm bit, the shadow set and the active set
  logic write_done;
  logic sw_commit;
  logic commit;
  logic arm_q;
  part_masks_t shadow_q;
  part_masks_t active_q;

  assign write_done = apb_access && pwrite && !pslverr;
  assign sw_commit = write_done && paddr == CommitCtrlOffset && pwdata[1];
  assign commit = (arm_q && frame_sync) || sw_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      shadow_q <= '1;
      active_q <= '1;
    end else begin
      if (write_done && paddr == CommitCtrlOffset) begin
        arm_q <= pwdata[0] && !pwdata[1];
      end else if (commit) begin
        arm_q <= 1'b0;
      end
      if (write_done && paddr[ApbAddrWidth-1:ShadowBankBits] ==
          ShadowMaskOffset[ApbAddrWidth-1:ShadowBankBits]) begin
        shadow_q[paddr[ShadowBankBits-1:2]] <= pwdata[NumWays-1:0];
      end
      if (commit) begin
        active_q <= shadow_q;
      end
    end
  end

  // History of the masks seen by the port and the engines
  logic run_q = 1'b0;
  logic commit_q;
  part_masks_t masks_q;
  part_masks_t shadow_past_q;
  always_ff @(posedge clk) begin
    run_q <= rst_n;
    commit_q <= commit;
    masks_q <= masks;
    shadow_past_q <= shadow_q;
  end

  // Track the one read burst and the one write burst that carry TrackedId
  logic ar_handshake;
  logic aw_handshake;
  logic read_seen_q;
  logic write_seen_q;
  way_mask_t read_expect_q;
  way_mask_t write_expect_q;
  axuser_t ar_user;
  axuser_t aw_user;
  assign ar_user = axuser_t'(s_axi_aruser);
  assign aw_user = axuser_t'(s_axi_awuser);
  assign ar_handshake = s_axi_arvalid && s_axi_arready;
  assign aw_handshake = s_axi_awvalid && s_axi_awready;

  always_comb begin
    assume (!(ar_handshake && s_axi_arid == TrackedId && read_seen_q));
    assume (!(aw_handshake && s_axi_awid == TrackedId && write_seen_q));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen_q  <= 1'b0;
      write_seen_q <= 1'b0;
    end else begin
      if (ar_handshake && s_axi_arid == TrackedId) begin
        read_seen_q   <= 1'b1;
        read_expect_q <= active_q[ar_user.part];
      end
      if (aw_handshake && s_axi_awid == TrackedId) begin
        write_seen_q   <= 1'b1;
        write_expect_q <= active_q[aw_user.part];
      end
    end
  end

  // Take only what is offered
  always_comb begin
    assume (!read_seg_take || read_seg_valid);
    assume (!write_line_pop || write_line_valid);
  end

  // Give the tracked write burst its own tracker index
  always_comb begin
    assume (!track_alloc_valid || track_alloc_idx == track_idx_t'(track_alloc_id == TrackedId));
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the active set equals the reference model
      assert (masks == active_q);
      // the masks change only in the cycle after a commit
      if (run_q && !commit_q) assert (masks == masks_q);
      // a commit copies the shadow set
      if (run_q && commit_q) assert (masks == shadow_past_q);
      // every line of the tracked bursts carries the handshake's snapshot
      if (read_seg_valid && read_seg.id == TrackedId) assert (read_seg.mask == read_expect_q);
      if (write_line_valid && write_line.hdr.tag == req_tag_t'(1))
        assert (write_line.hdr.mask == write_expect_q);
    end
  end

endmodule
