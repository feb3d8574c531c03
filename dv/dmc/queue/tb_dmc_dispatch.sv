// Dispatcher unit testbench

module tb_dmc_dispatch;
  import lnd_dmc_pkg::*;

  parameter int CyclesPerPhase = 4000;

  localparam int ArDepth = 8;
  localparam int WrDepth = 4;
  localparam int BDepth = 8;
  localparam int StopAnswerCycles = 100;

  // A read the model follows from its crossing to its line
  typedef struct {
    port_idx_t port;
    axi_id_t   id;
    dram_loc_t loc;
  } rd_req_t;

  typedef struct {
    port_idx_t port;
    rd_line_t line;
    int due;
  } ret_job_t;

  // A write the model follows from its crossing to its B
  typedef struct {
    port_idx_t port;
    wr_entry_t entry;
    wdb_line_t wdb;
  } wr_req_t;

  logic clk;
  logic rst_n;
  logic cfg_row17;
  logic [NumPorts-1:0][NumChannels-1:0] xing_disp_ar_valid;
  ar_req_t [NumPorts-1:0][NumChannels-1:0] xing_disp_ar;
  logic [NumPorts-1:0][NumChannels-1:0] disp_xing_ar_ready;
  logic [NumPorts-1:0] xing_disp_wr_valid;
  wr_pkt_t [NumPorts-1:0] xing_disp_wr;
  logic [NumPorts-1:0] disp_xing_wr_ready;
  logic [NumPorts-1:0] disp_xing_rd_valid;
  rd_line_t [NumPorts-1:0] disp_xing_rd;
  logic [NumPorts-1:0] xing_disp_rd_ready;
  logic [NumPorts-1:0] disp_xing_b_valid;
  wr_resp_t [NumPorts-1:0] disp_xing_b;
  logic [NumPorts-1:0] xing_disp_b_ready;
  logic [NumPorts-1:0] port_disp_purge_req;
  logic [NumPorts-1:0] disp_port_purge_done;
  logic [NumChannels-1:0] disp_queue_rd_valid;
  rd_entry_t [NumChannels-1:0] disp_queue_rd;
  logic [NumChannels-1:0] queue_disp_rd_ready;
  logic [NumChannels-1:0] disp_queue_wr_valid;
  wr_entry_t [NumChannels-1:0] disp_queue_wr;
  wdb_line_t [NumChannels-1:0] disp_queue_wdb;
  logic [NumChannels-1:0] queue_disp_wr_ready;
  logic [NumChannels-1:0] dfi_stopped;
  logic [NumChannels-1:0] dfi_disp_ret_valid;
  ret_line_t [NumChannels-1:0] dfi_disp_ret;
  logic disp_seq_pending;

  lnd_dmc_dispatch u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_row17           (cfg_row17),
      .xing_disp_ar_valid  (xing_disp_ar_valid),
      .xing_disp_ar        (xing_disp_ar),
      .disp_xing_ar_ready  (disp_xing_ar_ready),
      .xing_disp_wr_valid  (xing_disp_wr_valid),
      .xing_disp_wr        (xing_disp_wr),
      .disp_xing_wr_ready  (disp_xing_wr_ready),
      .disp_xing_rd_valid  (disp_xing_rd_valid),
      .disp_xing_rd        (disp_xing_rd),
      .xing_disp_rd_ready  (xing_disp_rd_ready),
      .disp_xing_b_valid   (disp_xing_b_valid),
      .disp_xing_b         (disp_xing_b),
      .xing_disp_b_ready   (xing_disp_b_ready),
      .port_disp_purge_req (port_disp_purge_req),
      .disp_port_purge_done(disp_port_purge_done),
      .disp_queue_rd_valid (disp_queue_rd_valid),
      .disp_queue_rd       (disp_queue_rd),
      .queue_disp_rd_ready (queue_disp_rd_ready),
      .disp_queue_wr_valid (disp_queue_wr_valid),
      .disp_queue_wr       (disp_queue_wr),
      .disp_queue_wdb      (disp_queue_wdb),
      .queue_disp_wr_ready (queue_disp_wr_ready),
      .dfi_stopped         (dfi_stopped),
      .dfi_disp_ret_valid  (dfi_disp_ret_valid),
      .dfi_disp_ret        (dfi_disp_ret),
      .disp_seq_pending    (disp_seq_pending)
  );

  int passed;
  int failed;
  int cycle;

  // Crossing contents and the model's requests in flight
  ar_req_t ar_fifo[NumPorts][NumChannels][$];
  wr_pkt_t wr_fifo[NumPorts][$];
  rd_req_t rd_staged[NumChannels][$];
  rd_req_t rd_queued[NumChannels][$];
  ret_job_t ret_jobs[NumChannels][$];
  rd_line_t line_expect[NumPorts][NumChannels][$];
  wr_req_t wr_staged[NumChannels][$];
  wr_resp_t b_expect[NumPorts][$];
  int reserved[NumPorts][NumChannels];
  int b_fill[NumPorts];

  // Knobs of the current phase
  int ar_rate;
  int wr_rate;
  int zero_strb_rate;
  int queue_ready_rate[NumChannels];
  int issue_rate;
  int rd_ready_rate;
  int b_drain_rate;
  bit hold_rready[NumPorts];
  bit feed_off[NumPorts];
  bit hold_b[NumPorts];

  // Run totals
  int reads_queued[NumPorts][NumChannels];
  int writes_queued;
  int writes_queued_by[NumPorts];
  int lines_out;
  int lines_dropped;
  int b_okay;
  int b_slverr;
  int b_no_line;
  int stage_slverr;
  int room_reached;
  int purges;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Address map as the specification gives it, on byte address bits
  function automatic chan_idx_t map_channel(logic [AddrWidth-1:0] addr);
    return addr[6] ^ addr[12] ^ addr[17] ^ addr[22];
  endfunction

  function automatic dram_loc_t map_loc(logic [AddrWidth-1:0] addr, logic row17);
    dram_loc_t loc;
    loc.col  = addr[11:7];
    loc.row  = row17 ? addr[31:15] : {1'b0, addr[30:15]};
    loc.bank = addr[14:12] ^ loc.row[2:0];
    return loc;
  endfunction

  function automatic half_kind_t half_of(logic [31:0] strb);
    if (strb == '1) begin
      return HalfFull;
    end
    return (strb == '0) ? HalfNone : HalfPartial;
  endfunction

  // Random line address of a channel, over a small region so that lines meet
  function automatic line_addr_t random_line(chan_idx_t chan);
    logic [AddrWidth-1:0] addr;
    addr = AddrWidth'({$urandom, $urandom});
    addr[AddrWidth-1:33] = '0;
    addr[5:0] = '0;
    if (map_channel(addr) != chan) begin
      addr[6] = !addr[6];
    end
    return addr[AddrWidth-1:LineOffsetBits];
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    xing_disp_ar_valid = '0;
    xing_disp_ar = '0;
    xing_disp_wr_valid = '0;
    xing_disp_wr = '0;
    xing_disp_rd_ready = '0;
    xing_disp_b_ready = '0;
    port_disp_purge_req = '0;
    queue_disp_rd_ready = '0;
    queue_disp_wr_ready = '0;
    dfi_stopped = '0;
    dfi_disp_ret_valid = '0;
    dfi_disp_ret = '0;
    for (int port = 0; port < NumPorts; port++) begin
      wr_fifo[port].delete();
      b_expect[port].delete();
      b_fill[port] = 0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        ar_fifo[port][chan].delete();
        line_expect[port][chan].delete();
        reserved[port][chan] = 0;
      end
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      rd_staged[chan].delete();
      rd_queued[chan].delete();
      ret_jobs[chan].delete();
      wr_staged[chan].delete();
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // New requests into the crossings
  task automatic feed();
    wr_pkt_t pkt;
    ar_req_t ar;
    for (int port = 0; port < NumPorts; port++) begin
      if (feed_off[port]) begin
        continue;
      end
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (ar_fifo[port][chan].size() < ArDepth && chance(ar_rate)) begin
          ar.id   = axi_id_t'(between(0, 7));
          ar.addr = random_line(chan_idx_t'(chan));
          ar_fifo[port][chan].push_back(ar);
        end
      end
      if (wr_fifo[port].size() < WrDepth && chance(wr_rate)) begin
        pkt.id = axi_id_t'(between(0, 7));
        pkt.channel = chan_idx_t'(between(0, 1));
        pkt.addr = random_line(pkt.channel);
        for (int word = 0; word < LineBits / 32; word++) begin
          pkt.data[word*32+:32] = $urandom;
        end
        for (int half = 0; half < 2; half++) begin
          case ($urandom % 3)
            0: pkt.strb[half*32+:32] = '1;
            1: pkt.strb[half*32+:32] = '0;
            default: pkt.strb[half*32+:32] = $urandom;
          endcase
        end
        if (chance(zero_strb_rate)) begin
          pkt.strb = '0;
        end else if (pkt.strb == '0) begin
          pkt.strb = '1;
        end
        wr_fifo[port].push_back(pkt);
      end
    end
  endtask

  // Drive the crossing heads and the far sides
  task automatic drive();
    for (int port = 0; port < NumPorts; port++) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        xing_disp_ar_valid[port][chan] = ar_fifo[port][chan].size() != 0;
        xing_disp_ar[port][chan] = (ar_fifo[port][chan].size() != 0) ? ar_fifo[port][chan][0] : '0;
      end
      xing_disp_wr_valid[port] = wr_fifo[port].size() != 0;
      xing_disp_wr[port] = (wr_fifo[port].size() != 0) ? wr_fifo[port][0] : '0;
      xing_disp_rd_ready[port] = !hold_rready[port] && chance(rd_ready_rate);
      if (b_fill[port] != 0 && !hold_b[port] && chance(b_drain_rate)) begin
        b_fill[port]--;
      end
      xing_disp_b_ready[port] = b_fill[port] < BDepth;
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      queue_disp_rd_ready[chan] = chance(queue_ready_rate[chan]);
      queue_disp_wr_ready[chan] = chance(queue_ready_rate[chan]);
    end
  endtask

  // Scheduler and DFI stand-ins: issue any queued read, whatever its port, and return its line
  task automatic drive_channels();
    int pick;
    rd_req_t read;
    ret_job_t job;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (rd_queued[chan].size() != 0 && chance(issue_rate)) begin
        pick = between(0, rd_queued[chan].size() - 1);
        read = rd_queued[chan][pick];
        rd_queued[chan].delete(pick);
        job.port = read.port;
        job.line.id = read.id;
        job.line.resp = chance(10) ? RespSlvErr : RespOkay;
        for (int word = 0; word < LineBits / 32; word++) begin
          job.line.data[word*32+:32] = $urandom;
        end
        job.due = cycle + between(4, 20);
        ret_jobs[chan].push_back(job);
      end
      dfi_disp_ret_valid[chan] = 1'b0;
      if (ret_jobs[chan].size() != 0 && ret_jobs[chan][0].due <= cycle) begin
        job = ret_jobs[chan].pop_front();
        dfi_disp_ret_valid[chan] = 1'b1;
        dfi_disp_ret[chan].port = job.port;
        dfi_disp_ret[chan].line = job.line;
        line_expect[job.port][chan].push_back(job.line);
      end
    end
  endtask

  // Channel of the line that waits at a port's read crossing, -1 if none
  function automatic int waiting_line_chan(int port);
    if (!disp_xing_rd_valid[port]) begin
      return -1;
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (line_expect[port][chan].size() != 0 && line_expect[port][chan][0] == disp_xing_rd[port]
          ) begin
        return chan;
      end
    end
    return -1;
  endfunction

  // Handshakes of one clock, taken after the inputs have settled
  task automatic observe();
    rd_req_t read;
    wr_req_t write;
    wr_pkt_t pkt;
    bit queued_b[NumPorts];
    bit found;
    int held;

    // Reads leave their crossing in order and reach the queue of their channel in order
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (disp_queue_rd_valid[chan] && queue_disp_rd_ready[chan]) begin
        check(rd_staged[chan].size() != 0, "read reached a queue that nothing was sent to");
        if (rd_staged[chan].size() != 0) begin
          read = rd_staged[chan].pop_front();
          check(
              disp_queue_rd[chan].port == read.port && disp_queue_rd[chan].id == read.id &&
                disp_queue_rd[chan].loc == read.loc,
              $sformatf("channel %0d read entry wrong or out of order", chan));
          rd_queued[chan].push_back(read);
          reads_queued[read.port][chan]++;
        end
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (xing_disp_ar_valid[port][chan] && disp_xing_ar_ready[port][chan]) begin
          read.port = port_idx_t'(port);
          read.id   = ar_fifo[port][chan][0].id;
          read.loc  = map_loc({ar_fifo[port][chan][0].addr, 6'b0}, cfg_row17);
          void'(ar_fifo[port][chan].pop_front());
          rd_staged[chan].push_back(read);

          // A line popped from the buffer and waiting at the crossing no longer counts
          held = reserved[port][chan] - int'(waiting_line_chan(port) == chan);
          check(held < ReturnSlots, $sformatf(
                "port %0d read taken with %0d lines of channel %0d reserved", port, held, chan));
          room_reached += int'(held == ReturnSlots - 1);
          reserved[port][chan]++;
        end
        check(!disp_xing_ar_ready[port][chan] || xing_disp_ar_valid[port][chan],
              "read crossing popped while empty");
      end
    end

    // Writes into the queues, each with its B in the same clock
    for (int port = 0; port < NumPorts; port++) begin
      queued_b[port] = 1'b0;
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (disp_queue_wr_valid[chan] && queue_disp_wr_ready[chan]) begin
        check(wr_staged[chan].size() != 0, "write reached a queue that nothing was sent to");
        check(!dfi_stopped[chan], $sformatf("channel %0d write queued while stopped", chan));
        if (wr_staged[chan].size() != 0) begin
          write = wr_staged[chan].pop_front();
          check(disp_queue_wr[chan] == write.entry && disp_queue_wdb[chan] == write.wdb, $sformatf(
                "channel %0d write entry or data wrong", chan));
          queued_b[write.port] = !port_disp_purge_req[write.port];
          writes_queued++;
          writes_queued_by[write.port]++;
        end
      end else if (wr_staged[chan].size() != 0 && dfi_stopped[chan]) begin
        // Expect SLVERR for a staged write of a stopped channel once its B can go
        write = wr_staged[chan][0];
        check(!disp_queue_wr_valid[chan], $sformatf(
              "channel %0d offers a staged write to the queue while stopped", chan));
        if (xing_disp_b_ready[write.port] || port_disp_purge_req[write.port]) begin
          void'(wr_staged[chan].pop_front());
          check(b_expect[write.port].size() == 1, $sformatf(
                "port %0d has %0d B answers open with a write staged",
                write.port,
                b_expect[write.port].size()
                ));
          if (b_expect[write.port].size() != 0) begin
            b_expect[write.port][$].resp = RespSlvErr;
          end
          queued_b[write.port] = !port_disp_purge_req[write.port];
          b_slverr++;
          stage_slverr++;
        end
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      if (xing_disp_wr_valid[port] && disp_xing_wr_ready[port]) begin
        pkt = wr_fifo[port].pop_front();
        if (dfi_stopped[pkt.channel]) begin
          b_expect[port].push_back('{id: pkt.id, resp: RespSlvErr});
          check(disp_xing_b_valid[port] && disp_xing_b[port] == b_expect[port][$], $sformatf(
                "port %0d write to a stopped channel not answered SLVERR", port));
          b_slverr++;
        end else if (pkt.strb == '0) begin
          b_expect[port].push_back('{id: pkt.id, resp: RespOkay});
          check(disp_xing_b_valid[port] && disp_xing_b[port] == b_expect[port][$], $sformatf(
                "port %0d write without strobes not answered at once", port));
          b_no_line++;
        end else begin
          write.port = port_idx_t'(port);
          write.entry.port = port_idx_t'(port);
          write.entry.id = pkt.id;
          write.entry.loc = map_loc({pkt.addr, 6'b0}, cfg_row17);
          write.entry.halves[0] = half_of(pkt.strb[31:0]);
          write.entry.halves[1] = half_of(pkt.strb[63:32]);
          write.wdb.strb = pkt.strb;
          write.wdb.data = pkt.data;
          wr_staged[pkt.channel].push_back(write);
          b_expect[port].push_back('{id: pkt.id, resp: RespOkay});
        end
      end
      if (disp_xing_b_valid[port]) begin
        check(xing_disp_b_ready[port], $sformatf("port %0d B pushed into a full crossing", port));
        check(b_expect[port].size() != 0 && disp_xing_b[port] == b_expect[port][0], $sformatf(
              "port %0d B wrong or out of write order", port));
        if (b_expect[port].size() != 0) begin
          b_okay += int'(b_expect[port][0].resp == RespOkay);
          void'(b_expect[port].pop_front());
        end
        b_fill[port]++;
      end
      if (queued_b[port]) begin
        check(disp_xing_b_valid[port], $sformatf(
              "port %0d write left its stage without its B in the same clock", port));
      end
    end

    // Lines into each port's read crossing, in the order of each channel
    for (int port = 0; port < NumPorts; port++) begin
      if (disp_xing_rd_valid[port] && xing_disp_rd_ready[port]) begin
        found = 1'b0;
        for (int chan = 0; chan < NumChannels; chan++) begin
          if (!found && line_expect[port][chan].size() != 0 &&
              line_expect[port][chan][0] == disp_xing_rd[port]) begin
            void'(line_expect[port][chan].pop_front());
            reserved[port][chan]--;
            found = 1'b1;
          end
        end
        check(found, $sformatf("port %0d line not the next one of either channel", port));
        check(!port_disp_purge_req[port], $sformatf("port %0d line sent while purging", port));
        lines_out++;
      end
    end
  endtask

  task automatic step();
    drive();
    drive_channels();
    #1;
    observe();
    @(negedge clk);
    cycle++;
    feed();
  endtask

  task automatic run_phase(string name, int cycles);
    $display("tb_dmc_dispatch: %s, %0d cycles", name, cycles);
    repeat (cycles) begin
      step();
    end
  endtask

  // Stop new requests and let everything come out
  task automatic drain(string name);
    int limit;
    bit busy;
    $display("tb_dmc_dispatch: drain after %s", name);
    for (int port = 0; port < NumPorts; port++) begin
      feed_off[port] = 1'b1;
      hold_rready[port] = 1'b0;
    end
    queue_ready_rate = '{80, 80};
    issue_rate = 80;
    rd_ready_rate = 80;
    b_drain_rate = 80;
    limit = 20000;
    do begin
      step();
      limit--;
      busy = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        busy |= wr_fifo[port].size() != 0 || b_expect[port].size() != 0;
        for (int chan = 0; chan < NumChannels; chan++) begin
          busy |= ar_fifo[port][chan].size() != 0 || line_expect[port][chan].size() != 0 ||
              reserved[port][chan] != 0;
        end
      end
      for (int chan = 0; chan < NumChannels; chan++) begin
        busy |= rd_staged[chan].size() != 0 || rd_queued[chan].size() != 0 ||
            ret_jobs[chan].size() != 0 || wr_staged[chan].size() != 0;
      end
    end while (busy && limit > 0);
    repeat (4) begin
      step();
    end
    check(limit > 0, $sformatf("dispatcher did not drain after %s", name));
    check(!disp_seq_pending, $sformatf("pending still high after %s", name));
    for (int port = 0; port < NumPorts; port++) begin
      feed_off[port] = 1'b0;
    end
  endtask

  task automatic set_rates(int ar_pct, int wr_pct, int queue_pct, int issue_pct, int rd_pct,
                           int b_pct);
    ar_rate = ar_pct;
    wr_rate = wr_pct;
    queue_ready_rate = '{queue_pct, queue_pct};
    issue_rate = issue_pct;
    rd_ready_rate = rd_pct;
    b_drain_rate = b_pct;
  endtask

  // Purge one port after its requests have all been taken
  task automatic purge_port(int port);
    int limit;
    $display("tb_dmc_dispatch: purge of port %0d", port);
    feed_off[port] = 1'b1;
    limit = 5000;
    while ((wr_fifo[port].size() != 0 || b_expect[port].size() != 0 ||
            ar_fifo[port][0].size() != 0 || ar_fifo[port][1].size() != 0) && limit > 0) begin
      step();
      limit--;
    end
    check(limit > 0, $sformatf("port %0d did not empty its crossings", port));
    rd_ready_rate = 0;
    repeat (20) begin
      step();
    end
    // The read crossing takes nothing during the purge, as while it is in reset
    port_disp_purge_req[port] = 1'b1;
    limit = 5000;
    while (!disp_port_purge_done[port] && limit > 0) begin
      step();
      limit--;
    end
    rd_ready_rate = 70;
    check(limit > 0, $sformatf("purge of port %0d never done", port));
    for (int chan = 0; chan < NumChannels; chan++) begin
      check(reserved[port][chan] == line_expect[port][chan].size(), $sformatf(
            "purge of port %0d done with channel %0d reads left", port, chan));
      lines_dropped += line_expect[port][chan].size();
      reserved[port][chan] = 0;
      line_expect[port][chan].delete();
      for (int job = 0; job < ret_jobs[chan].size(); job++) begin
        check(ret_jobs[chan][job].port != port_idx_t'(port), $sformatf(
              "purge of port %0d done before its lines returned", port));
      end
    end
    port_disp_purge_req[port] = 1'b0;
    repeat (3) begin
      step();
    end
    check(!disp_port_purge_done[port], $sformatf("purge done of port %0d stuck high", port));
    feed_off[port] = 1'b0;
    purges++;
  endtask

  // A write waits in the stage of a full channel when the channel stops
  task automatic stop_full_channel(int port);
    wr_pkt_t pkt;
    int limit;
    int slverr_before;
    $display("tb_dmc_dispatch: channel 0 stops with its queue full and port %0d staged", port);
    for (int other = 0; other < NumPorts; other++) begin
      feed_off[other] = 1'b1;
    end
    queue_ready_rate = '{0, 70};
    b_drain_rate = 80;
    slverr_before = stage_slverr;

    // Queue one write to each channel behind each other
    for (int chan = 0; chan < NumChannels; chan++) begin
      pkt.id = axi_id_t'(chan + 3);
      pkt.channel = chan_idx_t'(chan);
      pkt.addr = random_line(pkt.channel);
      pkt.strb = '1;
      for (int word = 0; word < LineBits / 32; word++) begin
        pkt.data[word*32+:32] = $urandom;
      end
      wr_fifo[port].push_back(pkt);
    end

    // Wait for the first to sit in the stage
    limit = 50;
    while (wr_staged[0].size() == 0 && limit > 0) begin
      step();
      limit--;
    end
    check(limit > 0, $sformatf("port %0d write never reached the stage of channel 0", port));
    repeat (20) begin
      step();
    end
    check(wr_staged[0].size() == 1 && wr_fifo[port].size() == 1, $sformatf(
          "port %0d write left the stage of a full channel", port));

    // Stop the channel and expect both writes answered
    dfi_stopped = 2'b01;
    limit = StopAnswerCycles;
    while ((wr_fifo[port].size() != 0 || b_expect[port].size() != 0) && limit > 0) begin
      step();
      limit--;
    end
    check(wr_staged[0].size() == 0, $sformatf(
          "port %0d write still staged %0d cycles after the stop", port, StopAnswerCycles));
    check(limit > 0, $sformatf(
          "port %0d writes not all answered %0d cycles after the stop", port, StopAnswerCycles));
    check(stage_slverr == slverr_before + 1, $sformatf(
          "port %0d staged write not answered SLVERR", port));
    dfi_stopped = 2'b00;
    drain("stop of a full channel");
  endtask

  initial begin
    int seed;
    int others_before;
    int others_after;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_dmc_dispatch: seed %0d", seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    cfg_row17 = 1'b0;
    zero_strb_rate = 5;
    for (int port = 0; port < NumPorts; port++) begin
      hold_rready[port] = 1'b0;
      feed_off[port] = 1'b0;
      hold_b[port] = 1'b0;
      writes_queued_by[port] = 0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        reads_queued[port][chan] = 0;
      end
    end
    writes_queued = 0;
    lines_out = 0;
    lines_dropped = 0;
    b_okay = 0;
    b_slverr = 0;
    b_no_line = 0;
    stage_slverr = 0;
    room_reached = 0;
    purges = 0;
    set_rates(0, 0, 0, 0, 0, 0);
    apply_reset();

    set_rates(30, 20, 70, 60, 80, 70);
    run_phase("balanced traffic", CyclesPerPhase);
    drain("balanced traffic");

    cfg_row17 = 1'b1;
    set_rates(60, 40, 50, 40, 30, 30);
    run_phase("busy crossings with 17-bit rows", CyclesPerPhase);
    drain("busy crossings");

    // One port takes no read data. It gets exactly its buffer lines of each channel, one more
    // for the line waiting at its crossing, and the other ports must still get in.
    set_rates(40, 10, 80, 70, 80, 80);
    hold_rready[1] = 1'b1;
    run_phase("port 1 holds its read crossing", CyclesPerPhase / 4);
    others_before = reads_queued[0][0] + reads_queued[2][0] + reads_queued[3][0];
    run_phase("port 1 still holds its read crossing", CyclesPerPhase / 2);
    others_after = reads_queued[0][0] + reads_queued[2][0] + reads_queued[3][0];
    check(others_after - others_before > CyclesPerPhase / 10, $sformatf(
          "other ports took only %0d reads while port 1 was held", others_after - others_before));
    check(reserved[1][0] + reserved[1][1] == 2 * ReturnSlots + 1, $sformatf(
          "port 1 holds %0d and %0d reads without taking read data", reserved[1][0], reserved[1][1]
          ));
    check(ar_fifo[1][0].size() != 0 && ar_fifo[1][1].size() != 0,
          "port 1 reads not left waiting in its crossings");
    hold_rready[1] = 1'b0;
    drain("port 1 read crossing held");

    // One port's B crossing stays full, and the others' writes must still get in
    set_rates(10, 60, 80, 70, 80, 80);
    hold_b[2] = 1'b1;
    run_phase("port 2 B crossing full", CyclesPerPhase / 4);
    others_before = writes_queued_by[0] + writes_queued_by[1] + writes_queued_by[3];
    run_phase("port 2 B crossing still full", CyclesPerPhase / 2);
    others_after = writes_queued_by[0] + writes_queued_by[1] + writes_queued_by[3];
    check(others_after - others_before > CyclesPerPhase / 10, $sformatf(
          "other ports queued only %0d writes while port 2 waited", others_after - others_before));
    hold_b[2] = 1'b0;
    drain("B crossing full");

    // Channel 0's queues stop taking work while channel 1 runs
    set_rates(40, 20, 70, 60, 80, 80);
    queue_ready_rate = '{0, 70};
    run_phase("channel 0 full", CyclesPerPhase / 2);
    drain("channel 0 full");

    // Writes to a stopped channel
    set_rates(20, 40, 70, 60, 80, 80);
    dfi_stopped = 2'b01;
    run_phase("channel 0 stopped", CyclesPerPhase / 2);
    dfi_stopped = 2'b10;
    run_phase("channel 1 stopped", CyclesPerPhase / 2);
    dfi_stopped = 2'b00;
    drain("stopped channels");
    stop_full_channel(1);

    // Purges with traffic on the other ports
    set_rates(30, 20, 70, 50, 80, 80);
    run_phase("traffic before purges", CyclesPerPhase / 4);
    purge_port(3);
    purge_port(0);
    run_phase("traffic after purges", CyclesPerPhase / 2);
    drain("purges");

    check(room_reached > 20, "return buffers hardly ever fully reserved");
    check(b_slverr > 50, "too few writes to a stopped channel");
    check(b_no_line > 20, "too few writes without strobes");
    check(stage_slverr > 0, "no staged write answered SLVERR");
    check(lines_dropped > 5, "too few lines dropped by a purge");
    check(purges == 2, "purges not all run");
    $display("tb_dmc_dispatch: %0d lines out, %0d dropped, %0d writes queued", lines_out,
             lines_dropped, writes_queued);
    $display("tb_dmc_dispatch: B %0d OKAY, %0d SLVERR (%0d from a stage), %0d without a line",
             b_okay, b_slverr, stage_slverr, b_no_line);
    $display("tb_dmc_dispatch: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmc_dispatch: FAIL");
    end
    $finish;
  end

  // Cycle watchdog, so that a hang ends as a failure
  int unsigned watchdog_cycles;
  int unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 200000;
    watchdog_cycles = 0;
    forever begin
      @(posedge clk);
      watchdog_cycles++;
      if (watchdog_cycles >= watchdog_limit) begin
        failed++;
        $error("tb_dmc_dispatch: no end after %0d cycles", watchdog_limit);
        $display("tb_dmc_dispatch: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

  final $display("tb_dmc_dispatch: ran %0d cycles", watchdog_cycles);

endmodule
