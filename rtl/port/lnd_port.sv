// Port front end

module lnd_port (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          ctrl_port_enable,
    input  lnd_pkg::part_masks_t                          ctrl_port_masks,
    // AXI4 slave
    input  logic                                          s_axi_awvalid,
    output logic                                          s_axi_awready,
    input  logic                 [                   7:0] s_axi_awid,
    input  logic                 [                  39:0] s_axi_awaddr,
    input  logic                 [                   7:0] s_axi_awlen,
    input  logic                 [                   2:0] s_axi_awsize,
    input  logic                 [                   1:0] s_axi_awburst,
    input  logic                                          s_axi_awlock,
    input  logic                 [                   3:0] s_axi_awcache,
    input  logic                 [                   2:0] s_axi_awprot,
    input  logic                 [                   3:0] s_axi_awqos,
    input  logic                 [                   3:0] s_axi_awregion,
    input  logic                 [                   4:0] s_axi_awuser,
    input  logic                                          s_axi_wvalid,
    output logic                                          s_axi_wready,
    input  logic                 [                 255:0] s_axi_wdata,
    input  logic                 [                  31:0] s_axi_wstrb,
    input  logic                                          s_axi_wlast,
    output logic                                          s_axi_bvalid,
    input  logic                                          s_axi_bready,
    output logic                 [                   7:0] s_axi_bid,
    output logic                 [                   1:0] s_axi_bresp,
    input  logic                                          s_axi_arvalid,
    output logic                                          s_axi_arready,
    input  logic                 [                   7:0] s_axi_arid,
    input  logic                 [                  39:0] s_axi_araddr,
    input  logic                 [                   7:0] s_axi_arlen,
    input  logic                 [                   2:0] s_axi_arsize,
    input  logic                 [                   1:0] s_axi_arburst,
    input  logic                                          s_axi_arlock,
    input  logic                 [                   3:0] s_axi_arcache,
    input  logic                 [                   2:0] s_axi_arprot,
    input  logic                 [                   3:0] s_axi_arqos,
    input  logic                 [                   3:0] s_axi_arregion,
    input  logic                 [                   4:0] s_axi_aruser,
    output logic                                          s_axi_rvalid,
    input  logic                                          s_axi_rready,
    output logic                 [                   7:0] s_axi_rid,
    output logic                 [                 255:0] s_axi_rdata,
    output logic                 [                   1:0] s_axi_rresp,
    output logic                                          s_axi_rlast,
    // request link
    output logic                                          port_xbar_req_valid,
    output lnd_pkg::slice_idx_t                           port_xbar_req_slice,
    output lnd_pkg::req_flit_t                            port_xbar_req_flit,
    input  logic                 [lnd_pkg::NumSlices-1:0] xbar_port_req_ready,
    // response link
    input  logic                                          xbar_port_rsp_valid,
    input  lnd_pkg::rsp_beat_t                            xbar_port_rsp_beat,
    // write-ack link
    input  logic                 [lnd_pkg::NumSlices-1:0] xbar_port_wack_valid,
    input  lnd_pkg::wack_t       [lnd_pkg::NumSlices-1:0] xbar_port_wack
);

  import lnd_pkg::*;
  import lnd_port_pkg::*;

  logic read_seg_valid;
  read_seg_t read_seg;
  logic read_seg_take;

  logic write_line_valid;
  line_req_t write_line;
  logic write_line_pop;
  logic track_alloc_valid;
  logic [IdWidth-1:0] track_alloc_id;
  logic track_alloc_ready;
  track_idx_t track_alloc_idx;
  logic track_line_valid;
  logic track_done_valid;
  track_idx_t track_idx;
  // verilator lint_off UNUSEDSIGNAL
  // Entry state and the first-segment flag are read by the bound checker.
  logic [WriteBursts-1:0] track_valid;
  logic track_release_valid;
  track_idx_t track_release_idx;
  logic [WriteBursts-1:0] track_head;
  logic [WriteBursts-1:0] track_done;
  logic [WriteBursts-1:0] track_busy;
  logic track_pick_valid;
  track_idx_t track_pick_idx;

  logic rob_alloc_valid;
  logic rob_alloc_ready;
  rob_idx_t rob_alloc_idx;
  logic [RobEntries-1:0] rob_valid;
  logic rob_release_valid;
  rob_idx_t rob_release_idx;
  logic [1:0] rob_out_count;
  logic [RobEntries-1:0] rob_head;
  logic [RobEntries-1:0] rob_first_in;
  logic rob_pick_valid;
  rob_idx_t rob_pick_idx;
  logic link_read_first_q;
  // verilator lint_on UNUSEDSIGNAL

  logic link_valid_q;
  slice_idx_t link_slice_q;
  req_flit_t link_flit_q;
  logic write_second_q;
  logic last_write_q;
  logic link_taken;
  logic link_free;
  logic read_candidate;
  logic write_candidate;
  logic pick_read;
  logic pick_write;
  logic pick_second;
  logic link_load;
  req_flit_t read_flit;
  req_flit_t write_flit;
  logic unused_axi_fields;

  // Ignore the burst control fields; exclusives are answered OKAY
  assign unused_axi_fields = ^{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos,
                               s_axi_awregion, s_axi_wlast, s_axi_arlock, s_axi_arcache,
                               s_axi_arprot, s_axi_arqos, s_axi_arregion};

  // Split read bursts
  lnd_port_rsplit u_rsplit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (ctrl_port_enable),
      .masks               (ctrl_port_masks),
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

  // Split write bursts and gather data
  lnd_port_wsplit u_wsplit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .enable                 (ctrl_port_enable),
      .masks                  (ctrl_port_masks),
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

  lnd_port_wtrack u_wtrack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .split_track_alloc_valid(track_alloc_valid),
      .split_track_alloc_id   (track_alloc_id),
      .track_split_alloc_ready(track_alloc_ready),
      .track_split_alloc_idx  (track_alloc_idx),
      .split_track_line_valid (track_line_valid),
      .split_track_done_valid (track_done_valid),
      .split_track_idx        (track_idx),
      .xbar_port_wack_valid   (xbar_port_wack_valid),
      .xbar_port_wack         (xbar_port_wack),
      .s_axi_bvalid           (s_axi_bvalid),
      .s_axi_bready           (s_axi_bready),
      .s_axi_bid              (s_axi_bid),
      .s_axi_bresp            (s_axi_bresp),
      .track_valid            (track_valid),
      .track_release_valid    (track_release_valid),
      .track_release_idx      (track_release_idx),
      .track_head             (track_head),
      .track_done             (track_done),
      .track_busy             (track_busy),
      .track_pick_valid       (track_pick_valid),
      .track_pick_idx         (track_pick_idx)
  );

  // Reorder read data
  lnd_port_rob u_rob (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_rob_alloc_valid(rob_alloc_valid),
      .port_rob_alloc_id   (read_seg.id),
      .port_rob_alloc_seg  (read_seg.rob),
      .rob_port_alloc_ready(rob_alloc_ready),
      .rob_port_alloc_idx  (rob_alloc_idx),
      .xbar_port_rsp_valid (xbar_port_rsp_valid),
      .xbar_port_rsp_beat  (xbar_port_rsp_beat),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .rob_valid           (rob_valid),
      .rob_release_valid   (rob_release_valid),
      .rob_release_idx     (rob_release_idx),
      .rob_out_count       (rob_out_count),
      .rob_head            (rob_head),
      .rob_first_in        (rob_first_in),
      .rob_pick_valid      (rob_pick_valid),
      .rob_pick_idx        (rob_pick_idx)
  );

  // Choose the next flit; reads and writes alternate, and a write line goes out whole
  assign link_taken = link_valid_q && xbar_port_req_ready[link_slice_q];
  assign link_free = !link_valid_q || link_taken;
  assign read_candidate = read_seg_valid && rob_alloc_ready;
  assign write_candidate = write_line_valid;
  assign pick_second = write_second_q;
  assign pick_write = !write_second_q && write_candidate && (!read_candidate || !last_write_q);
  assign pick_read = !write_second_q && read_candidate && (!write_candidate || last_write_q);
  assign link_load = link_free && (pick_second || pick_write || pick_read);

  assign read_seg_take = link_free && pick_read;
  assign rob_alloc_valid = read_seg_take;
  assign write_line_pop = link_free && (pick_second || (pick_write && !(&write_line.hdr.halves)));

  // Form a read flit
  always_comb begin
    read_flit.hdr.write = 1'b0;
    read_flit.hdr.line_addr = read_seg.line_addr;
    read_flit.hdr.tag = req_tag_t'(rob_alloc_idx);
    read_flit.hdr.halves = read_seg.halves;
    read_flit.hdr.mask = read_seg.mask;
    read_flit.hdr.part = read_seg.user.part;
    read_flit.hdr.stash = read_seg.user.stash;
    read_flit.hdr.consume_once = read_seg.user.consume_once;
    read_flit.hdr.partial = 1'b0;
    read_flit.beat = !read_seg.halves[0];
    read_flit.last = 1'b1;
    read_flit.data = '0;
    read_flit.strb = '0;
  end

  // Form a write flit for each half carried
  always_comb begin
    write_flit.hdr = write_line.hdr;
    write_flit.beat = pick_second || !write_line.hdr.halves[0];
    write_flit.last = pick_second || !(&write_line.hdr.halves);
    write_flit.data = write_flit.beat ? write_line.data[DataWidth+:DataWidth] :
        write_line.data[0+:DataWidth];
    write_flit.strb = write_flit.beat ? write_line.strb[StrbWidth+:StrbWidth] :
        write_line.strb[0+:StrbWidth];
  end

  // Load the link register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_slice_q <= '0;
      link_flit_q <= '0;
      link_read_first_q <= 1'b0;
      write_second_q <= 1'b0;
      last_write_q <= 1'b0;
    end else begin
      if (link_load) begin
        link_valid_q <= 1'b1;
        link_flit_q <= pick_read ? read_flit : write_flit;
        link_slice_q <= slice_of(pick_read ? read_seg.line_addr : write_line.hdr.line_addr);
        link_read_first_q <= pick_read && read_seg.first;
        write_second_q <= pick_write && (&write_line.hdr.halves);
        last_write_q <= !pick_read;
      end else if (link_taken) begin
        link_valid_q <= 1'b0;
      end
    end
  end

  assign port_xbar_req_valid = link_valid_q;
  assign port_xbar_req_slice = link_slice_q;
  assign port_xbar_req_flit  = link_flit_q;

endmodule
