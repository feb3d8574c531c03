// Dispatcher checker

module lnd_dmc_dispatch_chk
  import lnd_dmc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NumPorts-1:0][NumChannels-1:0] xing_disp_ar_valid,
    input ar_req_t [NumPorts-1:0][NumChannels-1:0] xing_disp_ar,
    input logic [NumPorts-1:0][NumChannels-1:0] disp_xing_ar_ready,
    input logic [NumPorts-1:0] xing_disp_wr_valid,
    input wr_pkt_t [NumPorts-1:0] xing_disp_wr,
    input logic [NumPorts-1:0] disp_xing_wr_ready,
    input logic [NumPorts-1:0] disp_xing_rd_valid,
    input rd_line_t [NumPorts-1:0] disp_xing_rd,
    input logic [NumPorts-1:0] xing_disp_rd_ready,
    input logic [NumPorts-1:0] disp_xing_b_valid,
    input wr_resp_t [NumPorts-1:0] disp_xing_b,
    input logic [NumPorts-1:0] xing_disp_b_ready,
    input logic [NumPorts-1:0] port_disp_purge_req,
    input logic [NumPorts-1:0] disp_port_purge_done,
    input logic [NumChannels-1:0] disp_queue_rd_valid,
    input rd_entry_t [NumChannels-1:0] disp_queue_rd,
    input logic [NumChannels-1:0] queue_disp_rd_ready,
    input logic [NumChannels-1:0] disp_queue_wr_valid,
    input logic [NumChannels-1:0] queue_disp_wr_ready,
    input logic [NumChannels-1:0] dfi_stopped,
    input logic [NumPorts-1:0][NumChannels-1:0][ReturnCountWidth-1:0] reserved,
    input logic [NumPorts-1:0][NumChannels-1:0] ret_valid,
    input logic [NumPorts-1:0][NumChannels-1:0] pop,
    input logic [NumPorts-1:0][NumChannels-1:0][ReturnCountWidth-1:0] ret_count,
    input logic [NumChannels-1:0] wr_stage_valid,
    input wr_entry_t [NumChannels-1:0] wr_stage
);

  // Writes of each port taken and B answers sent, and reads taken and lines popped, counted here
  int unsigned writes_taken_q[NumPorts];
  int unsigned b_sent_q[NumPorts];
  int unsigned reads_taken_q[NumPorts][NumChannels];
  int unsigned lines_popped_q[NumPorts][NumChannels];

  logic [NumPorts-1:0] wr_taken;
  logic [NumPorts-1:0][NumChannels-1:0] rd_taken;

  assign wr_taken = xing_disp_wr_valid & disp_xing_wr_ready;
  assign rd_taken = xing_disp_ar_valid & disp_xing_ar_ready;

  // Staged writes whose B can go
  logic [NumChannels-1:0] wr_stage_b_ok;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_stage_b
    assign wr_stage_b_ok[chan] = xing_disp_b_ready[wr_stage[chan].port] ||
        port_disp_purge_req[wr_stage[chan].port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        writes_taken_q[port] <= 0;
        b_sent_q[port] <= 0;
        for (int chan = 0; chan < NumChannels; chan++) begin
          reads_taken_q[port][chan]  <= 0;
          lines_popped_q[port][chan] <= 0;
        end
      end
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (wr_taken[port] && !port_disp_purge_req[port]) begin
          writes_taken_q[port] <= writes_taken_q[port] + 1;
        end
        if (disp_xing_b_valid[port]) begin
          b_sent_q[port] <= b_sent_q[port] + 1;
        end
        if (port_disp_purge_req[port]) begin
          writes_taken_q[port] <= 0;
          b_sent_q[port] <= 0;
        end
        for (int chan = 0; chan < NumChannels; chan++) begin
          if (rd_taken[port][chan]) begin
            reads_taken_q[port][chan] <= reads_taken_q[port][chan] + 1;
          end
          if (pop[port][chan]) begin
            lines_popped_q[port][chan] <= lines_popped_q[port][chan] + 1;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
      // Read heads come from the crossing of their own channel
      assert property (@(posedge clk) disable iff (!rst_n)
                       xing_disp_ar_valid[port][chan] |->
          line_channel(
          xing_disp_ar[port][chan].addr
      ) == chan_idx_t'(chan))
      else $error("lnd_dmc_dispatch: port %0d read in the crossing of another channel", port);

      assert property (@(posedge clk) disable iff (!rst_n)
                       disp_xing_ar_ready[port][chan] |-> xing_disp_ar_valid[port][chan])
      else $error("lnd_dmc_dispatch: port %0d read crossing popped while empty", port);

      // Every read taken holds a line of its return buffer until that line is popped
      assert property (@(posedge clk) disable iff (!rst_n)
                       reads_taken_q[port][chan] - lines_popped_q[port][chan] ==
          int'(reserved[port][chan]))
      else $error("lnd_dmc_dispatch: port %0d channel %0d reserved lines out of count", port, chan);
      assert property (@(posedge clk) disable iff (!rst_n) int'(reserved[port][chan]) <= ReturnSlots)
      else
        $error("lnd_dmc_dispatch: port %0d channel %0d reserved more lines than slots", port, chan);
      assert property (@(posedge clk) disable iff (!rst_n)
                       rd_taken[port][chan] |-> int'(reserved[port][chan]) < ReturnSlots)
      else $error("lnd_dmc_dispatch: port %0d read taken without a free line", port);
      assert property (@(posedge clk) disable iff (!rst_n)
                       pop[port][chan] |-> reserved[port][chan] != 0)
      else $error("lnd_dmc_dispatch: port %0d line popped with no line reserved", port);
      assert property (@(posedge clk) disable iff (!rst_n)
                       ret_count[port][chan] <= reserved[port][chan])
      else
        $error(
            "lnd_dmc_dispatch: port %0d channel %0d buffers a line it did not reserve", port, chan
        );

      // Return buffer never written when full, never popped when empty
      assert property (@(posedge clk) disable iff (!rst_n)
                       ret_valid[port][chan] |-> int'(ret_count[port][chan]) < ReturnSlots)
      else
        $error(
            "lnd_dmc_dispatch: return buffer of port %0d channel %0d written when full", port, chan
        );
      assert property (@(posedge clk) disable iff (!rst_n)
                       pop[port][chan] |-> ret_count[port][chan] != 0)
      else $error("lnd_dmc_dispatch: return buffer of port %0d popped when empty", port);
    end

    // A write's channel is that of its line
    assert property (@(posedge clk) disable iff (!rst_n) xing_disp_wr_valid[port] |-> line_channel(
        xing_disp_wr[port].addr
    ) == xing_disp_wr[port].channel)
    else $error("lnd_dmc_dispatch: port %0d write packet with a wrong channel", port);

    // B and R go only into crossings with room
    assert property (@(posedge clk) disable iff (!rst_n)
                     disp_xing_b_valid[port] |-> xing_disp_b_ready[port])
    else $error("lnd_dmc_dispatch: port %0d B pushed into a full crossing", port);
    assert property (@(posedge clk) disable iff (!rst_n)
                     disp_xing_rd_valid[port] && !xing_disp_rd_ready[port] |=>
        port_disp_purge_req[port] || (disp_xing_rd_valid[port] && $stable(
        disp_xing_rd[port]
    )))
    else $error("lnd_dmc_dispatch: port %0d read line changed before the crossing took it", port);

    // A write to a stopped channel is answered SLVERR at once and never queued
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_taken[port] && dfi_stopped[xing_disp_wr[port].channel] &&
        !port_disp_purge_req[port] |-> disp_xing_b_valid[port] && disp_xing_b[port].resp ==
        RespSlvErr && disp_xing_b[port].id == xing_disp_wr[port].id)
    else $error("lnd_dmc_dispatch: port %0d write to a stopped channel not answered SLVERR", port);

    // One B per write, never ahead of its write, at most one write of a port in the stages
    assert property (@(posedge clk) disable iff (!rst_n)
                     b_sent_q[port] <= writes_taken_q[port] &&
        writes_taken_q[port] <= b_sent_q[port] + 1)
    else $error("lnd_dmc_dispatch: port %0d B answers out of step with its writes", port);
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(wr_stage_valid[0] && wr_stage_valid[1] &&
        wr_stage[0].port == port_idx_t'(port) && wr_stage[1].port == port_idx_t'(port)))
    else $error("lnd_dmc_dispatch: port %0d has two writes in the stages", port);

    // Purge done only with nothing of the port left
    assert property (@(posedge clk) disable iff (!rst_n)
                     disp_port_purge_done[port] |-> ret_count[port] == '0 &&
        reserved[port] == '0)
    else $error("lnd_dmc_dispatch: port %0d purge done with reads still held", port);
  end

  // Queue handshakes keep their payload
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n)
                     disp_queue_rd_valid[chan] && !queue_disp_rd_ready[chan] |=>
        disp_queue_rd_valid[chan] && $stable(
        disp_queue_rd[chan]
    ))
    else $error("lnd_dmc_dispatch: channel %0d read request dropped or changed", chan);
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_stage_valid[chan] && !(disp_queue_wr_valid[chan] &&
        queue_disp_wr_ready[chan]) && !(dfi_stopped[chan] && wr_stage_b_ok[chan]) |=>
        wr_stage_valid[chan] && $stable(
        wr_stage[chan]
    ))
    else $error("lnd_dmc_dispatch: channel %0d write request dropped or changed", chan);

    // A staged write of a stopped channel is never queued and leaves with SLVERR
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_stage_valid[chan] && dfi_stopped[chan] |-> !disp_queue_wr_valid[chan])
    else $error("lnd_dmc_dispatch: channel %0d staged write queued while stopped", chan);
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr_stage_valid[chan] && dfi_stopped[chan] &&
        xing_disp_b_ready[wr_stage[chan].port] && !port_disp_purge_req[wr_stage[chan].port] |->
        disp_xing_b_valid[wr_stage[chan].port] &&
        disp_xing_b[wr_stage[chan].port].resp == RespSlvErr &&
        disp_xing_b[wr_stage[chan].port].id == wr_stage[chan].id)
    else $error("lnd_dmc_dispatch: channel %0d staged write not answered SLVERR at the stop", chan);
  end

endmodule
