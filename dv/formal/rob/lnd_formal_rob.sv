// Port reorder buffer proof harness

module lnd_formal_rob
  import lnd_pkg::*;
  import lnd_port_pkg::*;
#(
    parameter int Entries = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    // line allocation
    input logic                       alloc_request,
    input logic                       alloc_id,
    input logic                       alloc_upper_half,
    input logic                       alloc_both_halves,
    input logic                       alloc_burst_last,
    // response beats from the slices
    input logic                       rsp_request,
    input logic [$clog2(Entries)-1:0] rsp_idx,
    input logic                       rsp_half,
    input logic                       rsp_error,
    input logic                       s_axi_rready,
    // the line that is followed
    input logic [                6:0] tracked_seq
);

  localparam int IdxWidth = $clog2(Entries);
  localparam int SeqWidth = 7;
  localparam int OwedWidth = 6;

  typedef logic [IdxWidth-1:0] entry_idx_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [OwedWidth-1:0] owed_t;

  logic alloc_valid;
  logic alloc_ready;
  entry_idx_t alloc_idx;
  rob_seg_t alloc_seg;
  logic rsp_valid;
  rsp_beat_t rsp_beat;
  logic s_axi_rvalid;
  logic [7:0] s_axi_rid;
  logic [255:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic [Entries-1:0] rob_valid;
  logic rob_release_valid;
  entry_idx_t rob_release_idx;
  logic [1:0] rob_out_count;
  logic [Entries-1:0] rob_head;
  logic [Entries-1:0] rob_first_in;
  logic rob_pick_valid;
  entry_idx_t rob_pick_idx;

  // Start in reset for one cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  // Lines of 32-byte beats: one half, or both halves from the lower one
  assign alloc_valid = alloc_request && alloc_ready;
  always_comb begin
    alloc_seg = '0;
    alloc_seg.offset = {!alloc_both_halves && alloc_upper_half, 5'd0};
    alloc_seg.size = 3'd5;
    alloc_seg.offset_wrap = '1;
    alloc_seg.beats = alloc_both_halves ? 7'd2 : 7'd1;
    alloc_seg.burst_last = alloc_burst_last;
  end

  // Number the lines, and keep each entry's line number and the halves still to come
  seq_t alloc_seq_q;
  seq_t [Entries-1:0] entry_seq_q;
  logic [Entries-1:0][BeatsPerLine-1:0] entry_need_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq_q  <= '0;
      entry_need_q <= '0;
    end else begin
      if (alloc_valid) begin
        alloc_seq_q <= alloc_seq_q + 1'b1;
        entry_seq_q[alloc_idx] <= alloc_seq_q;
        entry_need_q[alloc_idx] <= alloc_both_halves ? 2'b11 : (alloc_upper_half ? 2'b10 : 2'b01);
      end
      if (rsp_valid) begin
        entry_need_q[rsp_idx][rsp_half] <= 1'b0;
      end
    end
  end

  // Each needed half arrives once, carrying its line number and half in the data
  assign rsp_valid = rsp_request && entry_need_q[rsp_idx][rsp_half];
  always_comb begin
    rsp_beat = '0;
    rsp_beat.rob_idx = req_tag_t'(rsp_idx);
    rsp_beat.beat = rsp_half;
    rsp_beat.slverr = rsp_error;
    rsp_beat.data[SeqWidth:0] = {entry_seq_q[rsp_idx], rsp_half};
  end

  lnd_port_rob #(
      .Entries(Entries)
  ) u_rob (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_rob_alloc_valid(alloc_valid),
      .port_rob_alloc_id   (8'(alloc_id)),
      .port_rob_alloc_seg  (alloc_seg),
      .rob_port_alloc_ready(alloc_ready),
      .rob_port_alloc_idx  (alloc_idx),
      .xbar_port_rsp_valid (rsp_valid),
      .xbar_port_rsp_beat  (rsp_beat),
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

  // Beats of each ID allocated and not yet sent on R
  logic r_handshake;
  seq_t beat_seq;
  logic beat_half;
  logic beat_id;
  owed_t [1:0] owed_q;

  assign r_handshake = s_axi_rvalid && s_axi_rready;
  assign beat_seq = s_axi_rdata[SeqWidth:1];
  assign beat_half = s_axi_rdata[0];
  assign beat_id = s_axi_rid[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        owed_q[id] <= owed_q[id] + ((alloc_valid && alloc_id == id[0]) ? owed_t'(alloc_seg.beats) : '0)
            - owed_t'(r_handshake && beat_id == id[0]);
      end
    end
  end

  // Follow one line: its ID, beats, error bits and the beats of its ID owed before it
  logic tracked_alloc;
  logic tracked_live_q;
  logic tracked_id_q;
  logic tracked_both_q;
  logic tracked_upper_q;
  logic tracked_last_q;
  logic [BeatsPerLine-1:0] tracked_error_q;
  logic [1:0] tracked_sent_q;
  owed_t ahead_q;
  seq_t tracked_seq_q;
  logic tracked_beat;
  logic [1:0] tracked_beats;
  logic tracked_expect_half;

  assign tracked_alloc = alloc_valid && alloc_seq_q == tracked_seq;
  assign tracked_beat = r_handshake && tracked_live_q && beat_seq == tracked_seq;
  assign tracked_beats = tracked_both_q ? 2'd2 : 2'd1;
  assign tracked_expect_half = tracked_both_q ? tracked_sent_q[0] : tracked_upper_q;

  always_ff @(posedge clk) begin
    tracked_seq_q <= tracked_seq;
    if (!rst_n) begin
      tracked_live_q <= 1'b0;
    end else if (tracked_alloc) begin
      tracked_live_q <= 1'b1;
      tracked_id_q <= alloc_id;
      tracked_both_q <= alloc_both_halves;
      tracked_upper_q <= alloc_upper_half;
      tracked_last_q <= alloc_burst_last;
      tracked_sent_q <= '0;
      ahead_q <= owed_q[alloc_id] - owed_t'(r_handshake && beat_id == alloc_id);
    end else if (tracked_live_q) begin
      if (tracked_beat) begin
        tracked_sent_q <= tracked_sent_q + 1'b1;
      end else if (r_handshake && beat_id == tracked_id_q && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
    if (tracked_live_q && rsp_valid && entry_seq_q[rsp_idx] == tracked_seq) begin
      tracked_error_q[rsp_half] <= rsp_error;
    end
  end
  always_comb assume (!started_q || tracked_seq == tracked_seq_q);

  // Note whether an entry stays free into the next cycle, besides the one allocated now
  logic [IdxWidth:0] free_count;
  logic free_left_q;

  always_comb begin
    free_count = '0;
    for (int i = 0; i < Entries; i++) begin
      free_count = free_count + (IdxWidth + 1)'(!rob_valid[i]);
    end
  end

  always_ff @(posedge clk) begin
    free_left_q <= rst_n && (free_count > (IdxWidth + 1)'(alloc_valid));
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the followed line leaves with its own ID, after every older line of that ID
      if (tracked_beat) assert (beat_id == tracked_id_q && ahead_q == '0);
      // no beat of it is sent twice, and each carries the half due next
      if (tracked_beat) assert (tracked_sent_q < tracked_beats && beat_half == tracked_expect_half);
      // RLAST on its last beat only when it ends its burst, and its own error
      if (tracked_beat)
        assert (s_axi_rlast == (tracked_last_q && tracked_sent_q + 1'b1 == tracked_beats));
      if (tracked_beat)
        assert (s_axi_rresp == (tracked_error_q[beat_half] ? RespSlvErr : RespOkay));
      // no younger line of its ID overtakes it
      if (r_handshake && tracked_live_q && beat_id == tracked_id_q && ahead_q == '0)
        assert (beat_seq == tracked_seq || tracked_sent_q == tracked_beats);
      // a line is numbered again only after it has been sent whole
      if (tracked_alloc && tracked_live_q) assert (tracked_sent_q == tracked_beats);
      // an entry is allocated only while free
      if (alloc_valid) assert (!rob_valid[alloc_idx]);
      // an entry left free for a cycle is offered in the next
      if (free_left_q) assert (alloc_ready);
    end
  end

endmodule
