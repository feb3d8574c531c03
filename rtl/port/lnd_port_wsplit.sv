// Port write burst splitter and data gather

module lnd_port_wsplit #(
    parameter int QueueDepth = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             enable,
    input  lnd_pkg::part_masks_t             masks,
    // AXI4 write address and data
    input  logic                             s_axi_awvalid,
    output logic                             s_axi_awready,
    input  logic                     [  7:0] s_axi_awid,
    input  logic                     [ 39:0] s_axi_awaddr,
    input  logic                     [  7:0] s_axi_awlen,
    input  logic                     [  2:0] s_axi_awsize,
    input  logic                     [  1:0] s_axi_awburst,
    input  logic                     [  4:0] s_axi_awuser,
    input  logic                             s_axi_wvalid,
    output logic                             s_axi_wready,
    input  logic                     [255:0] s_axi_wdata,
    input  logic                     [ 31:0] s_axi_wstrb,
    // burst trackers
    output logic                             split_track_alloc_valid,
    output logic                     [  7:0] split_track_alloc_id,
    input  logic                             track_split_alloc_ready,
    input  lnd_port_pkg::track_idx_t         track_split_alloc_idx,
    output logic                             split_track_line_valid,
    output logic                             split_track_done_valid,
    output lnd_port_pkg::track_idx_t         split_track_idx,
    // complete write lines toward the request link
    output logic                             split_port_line_valid,
    output lnd_pkg::line_req_t               split_port_line,
    input  logic                             port_split_line_pop
);

  import lnd_pkg::*;
  import lnd_port_pkg::*;

  localparam int CountWidth = $clog2(QueueDepth + 1);
  localparam int GranuleBytes = LineBytes / GranulesPerLine;

  addr_phase_t aw_phase;
  logic skid_out_valid;
  addr_phase_t skid_out;
  logic skid_take;

  logic burst_valid_q;
  burst_walk_t walk_q;
  axuser_t user_q;
  way_mask_t mask_q;
  track_idx_t track_q;

  line_data_t gather_data_q;
  line_strb_t gather_strb_q;

  logic w_handshake;
  line_offset_t aligned;
  logic [4:0] lane_low;
  logic [4:0] lane_high;
  logic [StrbWidth-1:0] lane_mask;
  logic [StrbWidth-1:0] beat_strb;
  logic beat_half;
  logic seg_end;
  logic burst_end;
  line_strb_t beat_line_strb;
  line_data_t beat_line_bits;
  line_data_t merged_data;
  line_strb_t merged_strb;
  logic [GranulesPerLine-1:0] granule_partial;
  line_req_t line_out;
  logic queue_push;
  logic queue_empty;
  logic queue_full;
  // verilator lint_off UNUSEDSIGNAL
  // The queue count is not needed, its full flag gives the same.
  logic [CountWidth-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  // Capture the address phase with its mask snapshot
  always_comb begin
    aw_phase.id = s_axi_awid;
    aw_phase.addr = s_axi_awaddr;
    aw_phase.len = s_axi_awlen;
    aw_phase.size = s_axi_awsize;
    aw_phase.burst = s_axi_awburst;
    aw_phase.user = axuser_t'(s_axi_awuser);
    aw_phase.mask = masks[aw_phase.user.part];
  end

  lnd_port_skid #(
      .Width($bits(addr_phase_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (s_axi_awvalid),
      .in_ready (s_axi_awready),
      .in_data  (aw_phase),
      .out_valid(skid_out_valid),
      .out_data (skid_out),
      .out_take (skid_take)
  );

  // Accept W beats of the current burst while a line can be queued
  assign s_axi_wready = enable && burst_valid_q && !queue_full;
  assign w_handshake = s_axi_wvalid && s_axi_wready;

  // Mask the strobes to the beat's byte lanes
  assign aligned = walk_q.offset & ~size_bits(walk_q.size);
  assign lane_low = walk_q.offset[4:0];
  assign lane_high = aligned[4:0] + 5'(size_bits(walk_q.size));
  always_comb begin
    for (int i = 0; i < StrbWidth; i++) begin
      lane_mask[i] = (5'(unsigned'(i)) >= lane_low) && (5'(unsigned'(i)) <= lane_high);
    end
  end
  assign beat_strb = s_axi_wstrb & lane_mask;
  assign beat_half = walk_q.offset[LineOffsetBits-1];

  // The line ends at the last beat, at every FIXED beat, or where the next beat leaves the line
  assign burst_end = (walk_q.beats_left == BurstOneBeat);
  assign seg_end = burst_end || walk_q.fixed ||
      (!walk_q.small_wrap && ((7'(aligned) + (7'd1 << walk_q.size)) >= LineByteCount));

  // Merge the beat into the line
  assign beat_line_strb = beat_half ? {beat_strb, {StrbWidth{1'b0}}} : {{StrbWidth{1'b0}}, beat_strb};
  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      beat_line_bits[i*8+:8] = {8{beat_line_strb[i]}};
    end
  end
  assign merged_data = (gather_data_q & ~beat_line_bits) | ({2{s_axi_wdata}} & beat_line_bits);
  assign merged_strb = gather_strb_q | beat_line_strb;

  // Flag granules written in part, which need a read-modify-write
  always_comb begin
    for (int g = 0; g < GranulesPerLine; g++) begin
      granule_partial[g] = (|merged_strb[g*GranuleBytes+:GranuleBytes]) &&
          !(&merged_strb[g*GranuleBytes+:GranuleBytes]);
    end
  end

  // Form the line request
  always_comb begin
    line_out.hdr.write = 1'b1;
    line_out.hdr.line_addr = walk_q.line_addr;
    line_out.hdr.tag = req_tag_t'(track_q);
    for (int h = 0; h < BeatsPerLine; h++) begin
      line_out.hdr.halves[h] = |merged_strb[h*StrbWidth+:StrbWidth];
    end
    line_out.hdr.mask = mask_q;
    line_out.hdr.part = user_q.part;
    line_out.hdr.stash = user_q.stash;
    line_out.hdr.consume_once = user_q.consume_once;
    line_out.hdr.partial = |granule_partial;
    line_out.data = merged_data;
    line_out.strb = merged_strb;
  end

  // Queue the line unless it has no strobe
  assign queue_push = w_handshake && seg_end && (|merged_strb);

  lnd_fifo #(
      .Width($bits(line_req_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(line_out),
      .pop      (port_split_line_pop),
      .head_data(split_port_line),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );
  assign split_port_line_valid = !queue_empty;

  // Report burst events to the trackers
  assign split_track_alloc_valid = skid_take;
  assign split_track_alloc_id = skid_out.id;
  assign split_track_line_valid = queue_push;
  assign split_track_done_valid = w_handshake && burst_end;
  assign split_track_idx = track_q;

  // Take the next burst once a tracker is free
  assign skid_take = skid_out_valid && track_split_alloc_ready &&
      (!burst_valid_q || (w_handshake && burst_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
      walk_q <= '0;
      user_q <= '0;
      mask_q <= '0;
      track_q <= '0;
    end else if (skid_take) begin
      burst_valid_q <= 1'b1;
      walk_q <= walk_start(skid_out);
      user_q <= skid_out.user;
      mask_q <= skid_out.mask;
      track_q <= track_split_alloc_idx;
    end else if (w_handshake && burst_end) begin
      burst_valid_q <= 1'b0;
    end else if (w_handshake) begin
      walk_q.beats_left <= walk_q.beats_left - 1'b1;
      walk_q.offset <= walk_q.fixed ? walk_q.offset : offset_step(
          walk_q.offset, walk_q.size, walk_q.offset_wrap
      );
      if (seg_end) begin
        walk_q.line_addr <= line_step(walk_q);
      end
    end
  end

  // Update the gather buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_strb_q <= '0;
    end else if (w_handshake) begin
      gather_strb_q <= seg_end ? '0 : merged_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (w_handshake && !seg_end) begin
      gather_data_q <= merged_data;
    end
  end

endmodule
