// Crossbar link checker

module lnd_xbar_chk
  import lnd_pkg::*;
#(
    parameter int RspQueueDepth = 16
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic       [ NumPorts-1:0]                port_xbar_req_valid,
    input slice_idx_t [ NumPorts-1:0]                port_xbar_req_slice,
    input req_flit_t  [ NumPorts-1:0]                port_xbar_req_flit,
    input logic       [ NumPorts-1:0][NumSlices-1:0] xbar_port_req_ready,
    input logic       [ NumPorts-1:0]                xbar_port_rsp_valid,
    input logic       [ NumPorts-1:0][NumSlices-1:0] xbar_port_wack_valid,
    input wack_t      [ NumPorts-1:0][NumSlices-1:0] xbar_port_wack,
    input logic       [NumSlices-1:0][ NumPorts-1:0] slice_xbar_rsp_valid,
    input logic       [NumSlices-1:0][ NumPorts-1:0] slice_xbar_wack_valid,
    input wack_t      [NumSlices-1:0][ NumPorts-1:0] slice_xbar_wack
);

  localparam int BeatCountWidth = $clog2(NumSlices * RspQueueDepth + 2) + 1;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic transfer;
    logic [BeatsPerLine-1:0] data_need;
    logic [BeatsPerLine-1:0] data_need_q;
    logic [NumSlices-1:0] ready_q;
    logic [NumSlices-1:0] reserve_q;
    logic partial_q;
    slice_idx_t partial_slice_q;
    req_hdr_t partial_hdr_q;
    logic [BeatCountWidth-1:0] beats_pushed;
    logic [BeatCountWidth-1:0] beats_owed_q;

    assign transfer = port_xbar_req_valid[port]
        && xbar_port_req_ready[port][port_xbar_req_slice[port]];

    // Track the first flit of a two-flit write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        partial_q <= 1'b0;
      end else if (transfer) begin
        partial_q <= !port_xbar_req_flit[port].last;
        partial_slice_q <= port_xbar_req_slice[port];
        partial_hdr_q <= port_xbar_req_flit[port].hdr;
      end
    end

    // A read is one flit; a write's second flit follows its first
    assert property (@(posedge clk) disable iff (!rst_n)
        transfer && !port_xbar_req_flit[port].hdr.write |-> port_xbar_req_flit[port].last)
    else $error("lnd_xbar: read request of port %0d in more than one flit", port);
    assert property (@(posedge clk) disable iff (!rst_n)
        transfer && partial_q |-> port_xbar_req_flit[port].last
            && port_xbar_req_slice[port] == partial_slice_q
            && port_xbar_req_flit[port].hdr == partial_hdr_q)
    else $error("lnd_xbar: flits of a write from port %0d are not consecutive", port);

    // Ready for a flit that needs the same data slots falls only after the link reserved the
    // last free entry, or the last free slot of a half that a write needs. The previous cycle
    // is kept in registers of its own rather than sampled with $past.
    assign data_need = port_xbar_req_flit[port].hdr.write ? port_xbar_req_flit[port].hdr.halves :
        '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_need_q <= '0;
        ready_q <= '0;
        reserve_q <= '0;
      end else begin
        data_need_q <= data_need;
        ready_q <= xbar_port_req_ready[port];
        for (int slice = 0; slice < NumSlices; slice++) begin
          reserve_q[slice] <= transfer && port_xbar_req_flit[port].last &&
              port_xbar_req_slice[port] == slice_idx_t'(slice);
        end
      end
    end

    for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
      assert property (@(posedge clk) disable iff (!rst_n)
          ready_q[slice] && !xbar_port_req_ready[port][slice] && data_need == data_need_q
          |-> reserve_q[slice])
      else $error("lnd_xbar: ready of port %0d to slice %0d fell without a request", port, slice);

      // Reads never wait for data slots
      assert property (@(posedge clk) disable iff (!rst_n)
          ready_q[slice] && !reserve_q[slice] && !port_xbar_req_flit[port].hdr.write
          |-> xbar_port_req_ready[port][slice])
      else $error("lnd_xbar: read ready of port %0d to slice %0d fell", port, slice);

      // Write acks pass through one register
      assert property (@(posedge clk) disable iff (!rst_n)
          xbar_port_wack_valid[port][slice] == $past(
          slice_xbar_wack_valid[slice][port]
      ))
      else
        $error("lnd_xbar: write ack valid of slice %0d to port %0d not delayed once", slice, port);
      assert property (@(posedge clk) disable iff (!rst_n)
          xbar_port_wack_valid[port][slice]
          |-> xbar_port_wack[port][slice] == $past(
          slice_xbar_wack[slice][port]
      ))
      else $error("lnd_xbar: write ack of slice %0d to port %0d changed on the link", slice, port);
    end

    // Beats pushed for this port and not yet delivered
    always_comb begin
      beats_pushed = '0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        beats_pushed = beats_pushed + BeatCountWidth'(slice_xbar_rsp_valid[slice][port]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_owed_q <= '0;
      end else begin
        beats_owed_q <= beats_owed_q + beats_pushed - BeatCountWidth'(xbar_port_rsp_valid[port]);
      end
    end

    // No beat appears from nowhere, and a waiting beat goes out next cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_port_rsp_valid[port] |-> beats_owed_q != '0)
    else $error("lnd_xbar: response beat to port %0d that no slice sent", port);
    assert property (@(posedge clk) disable iff (!rst_n)
        beats_owed_q - BeatCountWidth'(xbar_port_rsp_valid[port]) + beats_pushed != '0
        |=> xbar_port_rsp_valid[port])
    else $error("lnd_xbar: response link to port %0d idle while beats wait", port);
  end

endmodule
