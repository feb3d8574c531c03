// Port front end checker

// verilator lint_off SYNCASYNCNET
// The assertions sample the asynchronous reset as their disable condition.
module lnd_port_chk (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                ctrl_port_enable,
    input lnd_pkg::part_masks_t                                ctrl_port_masks,
    // AXI4 slave
    input logic                                                s_axi_awvalid,
    input logic                                                s_axi_awready,
    input logic                     [                     7:0] s_axi_awid,
    input logic                     [                    39:0] s_axi_awaddr,
    input logic                     [                     7:0] s_axi_awlen,
    input logic                     [                     2:0] s_axi_awsize,
    input logic                     [                     1:0] s_axi_awburst,
    input logic                     [                     4:0] s_axi_awuser,
    input logic                                                s_axi_wvalid,
    input logic                                                s_axi_wready,
    input logic                     [                   255:0] s_axi_wdata,
    input logic                     [                    31:0] s_axi_wstrb,
    input logic                                                s_axi_wlast,
    input logic                                                s_axi_bvalid,
    input logic                                                s_axi_bready,
    input logic                     [                     7:0] s_axi_bid,
    input logic                     [                     1:0] s_axi_bresp,
    input logic                                                s_axi_arvalid,
    input logic                                                s_axi_arready,
    input logic                     [                     7:0] s_axi_arid,
    input logic                     [                    39:0] s_axi_araddr,
    input logic                     [                     7:0] s_axi_arlen,
    input logic                     [                     2:0] s_axi_arsize,
    input logic                     [                     1:0] s_axi_arburst,
    input logic                     [                     4:0] s_axi_aruser,
    input logic                                                s_axi_rvalid,
    input logic                                                s_axi_rready,
    input logic                     [                     7:0] s_axi_rid,
    input logic                     [                   255:0] s_axi_rdata,
    input logic                     [                     1:0] s_axi_rresp,
    input logic                                                s_axi_rlast,
    // links
    input logic                                                port_xbar_req_valid,
    input lnd_pkg::slice_idx_t                                 port_xbar_req_slice,
    input lnd_pkg::req_flit_t                                  port_xbar_req_flit,
    input logic                     [  lnd_pkg::NumSlices-1:0] xbar_port_req_ready,
    input logic                                                xbar_port_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the entry index of a response beat is checked here.
    input lnd_pkg::rsp_beat_t                                  xbar_port_rsp_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     [  lnd_pkg::NumSlices-1:0] xbar_port_wack_valid,
    input lnd_pkg::wack_t           [  lnd_pkg::NumSlices-1:0] xbar_port_wack,
    // internal state
    input logic                                                rob_alloc_valid,
    input lnd_port_pkg::read_seg_t                             read_seg,
    input lnd_port_pkg::rob_idx_t                              rob_alloc_idx,
    input logic                     [ lnd_pkg::RobEntries-1:0] rob_valid,
    input logic                                                rob_release_valid,
    input lnd_port_pkg::rob_idx_t                              rob_release_idx,
    input logic                     [                     1:0] rob_out_count,
    input logic                     [ lnd_pkg::RobEntries-1:0] rob_head,
    input logic                     [ lnd_pkg::RobEntries-1:0] rob_first_in,
    input logic                                                rob_pick_valid,
    input lnd_port_pkg::rob_idx_t                              rob_pick_idx,
    input logic                                                track_alloc_valid,
    input lnd_port_pkg::track_idx_t                            track_alloc_idx,
    input logic                     [lnd_pkg::WriteBursts-1:0] track_valid,
    input logic                                                track_release_valid,
    input lnd_port_pkg::track_idx_t                            track_release_idx,
    input logic                     [lnd_pkg::WriteBursts-1:0] track_head,
    input logic                     [lnd_pkg::WriteBursts-1:0] track_done,
    input logic                     [lnd_pkg::WriteBursts-1:0] track_busy,
    input logic                                                track_pick_valid,
    input lnd_port_pkg::track_idx_t                            track_pick_idx,
    input logic                                                link_read_first_q,
    input logic                                                link_free,
    input logic                                                read_candidate,
    input logic                                                write_candidate,
    input logic                                                write_second_q,
    input logic                                                pick_read
);

  import lnd_pkg::*;
  import lnd_port_pkg::*;

  logic link_taken;
  logic chk_last_write_q;
  logic r_handshake;
  logic ar_handshake;
  way_mask_t read_mask_q;
  way_mask_t [WriteBursts-1:0] write_mask_q;
  logic [WriteBursts-1:0] write_mask_known_q;
  int unsigned read_len_q[256][$];
  int unsigned read_beats_q[256];
  logic r_last_expected;
  logic r_beat_expected;

  assign link_taken   = port_xbar_req_valid && xbar_port_req_ready[port_xbar_req_slice];
  assign r_handshake  = s_axi_rvalid && s_axi_rready;
  assign ar_handshake = s_axi_arvalid && s_axi_arready;

  // Address, data and response channels hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid &&
      $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser}
  ))
  else $error("port: AR changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid &&
      $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awuser}
  ))
  else $error("port: AW changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid &&
      $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ))
  else $error("port: W changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("port: R changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("port: B changed before its handshake");

  // Never EXOKAY or DECERR
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> (s_axi_rresp == RespOkay) || (s_axi_rresp == RespSlvErr))
  else $error("port: RRESP neither OKAY nor SLVERR");
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> (s_axi_bresp == RespOkay) || (s_axi_bresp == RespSlvErr))
  else $error("port: BRESP neither OKAY nor SLVERR");

  // Reset seen at a clock edge. From a random start state the reset net can begin
  // low, and then the flops reset only at the first edge, not at time zero.
  logic reset_edge_seen_q = 1'b0;
  always @(posedge clk) reset_edge_seen_q <= !rst_n;

  // Nothing accepted while disabled or in reset, nothing offered in reset
  assert property (@(posedge clk)
      ((rst_n && !ctrl_port_enable) || (!rst_n && reset_edge_seen_q)) |->
      !s_axi_arready && !s_axi_awready && !s_axi_wready)
  else $error("port: ready while disabled or in reset");
  assert property (@(posedge clk)
      (!rst_n && reset_edge_seen_q) |-> !s_axi_rvalid && !s_axi_bvalid && !port_xbar_req_valid)
  else $error("port: valid while in reset");

  // Request link holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      port_xbar_req_valid && !link_taken |=> port_xbar_req_valid &&
      $stable(
      {port_xbar_req_slice, port_xbar_req_flit}
  ))
  else $error("port: request flit changed before it was taken");

  // Flit routed to the slice of its line
  assert property (@(posedge clk) disable iff (!rst_n)
      port_xbar_req_valid |-> port_xbar_req_slice == slice_of(
      port_xbar_req_flit.hdr.line_addr
  ))
  else $error("port: request flit sent to the wrong slice");

  // Read flits carry their lowest half and no data
  assert property (@(posedge clk) disable iff (!rst_n)
      port_xbar_req_valid && !port_xbar_req_flit.hdr.write |->
      port_xbar_req_flit.last && (port_xbar_req_flit.hdr.halves != '0) &&
      (port_xbar_req_flit.beat == !port_xbar_req_flit.hdr.halves[0]) &&
      (port_xbar_req_flit.strb == '0))
  else $error("port: malformed read flit");

  // Write flits: one per half carried, beat 0 first, the second follows at once
  assert property (@(posedge clk) disable iff (!rst_n)
      port_xbar_req_valid && port_xbar_req_flit.hdr.write |->
      port_xbar_req_flit.hdr.halves[port_xbar_req_flit.beat] &&
      (port_xbar_req_flit.last == (port_xbar_req_flit.beat || !port_xbar_req_flit.hdr.halves[1])))
  else $error("port: malformed write flit");
  assert property (@(posedge clk) disable iff (!rst_n)
      link_taken && port_xbar_req_flit.hdr.write && !port_xbar_req_flit.last |=>
      port_xbar_req_valid && port_xbar_req_flit.hdr.write && port_xbar_req_flit.beat &&
      $stable(
      port_xbar_req_flit.hdr
  ))
  else $error("port: flits of one write line not consecutive");

  // Reads and writes take turns when both wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_write_q <= 1'b0;
    end else if (link_free && (read_candidate || write_candidate || write_second_q)) begin
      chk_last_write_q <= !pick_read;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      link_free && read_candidate && write_candidate && !write_second_q |->
      pick_read == chk_last_write_q)
  else $error("port: reads and writes did not alternate");

  // ROB allocation and release
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc_valid |-> !rob_valid[rob_alloc_idx])
  else $error("port: ROB entry allocated twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_release_valid |-> rob_valid[rob_release_idx])
  else $error("port: ROB entry released while free");
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_port_rsp_valid |-> rob_valid[xbar_port_rsp_beat.rob_idx])
  else $error("port: response for a free ROB entry");
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> 3'(rob_out_count) + 3'($past(
      r_handshake
  )) >= 3'($past(
      rob_out_count
  )))
  else $error("port: R output buffer overflow");
  assert property (@(posedge clk) disable iff (!rst_n) r_handshake |-> rob_out_count != 2'd0)
  else $error("port: R output buffer underflow");

  // The line held for the next start stays the oldest of its ID with its first half in
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_pick_valid |->
      rob_valid[rob_pick_idx] && rob_head[rob_pick_idx] && rob_first_in[rob_pick_idx])
  else $error("port: ROB entry held for its start is not ready to start");

  // Write trackers
  assert property (@(posedge clk) disable iff (!rst_n)
      track_alloc_valid |-> !track_valid[track_alloc_idx])
  else $error("port: write tracker allocated twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      track_release_valid |-> track_valid[track_release_idx])
  else $error("port: write tracker released while free");
  assert property (@(posedge clk) disable iff (!rst_n)
      track_pick_valid |-> track_valid[track_pick_idx] && track_head[track_pick_idx] &&
      track_done[track_pick_idx] && !track_busy[track_pick_idx])
  else $error("port: burst held for its B is not ready for it");
  assert property (@(posedge clk) disable iff (!rst_n)
      track_release_valid |-> track_pick_valid && track_release_idx == track_pick_idx)
  else $error("port: B released for a burst that was not held for it");
  for (genvar s = 0; s < NumSlices; s++) begin : g_wack
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_port_wack_valid[s] |-> track_valid[track_idx_t'(xbar_port_wack[s].tag)])
    else $error("port: write ack for a free tracker");
  end

  // One mask for every line request of a transaction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_mask_q <= '0;
      write_mask_q <= '0;
      write_mask_known_q <= '0;
    end else begin
      if (link_taken && !port_xbar_req_flit.hdr.write && link_read_first_q) begin
        read_mask_q <= port_xbar_req_flit.hdr.mask;
      end
      if (track_alloc_valid) begin
        write_mask_known_q[track_alloc_idx] <= 1'b0;
      end
      if (link_taken && port_xbar_req_flit.hdr.write) begin
        write_mask_known_q[track_idx_t'(port_xbar_req_flit.hdr.tag)] <= 1'b1;
        write_mask_q[track_idx_t'(port_xbar_req_flit.hdr.tag)] <= port_xbar_req_flit.hdr.mask;
      end
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      link_taken && !port_xbar_req_flit.hdr.write && !link_read_first_q |->
      port_xbar_req_flit.hdr.mask == read_mask_q)
  else $error("port: read line requests of one burst with different masks");
  assert property (@(posedge clk) disable iff (!rst_n)
      link_taken && port_xbar_req_flit.hdr.write &&
      write_mask_known_q[track_idx_t'(port_xbar_req_flit.hdr.tag)] |->
      port_xbar_req_flit.hdr.mask == write_mask_q[track_idx_t'(port_xbar_req_flit.hdr.tag)])
  else $error("port: write line requests of one burst with different masks");

  // Mask snapshots taken at the address handshakes, in handshake order
  way_mask_t read_snap_q[$];
  way_mask_t write_snap_q[$];
  way_mask_t [WriteBursts-1:0] write_snap_of_q;
  way_mask_t aw_snap;
  way_mask_t write_snap_front;
  logic read_snap_any;
  way_mask_t read_snap_front;
  logic aw_handshake;
  lnd_pkg::axuser_t aw_user;
  lnd_pkg::axuser_t ar_user;

  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign aw_user = lnd_pkg::axuser_t'(s_axi_awuser);
  assign ar_user = lnd_pkg::axuser_t'(s_axi_aruser);
  assign aw_snap = ctrl_port_masks[aw_user.part];

  always_comb begin
    read_snap_any = read_snap_q.size() != 0;
    read_snap_front = read_snap_any ? read_snap_q[0] : '0;
    write_snap_front = (write_snap_q.size() != 0) ? write_snap_q[0] : aw_snap;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_snap_q.delete();
      write_snap_q.delete();
    end else begin
      if (link_taken && !port_xbar_req_flit.hdr.write && link_read_first_q && read_snap_any) begin
        void'(read_snap_q.pop_front());
      end
      if (ar_handshake) begin
        read_snap_q.push_back(ctrl_port_masks[ar_user.part]);
      end
      if (track_alloc_valid) begin
        write_snap_of_q[track_alloc_idx] <= write_snap_front;
      end
      if (track_alloc_valid && write_snap_q.size() != 0) begin
        void'(write_snap_q.pop_front());
      end
      if (aw_handshake && !(track_alloc_valid && write_snap_q.size() == 0)) begin
        write_snap_q.push_back(aw_snap);
      end
    end
  end

  // Every line request carries the active mask of its partition at its burst's handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      link_taken && !port_xbar_req_flit.hdr.write && link_read_first_q |->
      read_snap_any && port_xbar_req_flit.hdr.mask == read_snap_front)
  else $error("port: read mask differs from the snapshot at its AR handshake");
  assert property (@(posedge clk) disable iff (!rst_n)
      link_taken && port_xbar_req_flit.hdr.write |->
      port_xbar_req_flit.hdr.mask == write_snap_of_q[track_idx_t'(port_xbar_req_flit.hdr.tag)])
  else $error("port: write mask differs from the snapshot at its AW handshake");

  // Reference of the ROB: lines of each ID in allocation order, with the data that arrived
  // for each, so that every line leaves once, whole and in same-ID order
  int rob_serial_q;
  int rob_serial_of[RobEntries];
  int rob_lines_q[256][$];
  rob_seg_t rob_seg_of[int];
  logic [BeatsPerLine-1:0][DataWidth-1:0] rob_data_of[int];
  logic [BeatsPerLine-1:0] rob_error_of[int];
  logic [BeatsPerLine-1:0][DataWidth-1:0] rob_front_beats;
  logic [BeatsPerLine-1:0] rob_front_errors;
  logic [BeatsPerLine-1:0][DataWidth-1:0] rob_arrived_beats;
  logic [BeatsPerLine-1:0] rob_arrived_errors;
  logic rob_line_expected;
  int rob_front;
  logic rob_front_half;
  logic [DataWidth-1:0] rob_front_data;
  logic rob_front_error;
  rob_seg_t rob_seg;
  rob_seg_t rob_front_seg;
  int rob_line;

  // Copy the front segment out of the associative array before selecting its bits. A member
  // select of an associative array element stops Verilator 5.052 with an internal error.
  always_comb begin
    rob_line_expected = rob_lines_q[s_axi_rid].size() != 0;
    rob_front = rob_line_expected ? rob_lines_q[s_axi_rid][0] : -1;
    rob_front_half = 1'b0;
    rob_front_data = '0;
    rob_front_error = 1'b0;
    rob_front_seg = '0;
    rob_front_beats = '0;
    rob_front_errors = '0;
    if (rob_line_expected && rob_seg_of.exists(rob_front)) begin
      rob_front_seg = rob_seg_of[rob_front];
      rob_front_half = rob_front_seg.offset[LineOffsetBits-1];
      rob_front_beats = rob_data_of[rob_front];
      rob_front_errors = rob_error_of[rob_front];
      rob_front_data = rob_front_beats[rob_front_half];
      rob_front_error = rob_front_errors[rob_front_half];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) begin
        rob_lines_q[i].delete();
      end
      rob_seg_of.delete();
      rob_data_of.delete();
      rob_error_of.delete();
      rob_serial_q = 0;
    end else begin
      if (r_handshake && rob_line_expected) begin
        rob_seg = rob_seg_of[rob_front];
        if (rob_seg.beats == SegOneBeat) begin
          void'(rob_lines_q[s_axi_rid].pop_front());
          rob_seg_of.delete(rob_front);
          rob_data_of.delete(rob_front);
          rob_error_of.delete(rob_front);
        end else begin
          rob_seg.offset = offset_step(rob_seg.offset, rob_seg.size, rob_seg.offset_wrap);
          rob_seg.beats = rob_seg.beats - 1'b1;
          rob_seg_of[rob_front] = rob_seg;
        end
      end
      if (xbar_port_rsp_valid) begin
        rob_line = rob_serial_of[xbar_port_rsp_beat.rob_idx];
        rob_arrived_beats = rob_data_of.exists(rob_line) ? rob_data_of[rob_line] : 'x;
        rob_arrived_errors = rob_error_of.exists(rob_line) ? rob_error_of[rob_line] : 'x;
        rob_arrived_beats[xbar_port_rsp_beat.beat] = xbar_port_rsp_beat.data;
        rob_arrived_errors[xbar_port_rsp_beat.beat] = xbar_port_rsp_beat.slverr;
        rob_data_of[rob_line] = rob_arrived_beats;
        rob_error_of[rob_line] = rob_arrived_errors;
      end
      if (rob_alloc_valid) begin
        rob_serial_of[rob_alloc_idx] = rob_serial_q;
        rob_lines_q[read_seg.id].push_back(rob_serial_q);
        rob_seg_of[rob_serial_q] = read_seg.rob;
        rob_serial_q = rob_serial_q + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      r_handshake |-> rob_line_expected && s_axi_rdata === rob_front_data &&
      s_axi_rresp == (rob_front_error ? RespSlvErr : RespOkay))
  else $error("port: R beat is not the next beat of the oldest line of its ID");

  // RLAST on exactly the last beat of each burst, per ID in AR order
  always_comb begin
    r_beat_expected = (read_len_q[s_axi_rid].size() != 0);
    r_last_expected = r_beat_expected && (read_beats_q[s_axi_rid] + 1 == read_len_q[s_axi_rid][0]);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      r_handshake |-> r_beat_expected && (s_axi_rlast == r_last_expected))
  else $error("port: R beat count and RLAST disagree with the burst length");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) begin
        read_len_q[i].delete();
        read_beats_q[i] <= 0;
      end
    end else begin
      if (r_handshake && r_beat_expected) begin
        if (r_last_expected) begin
          void'(read_len_q[s_axi_rid].pop_front());
          read_beats_q[s_axi_rid] <= 0;
        end else begin
          read_beats_q[s_axi_rid] <= read_beats_q[s_axi_rid] + 1;
        end
      end
      if (ar_handshake) begin
        read_len_q[s_axi_arid].push_back(int'(s_axi_arlen) + 1);
      end
    end
  end

endmodule
// verilator lint_on SYNCASYNCNET
