// Crossbar request link of one port

module lnd_xbar_req_link
  import lnd_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // port side
    input  logic                                            port_xbar_req_valid,
    input  slice_idx_t                                      port_xbar_req_slice,
    input  req_flit_t                                       port_xbar_req_flit,
    output logic       [   NumSlices-1:0]                   xbar_port_req_ready,
    // input queues of this port, one per slice
    input  logic       [   NumSlices-1:0]                   queue_link_space,
    input  logic       [   NumSlices-1:0][BeatsPerLine-1:0] queue_link_data_space,
    output logic       [   NumSlices-1:0]                   link_queue_reserve,
    output logic       [BeatsPerLine-1:0]                   link_queue_reserve_halves,
    output logic       [   NumSlices-1:0]                   link_queue_push,
    output line_req_t                                       link_queue_req,
    output req_hdr_t                                        link_queue_hdr_prev
);

  logic transfer;
  logic link_valid_q;
  slice_idx_t link_slice_q;
  req_flit_t link_flit_q;
  logic hold_valid_q;
  logic hold_beat_q;
  logic [DataWidth-1:0] hold_data_q;
  logic [StrbWidth-1:0] hold_strb_q;
  logic link_push;
  req_hdr_t link_queue_hdr_prev_q;

  // Take ready from the queue's space, which counts requests still in flight. A write flit
  // also needs a free data slot for each half it writes, so reads pass while the data slots
  // are taken.
  assign link_queue_reserve_halves = port_xbar_req_flit.hdr.write ?
      port_xbar_req_flit.hdr.halves : '0;

  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      xbar_port_req_ready[slice] = queue_link_space[slice] &&
          ((link_queue_reserve_halves & ~queue_link_data_space[slice]) == '0);
    end
  end

  assign transfer = port_xbar_req_valid && xbar_port_req_ready[port_xbar_req_slice];

  // Reserve an entry with the last flit of a line request
  always_comb begin
    link_queue_reserve = '0;
    link_queue_reserve[port_xbar_req_slice] = transfer && port_xbar_req_flit.last;
  end

  // Register the flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= transfer;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer) begin
      link_slice_q <= port_xbar_req_slice;
      link_flit_q  <= port_xbar_req_flit;
    end
  end

  // Hold the first flit of a two-flit write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (link_valid_q) begin
      hold_valid_q <= !link_flit_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid_q && !link_flit_q.last) begin
      hold_beat_q <= link_flit_q.beat;
      hold_data_q <= link_flit_q.data;
      hold_strb_q <= link_flit_q.strb;
    end
  end

  // Assemble the whole line request with its last flit
  assign link_push = link_valid_q && link_flit_q.last;

  always_comb begin
    link_queue_push = '0;
    link_queue_push[link_slice_q] = link_push;
  end

  always_comb begin
    link_queue_req.hdr  = link_flit_q.hdr;
    link_queue_req.data = '0;
    link_queue_req.strb = '0;
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (link_flit_q.beat == half[0]) begin
        link_queue_req.data[half*DataWidth+:DataWidth] = link_flit_q.data;
        link_queue_req.strb[half*StrbWidth+:StrbWidth] = link_flit_q.strb;
      end else if (hold_valid_q && hold_beat_q == half[0]) begin
        link_queue_req.data[half*DataWidth+:DataWidth] = hold_data_q;
        link_queue_req.strb[half*StrbWidth+:StrbWidth] = hold_strb_q;
      end
    end
  end

  // Keep the last pushed header for the queues' read forward
  always_ff @(posedge clk) begin
    if (link_push) begin
      link_queue_hdr_prev_q <= link_queue_req.hdr;
    end
  end

  assign link_queue_hdr_prev = link_queue_hdr_prev_q;

endmodule
