// Crossbar input queue proof harness

module lnd_formal_in_queue
  import lnd_pkg::*;
#(
    parameter int Depth = 3,
    parameter int DataDepth = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    // link side: a new request for this queue or for another slice's queue
    input logic                             reserve_request,
    input logic                             other_request,
    input req_hdr_t                         new_hdr,
    input logic     [BeatsPerLine-1:0][7:0] new_data,
    input logic     [BeatsPerLine-1:0][3:0] new_strb,
    // slice side
    input logic                             slice_issue,
    input logic                             slice_commit,
    input logic                             slice_rewind,
    // the request whose content is followed
    input logic     [             3:0]      tracked_seq
);

  localparam int SeqWidth = 4;
  typedef logic [SeqWidth-1:0] seq_t;

  logic queue_link_space;
  logic [BeatsPerLine-1:0] queue_link_data_space;
  logic link_queue_reserve;
  logic [BeatsPerLine-1:0] link_queue_reserve_halves;
  logic xbar_slice_req_valid;
  line_req_t xbar_slice_req;

  logic push_q;
  logic other_push_q;
  line_req_t link_req_q;
  req_hdr_t link_prev_hdr_q;
  line_req_t new_req;

  seq_t reserve_seq_q;
  seq_t push_seq_q;
  seq_t issue_seq_q;
  seq_t commit_seq_q;

  // Start in reset for one cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  // Number each request of this queue in its line address, and keep a few data bits
  always_comb begin
    new_req = '0;
    new_req.hdr.write = new_hdr.write;
    new_req.hdr.line_addr[SeqWidth+1:0] = {new_hdr.line_addr[SeqWidth+1:SeqWidth], reserve_seq_q};
    new_req.hdr.halves = new_hdr.halves;
    new_req.hdr.tag[1:0] = new_hdr.tag[1:0];
    new_req.hdr.mask[1:0] = new_hdr.mask[1:0];
    new_req.hdr.partial = new_hdr.partial;
    for (int half = 0; half < BeatsPerLine; half++) begin
      new_req.data[half*DataWidth+:8] = new_data[half];
      new_req.strb[half*StrbWidth+:4] = new_strb[half];
    end
  end

  // Reserve like the link, with the space the queue shows, and push a cycle later
  assign link_queue_reserve_halves = new_hdr.write ? new_hdr.halves : '0;
  assign link_queue_reserve = reserve_request && queue_link_space &&
      ((link_queue_reserve_halves & ~queue_link_data_space) == '0);

  always_comb begin
    assume (new_hdr.halves != '0);
    assume (!(reserve_request && other_request));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
      other_push_q <= 1'b0;
    end else begin
      push_q <= link_queue_reserve;
      other_push_q <= other_request;
    end
    if (link_queue_reserve || other_request) begin
      link_req_q <= new_req;
    end
    if (push_q || other_push_q) begin
      link_prev_hdr_q <= link_req_q.hdr;
    end
  end

  lnd_xbar_in_queue #(
      .Depth    (Depth),
      .DataDepth(DataDepth)
  ) u_queue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .link_queue_reserve       (link_queue_reserve),
      .link_queue_reserve_halves(link_queue_reserve_halves),
      .queue_link_space         (queue_link_space),
      .queue_link_data_space    (queue_link_data_space),
      .link_queue_push          (push_q),
      .link_queue_req           (link_req_q),
      .link_queue_hdr_prev      (link_prev_hdr_q),
      .xbar_slice_req_valid     (xbar_slice_req_valid),
      .xbar_slice_req           (xbar_slice_req),
      .slice_xbar_req_issue     (slice_issue),
      .slice_xbar_req_commit    (slice_commit),
      .slice_xbar_req_rewind    (slice_rewind)
  );

  // The slice issues only a presented request, and commits or rewinds only issued ones
  always_comb begin
    assume (!slice_issue || xbar_slice_req_valid);
    assume (!(slice_commit && slice_rewind));
    assume (!slice_commit || issue_seq_q != commit_seq_q);
    assume (!slice_rewind || issue_seq_q != commit_seq_q);
  end

  // Reference sequence numbers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_seq_q <= '0;
      push_seq_q <= '0;
      issue_seq_q <= '0;
      commit_seq_q <= '0;
    end else begin
      if (link_queue_reserve) reserve_seq_q <= reserve_seq_q + 1'b1;
      if (push_q) push_seq_q <= push_seq_q + 1'b1;
      if (slice_rewind) issue_seq_q <= commit_seq_q;
      else if (slice_issue) issue_seq_q <= issue_seq_q + 1'b1;
      if (slice_commit) commit_seq_q <= commit_seq_q + 1'b1;
    end
  end

  // Record the followed request as the link pushes it
  logic tracked_held_q;
  line_req_t tracked_q;
  line_req_t tracked_expect;
  seq_t tracked_seq_q;
  logic tracked_push;
  line_req_t tracked_now;
  assign tracked_push = push_q && link_req_q.hdr.line_addr[SeqWidth-1:0] == tracked_seq;
  assign tracked_now  = tracked_push ? link_req_q : tracked_q;

  always_ff @(posedge clk) begin
    tracked_seq_q <= tracked_seq;
    if (!rst_n) begin
      tracked_held_q <= 1'b0;
    end else if (tracked_push) begin
      tracked_held_q <= 1'b1;
      tracked_q <= link_req_q;
    end
  end
  always_comb assume (!started_q || tracked_seq == tracked_seq_q);

  // A half that the request does not write shows no data. The request is presented in its
  // push cycle already, before the record holds it.

  always_comb begin
    tracked_expect = tracked_now;
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (!(tracked_now.hdr.write && tracked_now.hdr.halves[half])) begin
        tracked_expect.data[half*DataWidth+:DataWidth] = '0;
        tracked_expect.strb[half*StrbWidth+:StrbWidth] = '0;
      end
    end
  end

  // Fields compared for the followed request; the harness drives no other bits
  typedef struct packed {
    logic [SeqWidth+1:0] line_low;
    logic write;
    logic [BeatsPerLine-1:0] halves;
    logic [1:0] tag_low;
    logic [1:0] mask_low;
    logic partial;
    logic [BeatsPerLine-1:0][7:0] data_low;
    logic [BeatsPerLine-1:0][3:0] strb_low;
  } digest_t;

  function automatic digest_t digest(line_req_t req);
    digest_t result;
    result.line_low = req.hdr.line_addr[SeqWidth+1:0];
    result.write = req.hdr.write;
    result.halves = req.hdr.halves;
    result.tag_low = req.hdr.tag[1:0];
    result.mask_low = req.hdr.mask[1:0];
    result.partial = req.hdr.partial;
    for (int half = 0; half < BeatsPerLine; half++) begin
      result.data_low[half] = req.data[half*DataWidth+:8];
      result.strb_low[half] = req.strb[half*StrbWidth+:4];
    end
    return result;
  endfunction

  logic [SeqWidth:0] reserved_count;
  logic presented_tracked;
  assign reserved_count = {1'b0, reserve_seq_q - commit_seq_q};
  assign presented_tracked = xbar_slice_req_valid && (tracked_held_q || tracked_push) &&
      xbar_slice_req.hdr.line_addr[SeqWidth-1:0] == tracked_seq;

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the presented request is the next one due, in push order
      if (xbar_slice_req_valid) assert (xbar_slice_req.hdr.line_addr[SeqWidth-1:0] == issue_seq_q);
      // a request pushed and not issued is presented
      if (push_seq_q != issue_seq_q) assert (xbar_slice_req_valid);
      // nothing is presented beyond the pushed requests
      if (xbar_slice_req_valid) assert (push_q || push_seq_q != issue_seq_q);
      // the followed request arrives whole, header and data
      if (presented_tracked) assert (digest(xbar_slice_req) == digest(tracked_expect));
      // the queue offers space exactly while fewer than Depth requests are reserved
      assert (queue_link_space == (reserved_count < (SeqWidth + 1)'(Depth)));
    end
  end

endmodule
