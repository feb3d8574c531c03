// Port write burst trackers

module lnd_port_wtrack (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // burst events from the write splitter
    input  logic                                                split_track_alloc_valid,
    input  logic                     [    lnd_pkg::IdWidth-1:0] split_track_alloc_id,
    output logic                                                track_split_alloc_ready,
    output lnd_port_pkg::track_idx_t                            track_split_alloc_idx,
    input  logic                                                split_track_line_valid,
    input  logic                                                split_track_done_valid,
    input  lnd_port_pkg::track_idx_t                            split_track_idx,
    // line acks from the slices
    input  logic                     [  lnd_pkg::NumSlices-1:0] xbar_port_wack_valid,
    input  lnd_pkg::wack_t           [  lnd_pkg::NumSlices-1:0] xbar_port_wack,
    // AXI4 write response
    output logic                                                s_axi_bvalid,
    input  logic                                                s_axi_bready,
    output logic                     [                     7:0] s_axi_bid,
    output logic                     [                     1:0] s_axi_bresp,
    // tracker state for the checker
    output logic                     [lnd_pkg::WriteBursts-1:0] track_valid,
    output logic                                                track_release_valid,
    output lnd_port_pkg::track_idx_t                            track_release_idx,
    output logic                     [lnd_pkg::WriteBursts-1:0] track_head,
    output logic                     [lnd_pkg::WriteBursts-1:0] track_done,
    output logic                     [lnd_pkg::WriteBursts-1:0] track_busy,
    output logic                                                track_pick_valid,
    output lnd_port_pkg::track_idx_t                            track_pick_idx
);

  import lnd_pkg::*;
  import lnd_port_pkg::*;

  localparam int LineCountWidth = 7;
  localparam int AckCountWidth = $clog2(NumSlices + 1);

  logic [WriteBursts-1:0] entry_head;
  logic [WriteBursts-1:0][IdWidth-1:0] entry_id;
  logic [WriteBursts-1:0][LineCountWidth-1:0] lines_q;
  logic [WriteBursts-1:0] done_q;
  logic [WriteBursts-1:0] error_q;
  logic [NumSlices-1:0] ack_valid_q;
  wack_t [NumSlices-1:0] ack_q;
  logic [WriteBursts-1:0][AckCountWidth-1:0] ack_count;
  logic [WriteBursts-1:0] ack_error;
  logic [WriteBursts-1:0] lines_busy;
  logic [WriteBursts-1:0] respond_ready;
  logic [WriteBursts-1:0] respond_grant;
  logic b_load;
  track_idx_t respond_idx;
  logic pick_valid_q;
  logic [WriteBursts-1:0] pick_hot_q;
  track_idx_t pick_idx_q;
  logic pick_load;

  lnd_port_order #(
      .Entries(WriteBursts)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (split_track_alloc_valid),
      .alloc_id     (split_track_alloc_id),
      .alloc_ready  (track_split_alloc_ready),
      .alloc_idx    (track_split_alloc_idx),
      .release_valid(track_release_valid),
      .release_idx  (track_release_idx),
      .entry_valid  (track_valid),
      .entry_head   (entry_head),
      .entry_id     (entry_id)
  );

  // Register the acks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= '0;
      ack_q <= '0;
    end else begin
      ack_valid_q <= xbar_port_wack_valid;
      ack_q <= xbar_port_wack;
    end
  end

  // Count the acks of each tracker
  always_comb begin
    for (int t = 0; t < WriteBursts; t++) begin
      ack_count[t] = '0;
      ack_error[t] = 1'b0;
      for (int s = 0; s < NumSlices; s++) begin
        if (ack_valid_q[s] && (ack_q[s].tag == req_tag_t'(t))) begin
          ack_count[t] = ack_count[t] + 1'b1;
          ack_error[t] = ack_error[t] || ack_q[s].slverr;
        end
      end
    end
  end

  // Track outstanding lines, burst end and error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_q <= '0;
      done_q  <= '0;
      error_q <= '0;
    end else begin
      for (int t = 0; t < WriteBursts; t++) begin
        if (split_track_alloc_valid && (track_split_alloc_idx == track_idx_t'(t))) begin
          lines_q[t] <= '0;
          done_q[t]  <= 1'b0;
          error_q[t] <= 1'b0;
        end else begin
          if ((split_track_line_valid && (split_track_idx == track_idx_t'(t))) ||
              (ack_count[t] != '0)) begin
            lines_q[t] <= lines_q[t] - LineCountWidth'(ack_count[t]) +
                LineCountWidth'(split_track_line_valid && (split_track_idx == track_idx_t'(t)));
          end
          if (split_track_done_valid && (split_track_idx == track_idx_t'(t))) begin
            done_q[t] <= 1'b1;
          end
          if (ack_error[t]) begin
            error_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // Find the bursts ready for B. A ready burst stays ready until its B, because it has no line
  // left to ack, so the one picked is held out of the choice until it leaves.
  always_comb begin
    for (int t = 0; t < WriteBursts; t++) begin
      lines_busy[t] = (lines_q[t] != '0);
    end
  end
  assign respond_ready = track_valid & entry_head & done_q & ~lines_busy & ~pick_hot_q;

  lnd_arb_rr #(
      .NumReq(WriteBursts)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (respond_ready),
      .advance(pick_load),
      .gnt    (respond_grant)
  );

  always_comb begin
    respond_idx = '0;
    for (int t = 0; t < WriteBursts; t++) begin
      if (respond_grant[t]) begin
        respond_idx = track_idx_t'(t);
      end
    end
  end

  // Pick the next burst for B a cycle ahead and hold it until its B is loaded, which keeps the
  // 32-way choice off the release of the order lists
  assign pick_load = !pick_valid_q || b_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_hot_q   <= '0;
      pick_idx_q   <= '0;
    end else if (pick_load) begin
      pick_valid_q <= |respond_ready;
      pick_hot_q   <= respond_grant;
      pick_idx_q   <= respond_idx;
    end
  end

  // Show the tracker state to the checker
  assign track_head = entry_head;
  assign track_done = done_q;
  assign track_busy = lines_busy;
  assign track_pick_valid = pick_valid_q;
  assign track_pick_idx = pick_idx_q;

  // Load the B register
  assign b_load = pick_valid_q && (!s_axi_bvalid || s_axi_bready);
  assign track_release_valid = b_load;
  assign track_release_idx = pick_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= RespOkay;
    end else if (b_load) begin
      s_axi_bvalid <= 1'b1;
      s_axi_bid <= entry_id[pick_idx_q];
      s_axi_bresp <= error_q[pick_idx_q] ? RespSlvErr : RespOkay;
    end else if (s_axi_bready) begin
      s_axi_bvalid <= 1'b0;
    end
  end

endmodule
