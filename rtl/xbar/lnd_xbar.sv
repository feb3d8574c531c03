// Crossbar between ports and slices

module lnd_xbar
  import lnd_pkg::*;
#(
    parameter int InQueueDepth   = 16,
    parameter int WriteDataDepth = 4,
    parameter int RspQueueDepth  = 16
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // request links from the ports
    input  logic       [ NumPorts-1:0]                port_xbar_req_valid,
    input  slice_idx_t [ NumPorts-1:0]                port_xbar_req_slice,
    input  req_flit_t  [ NumPorts-1:0]                port_xbar_req_flit,
    output logic       [ NumPorts-1:0][NumSlices-1:0] xbar_port_req_ready,
    // response and write-ack links to the ports
    output logic       [ NumPorts-1:0]                xbar_port_rsp_valid,
    output rsp_beat_t  [ NumPorts-1:0]                xbar_port_rsp_beat,
    output logic       [ NumPorts-1:0][NumSlices-1:0] xbar_port_wack_valid,
    output wack_t      [ NumPorts-1:0][NumSlices-1:0] xbar_port_wack,
    // slice side
    output logic       [NumSlices-1:0][ NumPorts-1:0] xbar_slice_req_valid,
    output line_req_t  [NumSlices-1:0][ NumPorts-1:0] xbar_slice_req,
    input  logic       [NumSlices-1:0][ NumPorts-1:0] slice_xbar_req_issue,
    input  logic       [NumSlices-1:0][ NumPorts-1:0] slice_xbar_req_commit,
    input  logic       [NumSlices-1:0][ NumPorts-1:0] slice_xbar_req_rewind,
    input  logic       [NumSlices-1:0][ NumPorts-1:0] slice_xbar_rsp_valid,
    input  rsp_beat_t  [NumSlices-1:0][ NumPorts-1:0] slice_xbar_rsp_beat,
    output logic       [NumSlices-1:0][ NumPorts-1:0] xbar_slice_rsp_credit,
    input  logic       [NumSlices-1:0][ NumPorts-1:0] slice_xbar_wack_valid,
    input  wack_t      [NumSlices-1:0][ NumPorts-1:0] slice_xbar_wack
);

  logic [NumSlices-1:0][NumPorts-1:0] queue_link_space;
  logic [NumSlices-1:0][NumPorts-1:0][BeatsPerLine-1:0] queue_link_data_space;
  logic [NumSlices-1:0][NumPorts-1:0] link_queue_reserve;
  logic [NumPorts-1:0][BeatsPerLine-1:0] link_queue_reserve_halves;
  logic [NumSlices-1:0][NumPorts-1:0] link_queue_push;
  logic [NumPorts-1:0][NumSlices-1:0] port_queue_space;
  logic [NumPorts-1:0][NumSlices-1:0][BeatsPerLine-1:0] port_queue_data_space;
  logic [NumPorts-1:0][NumSlices-1:0] port_queue_reserve;
  logic [NumPorts-1:0][NumSlices-1:0] port_queue_push;
  line_req_t [NumPorts-1:0] link_queue_req;
  req_hdr_t [NumPorts-1:0] link_queue_hdr_prev;
  logic [NumSlices-1:0][NumPorts-1:0] queue_arb_valid;
  rsp_beat_t [NumSlices-1:0][NumPorts-1:0] queue_arb_beat;
  logic [NumSlices-1:0][NumPorts-1:0] arb_queue_pop;
  logic [NumPorts-1:0][NumSlices-1:0] arb_req;
  logic [NumPorts-1:0][NumSlices-1:0] arb_gnt;
  rsp_beat_t [NumPorts-1:0] arb_beat;
  logic [NumPorts-1:0] rsp_valid_q;
  rsp_beat_t [NumPorts-1:0] rsp_beat_q;
  logic [NumPorts-1:0][NumSlices-1:0] wack_valid_q;
  wack_t [NumPorts-1:0][NumSlices-1:0] wack_q;

  // Turn the slice-major queue signals around for the ports
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        port_queue_space[port][slice] = queue_link_space[slice][port];
        port_queue_data_space[port][slice] = queue_link_data_space[slice][port];
        link_queue_reserve[slice][port] = port_queue_reserve[port][slice];
        link_queue_push[slice][port] = port_queue_push[port][slice];
        arb_req[port][slice] = queue_arb_valid[slice][port];
        arb_queue_pop[slice][port] = arb_gnt[port][slice];
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port

    // Register and assemble the port's requests
    lnd_xbar_req_link u_req_link (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .port_xbar_req_valid      (port_xbar_req_valid[port]),
        .port_xbar_req_slice      (port_xbar_req_slice[port]),
        .port_xbar_req_flit       (port_xbar_req_flit[port]),
        .xbar_port_req_ready      (xbar_port_req_ready[port]),
        .queue_link_space         (port_queue_space[port]),
        .queue_link_data_space    (port_queue_data_space[port]),
        .link_queue_reserve       (port_queue_reserve[port]),
        .link_queue_reserve_halves(link_queue_reserve_halves[port]),
        .link_queue_push          (port_queue_push[port]),
        .link_queue_req           (link_queue_req[port]),
        .link_queue_hdr_prev      (link_queue_hdr_prev[port])
    );

    // Arbitrate responses over the slices
    lnd_arb_rr #(
        .NumReq(NumSlices)
    ) u_rsp_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (arb_req[port]),
        .advance(|arb_req[port]),
        .gnt    (arb_gnt[port])
    );

    // Select the granted beat
    always_comb begin
      arb_beat[port] = '0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (arb_gnt[port][slice]) begin
          arb_beat[port] = arb_beat[port] | queue_arb_beat[slice][port];
        end
      end
    end

    // Register the response link
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_valid_q[port] <= 1'b0;
      end else begin
        rsp_valid_q[port] <= |arb_req[port];
      end
    end

    always_ff @(posedge clk) begin
      if (|arb_req[port]) begin
        rsp_beat_q[port] <= arb_beat[port];
      end
    end

  end

  assign xbar_port_rsp_valid = rsp_valid_q;
  assign xbar_port_rsp_beat  = rsp_beat_q;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    for (genvar port = 0; port < NumPorts; port++) begin : g_queue

      // Queue the requests of one port in one slice
      lnd_xbar_in_queue #(
          .Depth    (InQueueDepth),
          .DataDepth(WriteDataDepth)
      ) u_in_queue (
          .clk                      (clk),
          .rst_n                    (rst_n),
          .link_queue_reserve       (link_queue_reserve[slice][port]),
          .link_queue_reserve_halves(link_queue_reserve_halves[port]),
          .queue_link_space         (queue_link_space[slice][port]),
          .queue_link_data_space    (queue_link_data_space[slice][port]),
          .link_queue_push          (link_queue_push[slice][port]),
          .link_queue_req           (link_queue_req[port]),
          .link_queue_hdr_prev      (link_queue_hdr_prev[port]),
          .xbar_slice_req_valid     (xbar_slice_req_valid[slice][port]),
          .xbar_slice_req           (xbar_slice_req[slice][port]),
          .slice_xbar_req_issue     (slice_xbar_req_issue[slice][port]),
          .slice_xbar_req_commit    (slice_xbar_req_commit[slice][port]),
          .slice_xbar_req_rewind    (slice_xbar_req_rewind[slice][port])
      );

      // Queue the responses of one slice to one port
      lnd_xbar_rsp_queue #(
          .Depth(RspQueueDepth)
      ) u_rsp_queue (
          .clk                  (clk),
          .rst_n                (rst_n),
          .slice_xbar_rsp_valid (slice_xbar_rsp_valid[slice][port]),
          .slice_xbar_rsp_beat  (slice_xbar_rsp_beat[slice][port]),
          .xbar_slice_rsp_credit(xbar_slice_rsp_credit[slice][port]),
          .queue_arb_valid      (queue_arb_valid[slice][port]),
          .queue_arb_beat       (queue_arb_beat[slice][port]),
          .arb_queue_pop        (arb_queue_pop[slice][port])
      );

      // Register the write-ack link
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wack_valid_q[port][slice] <= 1'b0;
        end else begin
          wack_valid_q[port][slice] <= slice_xbar_wack_valid[slice][port];
        end
      end

      always_ff @(posedge clk) begin
        if (slice_xbar_wack_valid[slice][port]) begin
          wack_q[port][slice] <= slice_xbar_wack[slice][port];
        end
      end

    end
  end

  assign xbar_port_wack_valid = wack_valid_q;
  assign xbar_port_wack = wack_q;

endmodule
