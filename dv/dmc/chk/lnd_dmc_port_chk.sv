// DRAM controller port checker

// verilator lint_off SYNCASYNCNET
// The assertions sample the asynchronous reset as their disable condition.
module lnd_dmc_port_chk
  import lnd_dmc_pkg::*;
  import lnd_dmc_port_pkg::*;
(
    input logic                                                   aclk,
    input logic                                                   rst_n,
    input logic                                                   core_up,
    input logic         [                8:0]                     cfg_window_base,
    input logic                                                   cfg_row17,
    input logic                                                   cfg_valid,
    // AXI4 slave
    input logic                                                   s_axi_awvalid,
    input logic                                                   s_axi_awready,
    input logic         [        IdWidth-1:0]                     s_axi_awid,
    input logic         [      AddrWidth-1:0]                     s_axi_awaddr,
    input logic         [                7:0]                     s_axi_awlen,
    input logic         [                2:0]                     s_axi_awsize,
    input logic         [                1:0]                     s_axi_awburst,
    input logic                                                   s_axi_wvalid,
    input logic                                                   s_axi_wready,
    input logic         [      DataWidth-1:0]                     s_axi_wdata,
    input logic         [      StrbWidth-1:0]                     s_axi_wstrb,
    input logic                                                   s_axi_wlast,
    input logic                                                   s_axi_bvalid,
    input logic                                                   s_axi_bready,
    input logic         [        IdWidth-1:0]                     s_axi_bid,
    input logic         [                1:0]                     s_axi_bresp,
    input logic                                                   s_axi_arvalid,
    input logic                                                   s_axi_arready,
    input logic         [        IdWidth-1:0]                     s_axi_arid,
    input logic         [      AddrWidth-1:0]                     s_axi_araddr,
    input logic         [                7:0]                     s_axi_arlen,
    input logic         [                2:0]                     s_axi_arsize,
    input logic         [                1:0]                     s_axi_arburst,
    input logic                                                   s_axi_rvalid,
    input logic                                                   s_axi_rready,
    input logic         [        IdWidth-1:0]                     s_axi_rid,
    input logic         [      DataWidth-1:0]                     s_axi_rdata,
    input logic         [                1:0]                     s_axi_rresp,
    input logic                                                   s_axi_rlast,
    // Crossings and purge
    input logic         [    NumChannels-1:0]                     port_xing_ar_valid,
    input ar_req_t      [    NumChannels-1:0]                     port_xing_ar,
    input logic         [    NumChannels-1:0]                     xing_port_ar_ready,
    input logic                                                   port_xing_wr_valid,
    input wr_pkt_t                                                port_xing_wr,
    input logic                                                   xing_port_wr_ready,
    input logic                                                   xing_port_rd_valid,
    input rd_line_t                                               xing_port_rd,
    input logic                                                   port_xing_rd_ready,
    input logic                                                   xing_port_b_valid,
    input wr_resp_t                                               xing_port_b,
    input logic                                                   port_xing_b_ready,
    input logic                                                   port_disp_purge_req,
    input logic                                                   disp_port_purge_done,
    // Internal state
    input logic                                                   purge_open_q,
    input logic         [      ReadSlots-1:0]                     slot_free,
    input logic         [      ReadSlots-1:0]                     slot_to_dram,
    input logic         [      ReadSlots-1:0]                     slot_head,
    input logic                                                   line_held,
    input axi_id_t                                                line_held_id,
    input logic         [         NumIds-1:0]                     id_listed,
    input logic         [         NumIds-1:0][ReadCountWidth-1:0] id_count,
    input logic                                                   order_push,
    input logic                                                   order_pop,
    input write_order_t                                           order_head,
    input logic                                                   order_empty,
    input logic         [WriteCountWidth-1:0]                     order_count,
    input logic         [WriteCountWidth-1:0]                     order_to_dram,
    input logic         [WriteCountWidth-1:0]                     order_stale
);

  logic ar_handshake;
  logic aw_handshake;
  logic w_handshake;
  logic r_handshake;
  logic b_handshake;
  logic line_taken;
  logic any_ready;

  assign ar_handshake = s_axi_arvalid && s_axi_arready;
  assign aw_handshake = s_axi_awvalid && s_axi_awready;
  assign w_handshake = s_axi_wvalid && s_axi_wready;
  assign r_handshake = s_axi_rvalid && s_axi_rready;
  assign b_handshake = s_axi_bvalid && s_axi_bready;
  assign line_taken = xing_port_rd_valid && port_xing_rd_ready && purge_open_q;
  assign any_ready = s_axi_arready || s_axi_awready || s_axi_wready;

  // Answer a burst must get, from the specification's rules
  function automatic logic [1:0] expected_resp(logic [AddrWidth-1:0] addr, logic [7:0] len,
                                               logic [2:0] size, logic [1:0] burst,
                                               logic [8:0] base, logic row17);
    longint unsigned bytes;
    longint unsigned beats;
    longint unsigned first;
    longint unsigned last;
    logic in_window;
    logic legal;
    bytes = 64'd1 << size;
    beats = 64'(len) + 64'd1;
    first = 64'(addr) - (64'(addr) % bytes);
    last = first + beats * bytes - 64'd1;
    in_window = row17 ? (addr[39:32] == base[8:1]) : (addr[39:31] == base);
    if (size > 3'd5) begin
      legal = 1'b0;
    end else if (burst == BurstIncr || (burst == BurstFixed && len == 8'd0)) begin
      legal = (first / 64) == (last / 64);
    end else if (burst == BurstWrap) begin
      legal = (beats == 2 || beats == 4 || beats == 8 || beats == 16) && (beats * bytes <= 64);
    end else begin
      legal = 1'b0;
    end
    return !in_window ? RespDecErr : !legal ? RespSlvErr : RespOkay;
  endfunction

  // Reset seen at a clock edge. From a random start state the reset net can begin low, and
  // then the flops reset only at the first edge, not at time zero.
  logic reset_edge_seen_q = 1'b0;
  always @(posedge aclk) reset_edge_seen_q <= !rst_n;

  // Output channels hold until taken
  assert property (@(posedge aclk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("dmc port: R changed before its handshake");
  assert property (@(posedge aclk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("dmc port: B changed before its handshake");

  // Master side holds its offers too
  assert property (@(posedge aclk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid &&
      $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ))
  else $error("dmc port: master changed AR before its handshake");
  assert property (@(posedge aclk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid &&
      $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ))
  else $error("dmc port: master changed AW before its handshake");
  assert property (@(posedge aclk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ))
  else $error("dmc port: master changed W before its handshake");

  // Ready only with the core side up, the window known and the purge over
  assert property (@(posedge aclk) disable iff (!rst_n)
      any_ready |-> core_up && cfg_valid && purge_open_q)
  else $error("dmc port: ready while the core side is down, unconfigured or purging");
  assert property (@(posedge aclk) (!rst_n && reset_edge_seen_q) |-> !any_ready &&
      !s_axi_rvalid && !s_axi_bvalid && !port_xing_wr_valid && (port_xing_ar_valid == '0))
  else $error("dmc port: ready or valid while in reset");

  // Nothing pushed into or taken from a crossing while the core side is down
  assert property (@(posedge aclk) disable iff (!rst_n)
      !core_up |-> (port_xing_ar_valid == '0) && !port_xing_wr_valid &&
      !(xing_port_rd_valid && port_xing_rd_ready) && !(xing_port_b_valid && port_xing_b_ready))
  else $error("dmc port: crossing used while the core side is down");

  // READY and core_up move only at a clock edge unless the port itself is in reset, because
  // the master and the port sample them at the same edge
  realtime edge_time = 0.0;
  always @(posedge aclk) edge_time = $realtime;
  always @(s_axi_arready or s_axi_awready or s_axi_wready or core_up) begin
    if (rst_n && $realtime != edge_time) begin
      $error("dmc port: READY or core_up changed between clock edges at %0t", $realtime);
    end
  end

  // Never EXOKAY, and error beats carry no data
  assert property (@(posedge aclk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rresp != RespExOkay)
  else $error("dmc port: RRESP EXOKAY");
  assert property (@(posedge aclk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bresp != RespExOkay)
  else $error("dmc port: BRESP EXOKAY");
  assert property (@(posedge aclk) disable iff (!rst_n)
      s_axi_rvalid && (s_axi_rresp != RespOkay) |-> s_axi_rdata == '0)
  else $error("dmc port: error beat with data");

  // Crossing offers hold until taken, go to one channel and to the line's channel
  assert property (@(posedge aclk) disable iff (!rst_n || !core_up)
      (port_xing_ar_valid & ~xing_port_ar_ready) != '0 |=>
      $stable(
      port_xing_ar_valid
  ) && $stable(
      port_xing_ar
  ))
  else $error("dmc port: AR offer changed before it was taken");
  assert property (@(posedge aclk) disable iff (!rst_n) $onehot0(port_xing_ar_valid))
  else $error("dmc port: AR offered to both channels");
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_ar_chan
    assert property (@(posedge aclk) disable iff (!rst_n) port_xing_ar_valid[chan] |-> line_channel(
        port_xing_ar[chan].addr
    ) == chan_idx_t'(chan))
    else $error("dmc port: AR sent to the wrong channel");
  end
  assert property (@(posedge aclk) disable iff (!rst_n || !core_up)
      port_xing_wr_valid && !xing_port_wr_ready |=> port_xing_wr_valid && $stable(
      port_xing_wr
  ))
  else $error("dmc port: write packet changed before it was taken");
  assert property (@(posedge aclk) disable iff (!rst_n)
      port_xing_wr_valid |-> port_xing_wr.channel == line_channel(
      port_xing_wr.addr
  ))
  else $error("dmc port: write packet with the wrong channel");

  // Returned B belongs to the oldest crossed write
  assert property (@(posedge aclk) disable iff (!rst_n)
      xing_port_b_valid && port_xing_b_ready && purge_open_q |->
      !order_empty && order_head.to_dram && (xing_port_b.id == order_head.id))
  else $error("dmc port: B from the core side does not match the oldest write");

  // Purge: request drops only on done, the port opens only after done falls
  assert property (@(posedge aclk) disable iff (!rst_n) $fell(
      port_disp_purge_req
  ) |-> $past(
      disp_port_purge_done
  ))
  else $error("dmc port: purge request dropped before done");
  assert property (@(posedge aclk) disable iff (!rst_n) $rose(
      purge_open_q
  ) |-> !port_disp_purge_req && !$past(
      disp_port_purge_done
  ))
  else $error("dmc port: port opened before the purge handshake ended");

  // Slot and order bookkeeping
  assert property (@(posedge aclk) disable iff (!rst_n)
      ((slot_head | slot_to_dram) & slot_free) == '0)
  else $error("dmc port: free read slot marked head or outstanding");
  assert property (@(posedge aclk) disable iff (!rst_n) $countones(
      slot_head
  ) == $countones(
      id_listed
  ))
  else $error("dmc port: read lists and their heads disagree");

  // Line register: its line has a read of its ID waiting, and it empties while the core is down
  assert property (@(posedge aclk) disable iff (!rst_n)
      line_held |-> id_listed[line_held_id] && (id_count[line_held_id] != '0))
  else $error("dmc port: line held for ID %0d with no read waiting", line_held_id);
  assert property (@(posedge aclk) disable iff (!rst_n) !core_up |=> !line_held)
  else $error("dmc port: line held after the core side went down");
  assert property (@(posedge aclk) disable iff (!rst_n)
      (order_to_dram <= order_count) && (order_stale <= order_to_dram))
  else $error("dmc port: write order counts inconsistent");

  // Reads in flight per ID and channel, from AR pushes and returned lines
  int unsigned flight_count[NumIds];
  int unsigned flight_chan[NumIds];
  int unsigned outstanding_sum;

  always @(posedge aclk) begin
    if (!rst_n || !core_up) begin
      for (int id = 0; id < NumIds; id++) begin
        flight_count[id] = 0;
      end
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (port_xing_ar_valid[chan] && xing_port_ar_ready[chan]) begin
          automatic int id = int'(port_xing_ar[chan].id);
          assert (flight_count[id] == 0 || flight_chan[id] == chan)
          else
            $error(
                "dmc port: read of ID %0d sent to channel %0d with reads in the other", id, chan
            );
          flight_count[id]++;
          flight_chan[id] = chan;
        end
      end
      if (line_taken) begin
        automatic int id = int'(xing_port_rd.id);
        assert (flight_count[id] != 0)
        else $error("dmc port: line of ID %0d with no read in flight", id);
        if (flight_count[id] != 0) begin
          flight_count[id]--;
        end
      end
    end
  end

  always_comb begin
    outstanding_sum = 0;
    for (int id = 0; id < NumIds; id++) begin
      outstanding_sum += int'(id_count[id]);
    end
  end

  assert property (@(posedge aclk) disable iff (!rst_n || !core_up) outstanding_sum == $countones(
      slot_to_dram
  ))
  else $error("dmc port: per-ID read counts disagree with the outstanding slots");

  // R: whole bursts of len + 1 beats in AR order per ID, each with its expected answer
  int unsigned read_beats_q[NumIds][$];
  logic [1:0] read_resp_q[NumIds][$];
  int unsigned r_beat;
  logic r_in_burst;
  logic [IdWidth-1:0] r_burst_id;

  always @(posedge aclk) begin
    if (!rst_n) begin
      for (int id = 0; id < NumIds; id++) begin
        read_beats_q[id].delete();
        read_resp_q[id].delete();
      end
      r_beat = 0;
      r_in_burst = 1'b0;
    end else begin
      if (r_handshake) begin
        automatic int id = int'(s_axi_rid);
        assert (!r_in_burst || (s_axi_rid == r_burst_id))
        else $error("dmc port: R bursts interleaved");
        if (read_beats_q[id].size() == 0) begin
          assert (0)
          else $error("dmc port: R beat of ID %0d with no read outstanding", id);
        end else begin
          r_beat++;
          assert ((read_resp_q[id][0] == RespOkay) ? (s_axi_rresp inside {RespOkay, RespSlvErr}) :
              (s_axi_rresp == read_resp_q[id][0]))
          else
            $error(
                "dmc port: R of ID %0d answered %0d, expected %0d",
                id,
                s_axi_rresp,
                read_resp_q[id][0]
            );
          assert (s_axi_rlast == (r_beat == read_beats_q[id][0]))
          else
            $error("dmc port: RLAST of ID %0d at beat %0d of %0d", id, r_beat, read_beats_q[id][0]);
          if (s_axi_rlast || r_beat == read_beats_q[id][0]) begin
            void'(read_beats_q[id].pop_front());
            void'(read_resp_q[id].pop_front());
            r_beat = 0;
          end
        end
        r_in_burst = !s_axi_rlast;
        r_burst_id = s_axi_rid;
      end
      if (ar_handshake) begin
        read_beats_q[s_axi_arid].push_back(int'(s_axi_arlen) + 1);
        read_resp_q[s_axi_arid].push_back(
            expected_resp(
            s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, cfg_window_base, cfg_row17));
      end
    end
  end

  // B: one per write burst in W order, each with its expected answer
  logic [IdWidth-1:0] write_id_q[$];
  logic [1:0] write_resp_q[$];
  int unsigned w_left_q[$];
  int unsigned w_beat;

  always @(posedge aclk) begin
    if (!rst_n) begin
      write_id_q.delete();
      write_resp_q.delete();
      w_left_q.delete();
      w_beat = 0;
    end else begin
      if (b_handshake) begin
        if (write_id_q.size() == 0) begin
          assert (0)
          else $error("dmc port: B with no write outstanding");
        end else begin
          assert (s_axi_bid == write_id_q[0])
          else $error("dmc port: B for ID %0d, expected ID %0d", s_axi_bid, write_id_q[0]);
          assert ((write_resp_q[0] == RespOkay) ? (s_axi_bresp inside {RespOkay, RespSlvErr}) :
              (s_axi_bresp == write_resp_q[0]))
          else $error("dmc port: B answered %0d, expected %0d", s_axi_bresp, write_resp_q[0]);
          void'(write_id_q.pop_front());
          void'(write_resp_q.pop_front());
        end
      end
      if (w_handshake) begin
        assert (w_left_q.size() != 0)
        else $error("dmc port: W beat taken before its AW");
        if (w_left_q.size() != 0) begin
          w_beat++;
          assert (s_axi_wlast == (w_beat == w_left_q[0]))
          else $error("dmc port: master's WLAST at beat %0d of %0d", w_beat, w_left_q[0]);
          if (w_beat == w_left_q[0]) begin
            void'(w_left_q.pop_front());
            w_beat = 0;
          end
        end
      end
      if (aw_handshake) begin
        write_id_q.push_back(s_axi_awid);
        write_resp_q.push_back(
            expected_resp(
            s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, cfg_window_base, cfg_row17));
        w_left_q.push_back(int'(s_axi_awlen) + 1);
      end
    end
  end

endmodule
// verilator lint_on SYNCASYNCNET
