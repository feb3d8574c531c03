// Port read burst splitter

module lnd_port_rsplit (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    input  lnd_pkg::part_masks_t           masks,
    // AXI4 read address
    input  logic                           s_axi_arvalid,
    output logic                           s_axi_arready,
    input  logic                    [ 7:0] s_axi_arid,
    input  logic                    [39:0] s_axi_araddr,
    input  logic                    [ 7:0] s_axi_arlen,
    input  logic                    [ 2:0] s_axi_arsize,
    input  logic                    [ 1:0] s_axi_arburst,
    input  logic                    [ 4:0] s_axi_aruser,
    // line segments toward the request link
    output logic                           split_port_seg_valid,
    output lnd_port_pkg::read_seg_t        split_port_seg,
    input  logic                           port_split_seg_take
);

  import lnd_pkg::*;
  import lnd_port_pkg::*;

  addr_phase_t ar_phase;
  logic skid_out_valid;
  addr_phase_t skid_out;
  logic skid_take;

  logic burst_valid_q;
  logic burst_first_q;
  burst_walk_t walk_q;
  logic [SegBeatWidth-1:0] room_q;
  logic [IdWidth-1:0] id_q;
  axuser_t user_q;
  way_mask_t mask_q;

  line_offset_t aligned;
  logic seg_fits;
  logic [SegBeatWidth-1:0] seg_beats;
  logic [6:0] seg_bytes;
  line_offset_t range_low;
  line_offset_t range_high;
  logic seg_last;
  logic burst_done;

  // Capture the address phase with its mask snapshot
  always_comb begin
    ar_phase.id = s_axi_arid;
    ar_phase.addr = s_axi_araddr;
    ar_phase.len = s_axi_arlen;
    ar_phase.size = s_axi_arsize;
    ar_phase.burst = s_axi_arburst;
    ar_phase.user = axuser_t'(s_axi_aruser);
    ar_phase.mask = masks[ar_phase.user.part];
  end

  lnd_port_skid #(
      .Width($bits(addr_phase_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (s_axi_arvalid),
      .in_ready (s_axi_arready),
      .in_data  (ar_phase),
      .out_valid(skid_out_valid),
      .out_data (skid_out),
      .out_take (skid_take)
  );

  // Count the beats inside the current line. The room left in the line is kept in a register,
  // worked out when the walk reaches the line, so that only a compare stands before the take.
  assign aligned  = walk_q.offset & ~size_bits(walk_q.size);
  assign seg_fits = walk_q.small_wrap || (walk_q.beats_left <= BurstBeatWidth'(room_q));

  always_comb begin
    if (walk_q.fixed) begin
      seg_beats = SegOneBeat;
    end else if (seg_fits) begin
      seg_beats = SegBeatWidth'(walk_q.beats_left);
    end else begin
      seg_beats = room_q;
    end
  end

  // Find the halves the beats touch
  assign seg_bytes = seg_beats << walk_q.size;
  always_comb begin
    if (walk_q.small_wrap) begin
      range_low  = aligned & ~walk_q.offset_wrap;
      range_high = range_low | walk_q.offset_wrap;
    end else begin
      range_low  = aligned;
      range_high = line_offset_t'(7'(aligned) + seg_bytes - 7'd1);
    end
  end

  assign seg_last   = walk_q.fixed ? (walk_q.beats_left == BurstOneBeat) : seg_fits;
  assign burst_done = port_split_seg_take && seg_last;

  // Present the segment to the link and the ROB
  always_comb begin
    split_port_seg.line_addr = walk_q.line_addr;
    split_port_seg.halves = {range_high[LineOffsetBits-1], !range_low[LineOffsetBits-1]};
    split_port_seg.mask = mask_q;
    split_port_seg.user = user_q;
    split_port_seg.first = burst_first_q;
    split_port_seg.id = id_q;
    split_port_seg.rob.offset = walk_q.offset;
    split_port_seg.rob.size = walk_q.size;
    split_port_seg.rob.offset_wrap = walk_q.offset_wrap;
    split_port_seg.rob.beats = seg_beats;
    split_port_seg.rob.burst_last = seg_last;
  end
  assign split_port_seg_valid = burst_valid_q;

  // Take the next burst from the skid buffer
  assign skid_take = skid_out_valid && (!burst_valid_q || burst_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
      burst_first_q <= 1'b0;
      walk_q <= '0;
      room_q <= '0;
      id_q <= '0;
      user_q <= '0;
      mask_q <= '0;
    end else if (skid_take) begin
      burst_valid_q <= 1'b1;
      burst_first_q <= 1'b1;
      walk_q <= walk_start(skid_out);
      room_q <= line_room(skid_out.addr[LineOffsetBits-1:0], skid_out.size);
      id_q <= skid_out.id;
      user_q <= skid_out.user;
      mask_q <= skid_out.mask;
    end else if (burst_done) begin
      burst_valid_q <= 1'b0;
    end else if (port_split_seg_take) begin
      burst_first_q <= 1'b0;
      walk_q.line_addr <= line_step(walk_q);
      walk_q.offset <= walk_q.fixed ? walk_q.offset : '0;
      walk_q.beats_left <= walk_q.beats_left - BurstBeatWidth'(seg_beats);
      room_q <= line_room('0, walk_q.size);
    end
  end

endmodule
