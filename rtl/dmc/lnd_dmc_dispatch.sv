// DRAM controller dispatcher

module lnd_dmc_dispatch
  import lnd_dmc_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         cfg_row17,
    // Port crossings
    input  logic      [   NumPorts-1:0][NumChannels-1:0] xing_disp_ar_valid,
    input  ar_req_t   [   NumPorts-1:0][NumChannels-1:0] xing_disp_ar,
    output logic      [   NumPorts-1:0][NumChannels-1:0] disp_xing_ar_ready,
    input  logic      [   NumPorts-1:0]                  xing_disp_wr_valid,
    input  wr_pkt_t   [   NumPorts-1:0]                  xing_disp_wr,
    output logic      [   NumPorts-1:0]                  disp_xing_wr_ready,
    output logic      [   NumPorts-1:0]                  disp_xing_rd_valid,
    output rd_line_t  [   NumPorts-1:0]                  disp_xing_rd,
    input  logic      [   NumPorts-1:0]                  xing_disp_rd_ready,
    output logic      [   NumPorts-1:0]                  disp_xing_b_valid,
    output wr_resp_t  [   NumPorts-1:0]                  disp_xing_b,
    input  logic      [   NumPorts-1:0]                  xing_disp_b_ready,
    // Purge after a port reset
    input  logic      [   NumPorts-1:0]                  port_disp_purge_req,
    output logic      [   NumPorts-1:0]                  disp_port_purge_done,
    // Channel queues
    output logic      [NumChannels-1:0]                  disp_queue_rd_valid,
    output rd_entry_t [NumChannels-1:0]                  disp_queue_rd,
    input  logic      [NumChannels-1:0]                  queue_disp_rd_ready,
    output logic      [NumChannels-1:0]                  disp_queue_wr_valid,
    output wr_entry_t [NumChannels-1:0]                  disp_queue_wr,
    output wdb_line_t [NumChannels-1:0]                  disp_queue_wdb,
    input  logic      [NumChannels-1:0]                  queue_disp_wr_ready,
    // Channel status and returned lines
    input  logic      [NumChannels-1:0]                  dfi_stopped,
    input  logic      [NumChannels-1:0]                  dfi_disp_ret_valid,
    input  ret_line_t [NumChannels-1:0]                  dfi_disp_ret,
    output logic                                         disp_seq_pending
);

  localparam int HalfStrbBits = LineBytes / 2;

  typedef logic [ReturnCountWidth-1:0] reserved_t;
  typedef logic [HalfStrbBits-1:0] half_strb_t;

  // Read stage of each channel
  logic      [NumChannels-1:0][   NumPorts-1:0]                       rd_req;
  logic      [NumChannels-1:0][   NumPorts-1:0]                       rd_gnt;
  logic      [NumChannels-1:0][   NumPorts-1:0]                       rd_take;
  logic      [NumChannels-1:0]                                        rd_stage_free;
  logic      [NumChannels-1:0]                                        rd_stage_valid_q;
  rd_entry_t [NumChannels-1:0]                                        rd_stage_q;
  rd_entry_t [NumChannels-1:0]                                        rd_stage_next;

  // Write stage of each channel
  logic      [NumChannels-1:0][   NumPorts-1:0]                       wr_req;
  logic      [NumChannels-1:0][   NumPorts-1:0]                       wr_gnt;
  logic      [NumChannels-1:0][   NumPorts-1:0]                       wr_take;
  logic      [NumChannels-1:0]                                        wr_stage_free;
  logic      [NumChannels-1:0]                                        wr_stage_valid_q;
  wr_entry_t [NumChannels-1:0]                                        wr_stage_q;
  wdb_line_t [NumChannels-1:0]                                        wr_stage_wdb_q;
  wr_entry_t [NumChannels-1:0]                                        wr_stage_next;
  wdb_line_t [NumChannels-1:0]                                        wr_stage_wdb_next;
  logic      [NumChannels-1:0]                                        wr_stage_b_ok;
  logic      [NumChannels-1:0]                                        wr_stage_move;

  // Write heads of the ports
  logic      [   NumPorts-1:0]                                        wr_pending;
  logic      [   NumPorts-1:0]                                        wr_b_ok;
  logic      [   NumPorts-1:0]                                        wr_no_line;
  logic      [   NumPorts-1:0]                                        wr_direct;
  logic      [   NumPorts-1:0]                                        b_from_stage;
  wr_resp_t  [   NumPorts-1:0]                                        b_resp;

  // Return buffer lines reserved per port and channel
  reserved_t [   NumPorts-1:0][NumChannels-1:0]                       reserved_q;
  logic      [   NumPorts-1:0][NumChannels-1:0]                       room_q;
  logic      [   NumPorts-1:0][NumChannels-1:0]                       pop;
  logic      [   NumPorts-1:0][NumChannels-1:0]                       ret_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The buffer fill levels are read only by the bound checker
  logic      [   NumPorts-1:0][NumChannels-1:0][ReturnCountWidth-1:0] ret_count;
  // verilator lint_on UNUSEDSIGNAL
  logic      [   NumPorts-1:0]                                        purge_done_q;
  logic                                                               pending_q;

  function automatic port_idx_t encode_port(logic [NumPorts-1:0] onehot);
    port_idx_t port;
    port = '0;
    for (int index = 0; index < NumPorts; index++) begin
      if (onehot[index]) begin
        port = port | port_idx_t'(index);
      end
    end
    return port;
  endfunction

  // Strobe summary of one half of a line
  function automatic half_kind_t half_kind(half_strb_t strb);
    if (&strb) begin
      return HalfFull;
    end else if (|strb) begin
      return HalfPartial;
    end
    return HalfNone;
  endfunction

  // Reads: round-robin over the ports whose head has a free line in its return buffer. A read
  // reserves its line here, so that every queued read can issue and no other request waits
  // for a port that takes no read data.
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_rd
    assign rd_stage_free[chan] = !rd_stage_valid_q[chan] || queue_disp_rd_ready[chan];

    for (genvar port = 0; port < NumPorts; port++) begin : g_req
      assign rd_req[chan][port] = xing_disp_ar_valid[port][chan] && room_q[port][chan];
      assign rd_take[chan][port] = rd_gnt[chan][port] && rd_stage_free[chan];
      assign disp_xing_ar_ready[port][chan] = rd_take[chan][port];
    end

    lnd_arb_rr #(
        .NumReq(NumPorts)
    ) u_rd_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (rd_req[chan]),
        .advance(rd_stage_free[chan]),
        .gnt    (rd_gnt[chan])
    );

    // Map the granted head
    always_comb begin
      rd_stage_next[chan] = '0;
      for (int port = 0; port < NumPorts; port++) begin
        if (rd_gnt[chan][port]) begin
          rd_stage_next[chan].id  = xing_disp_ar[port][chan].id;
          rd_stage_next[chan].loc = line_loc(xing_disp_ar[port][chan].addr, cfg_row17);
        end
      end
      rd_stage_next[chan].port = encode_port(rd_gnt[chan]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_stage_valid_q <= '0;
      rd_stage_q       <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (rd_stage_free[chan]) begin
          rd_stage_valid_q[chan] <= |rd_take[chan];
        end
        if (|rd_take[chan]) begin
          rd_stage_q[chan] <= rd_stage_next[chan];
        end
      end
    end
  end

  // Writes: a port has one write in the stages at a time, which keeps its B in write order and
  // lets the B crossing's room be checked when the write is taken
  always_comb begin
    wr_pending = '0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (wr_stage_valid_q[chan]) begin
        wr_pending[wr_stage_q[chan].port] = 1'b1;
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      wr_b_ok[port] = !wr_pending[port] && (xing_disp_b_ready[port] || port_disp_purge_req[port]);
      wr_no_line[port] = dfi_stopped[xing_disp_wr[port].channel] || !(|xing_disp_wr[port].strb);
      wr_direct[port] = xing_disp_wr_valid[port] && wr_b_ok[port] && wr_no_line[port];
    end
  end

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_wr
    assign wr_stage_free[chan] = !wr_stage_valid_q[chan] || wr_stage_move[chan];

    for (genvar port = 0; port < NumPorts; port++) begin : g_req
      assign wr_req[chan][port] = xing_disp_wr_valid[port] && wr_b_ok[port] &&
          !wr_no_line[port] && (xing_disp_wr[port].channel == chan_idx_t'(chan));
      assign wr_take[chan][port] = wr_gnt[chan][port] && wr_stage_free[chan];
    end

    lnd_arb_rr #(
        .NumReq(NumPorts)
    ) u_wr_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (wr_req[chan]),
        .advance(wr_stage_free[chan]),
        .gnt    (wr_gnt[chan])
    );

    // Map the granted head and summarize its strobes
    always_comb begin
      wr_stage_next[chan] = '0;
      wr_stage_wdb_next[chan] = '0;
      for (int port = 0; port < NumPorts; port++) begin
        if (wr_gnt[chan][port]) begin
          wr_stage_next[chan].id = xing_disp_wr[port].id;
          wr_stage_next[chan].loc = line_loc(xing_disp_wr[port].addr, cfg_row17);
          wr_stage_wdb_next[chan].strb = xing_disp_wr[port].strb;
          wr_stage_wdb_next[chan].data = xing_disp_wr[port].data;
        end
      end
      wr_stage_next[chan].port = encode_port(wr_gnt[chan]);
      for (int half = 0; half < 2; half++) begin
        wr_stage_next[chan].halves[half] =
            half_kind(wr_stage_wdb_next[chan].strb[half*HalfStrbBits+:HalfStrbBits]);
      end
    end

    // A write enters the queue when its B can go; the room was there when it was taken
    assign wr_stage_b_ok[chan] = xing_disp_b_ready[wr_stage_q[chan].port] ||
        port_disp_purge_req[wr_stage_q[chan].port];

    // Answer a staged write of a stopped channel SLVERR instead. The queue frees no slot
    // until recovery, and the port's later writes would wait behind it.
    assign wr_stage_move[chan] = wr_stage_valid_q[chan] && wr_stage_b_ok[chan] &&
        (queue_disp_wr_ready[chan] || dfi_stopped[chan]);
    assign disp_queue_wr_valid[chan] = wr_stage_valid_q[chan] && wr_stage_b_ok[chan] &&
        !dfi_stopped[chan];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_stage_valid_q <= '0;
      wr_stage_q       <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (wr_stage_free[chan]) begin
          wr_stage_valid_q[chan] <= |wr_take[chan];
        end
        if (|wr_take[chan]) begin
          wr_stage_q[chan] <= wr_stage_next[chan];
        end
      end
    end
  end

  // Write data is not reset
  always_ff @(posedge clk) begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (|wr_take[chan]) begin
        wr_stage_wdb_q[chan] <= wr_stage_wdb_next[chan];
      end
    end
  end

  // Pop the write heads
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      disp_xing_wr_ready[port] = wr_direct[port];
      for (int chan = 0; chan < NumChannels; chan++) begin
        disp_xing_wr_ready[port] = disp_xing_wr_ready[port] || wr_take[chan][port];
      end
    end
  end

  // Early B as a write leaves its stage, SLVERR for a stopped channel, OKAY for no strobes
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      b_from_stage[port] = 1'b0;
      b_resp[port].id = xing_disp_wr[port].id;
      b_resp[port].resp = dfi_stopped[xing_disp_wr[port].channel] ? RespSlvErr : RespOkay;
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (wr_stage_move[chan] && (wr_stage_q[chan].port == port_idx_t'(port))) begin
          b_from_stage[port] = 1'b1;
          b_resp[port].id = wr_stage_q[chan].id;
          b_resp[port].resp = dfi_stopped[chan] ? RespSlvErr : RespOkay;
        end
      end
      disp_xing_b_valid[port] = (b_from_stage[port] || wr_direct[port]) &&
          !port_disp_purge_req[port];
    end
  end

  assign disp_xing_b = b_resp;

  // Route returned lines to their port
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        ret_valid[port][chan] = dfi_disp_ret_valid[chan] &&
            (dfi_disp_ret[chan].port == port_idx_t'(port));
      end
    end
  end

  // Count reserved lines from the take to the pop of the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      room_q <= '1;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        for (int chan = 0; chan < NumChannels; chan++) begin
          automatic reserved_t reserved = reserved_q[port][chan];
          if (rd_take[chan][port] && !pop[port][chan]) begin
            reserved = reserved + 1'b1;
          end else if (!rd_take[chan][port] && pop[port][chan]) begin
            reserved = reserved - 1'b1;
          end
          reserved_q[port][chan] <= reserved;
          room_q[port][chan]     <= reserved < reserved_t'(ReturnSlots);
        end
      end
    end
  end

  // Return buffers and the read crossing of each port
  for (genvar port = 0; port < NumPorts; port++) begin : g_ret
    rd_line_t [NumChannels-1:0] ret_line;

    for (genvar chan = 0; chan < NumChannels; chan++) begin : g_line
      assign ret_line[chan] = dfi_disp_ret[chan].line;
    end

    lnd_dmc_dispatch_ret u_ret (
        .clk      (clk),
        .rst_n    (rst_n),
        .purge    (port_disp_purge_req[port]),
        .ret_valid(ret_valid[port]),
        .ret_line (ret_line),
        .rd_valid (disp_xing_rd_valid[port]),
        .rd_line  (disp_xing_rd[port]),
        .rd_ready (xing_disp_rd_ready[port]),
        .pop      (pop[port]),
        .count    (ret_count[port])
    );
  end

  // Purge is done when nothing of the port is left on the core side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_done_q <= '0;
      pending_q    <= 1'b0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        purge_done_q[port] <= port_disp_purge_req[port] && (reserved_q[port] == '0) &&
            !(|xing_disp_ar_valid[port]) && !xing_disp_wr_valid[port] && !wr_pending[port];
      end
      pending_q <= (|xing_disp_ar_valid) || (|xing_disp_wr_valid) || (|rd_stage_valid_q) ||
          (|wr_stage_valid_q);
    end
  end

  assign disp_queue_rd_valid  = rd_stage_valid_q;
  assign disp_queue_rd        = rd_stage_q;
  assign disp_queue_wr        = wr_stage_q;
  assign disp_queue_wdb       = wr_stage_wdb_q;
  assign disp_port_purge_done = purge_done_q;
  assign disp_seq_pending     = pending_q;

endmodule
