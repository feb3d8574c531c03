// Bus-model loopback bench

module tb_bfm_loop;

  import lnd_pkg::*;
  import lnd_ref_model_pkg::*;

  localparam int CycleLimit = 400000;
  localparam logic [AddrWidth-1:0] LineWindow = 40'h00_0000_0000;
  localparam logic [AddrWidth-1:0] BurstWindow = 40'h00_0010_0000;

  logic                             clk;
  logic                             rst_n;

  // Line master to the memory model
  logic                             line_awvalid;
  logic                             line_awready;
  logic          [  MemIdWidth-1:0] line_awid;
  logic          [   AddrWidth-1:0] line_awaddr;
  logic          [             7:0] line_awlen;
  logic          [             2:0] line_awsize;
  logic          [             1:0] line_awburst;
  logic                             line_awlock;
  logic          [             3:0] line_awcache;
  logic          [             2:0] line_awprot;
  logic          [             3:0] line_awqos;
  logic          [             3:0] line_awregion;
  logic          [   UserWidth-1:0] line_awuser;
  logic                             line_wvalid;
  logic                             line_wready;
  logic          [   DataWidth-1:0] line_wdata;
  logic          [   StrbWidth-1:0] line_wstrb;
  logic                             line_wlast;
  logic                             line_bvalid;
  logic                             line_bready;
  logic          [  MemIdWidth-1:0] line_bid;
  logic          [             1:0] line_bresp;
  logic                             line_arvalid;
  logic                             line_arready;
  logic          [  MemIdWidth-1:0] line_arid;
  logic          [   AddrWidth-1:0] line_araddr;
  logic          [             7:0] line_arlen;
  logic          [             2:0] line_arsize;
  logic          [             1:0] line_arburst;
  logic                             line_arlock;
  logic          [             3:0] line_arcache;
  logic          [             2:0] line_arprot;
  logic          [             3:0] line_arqos;
  logic          [             3:0] line_arregion;
  logic          [   UserWidth-1:0] line_aruser;
  logic                             line_rvalid;
  logic                             line_rready;
  logic          [  MemIdWidth-1:0] line_rid;
  logic          [   DataWidth-1:0] line_rdata;
  logic          [             1:0] line_rresp;
  logic                             line_rlast;

  // Burst master to the responder of this bench
  logic                             awvalid;
  logic                             awready;
  logic          [     IdWidth-1:0] awid;
  logic          [   AddrWidth-1:0] awaddr;
  logic          [             7:0] awlen;
  logic          [             2:0] awsize;
  logic          [             1:0] awburst;
  logic                             awlock;
  logic          [             3:0] awcache;
  logic          [             2:0] awprot;
  logic          [             3:0] awqos;
  logic          [             3:0] awregion;
  logic          [   UserWidth-1:0] awuser;
  logic                             wvalid;
  logic                             wready;
  logic          [   DataWidth-1:0] wdata;
  logic          [   StrbWidth-1:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic          [     IdWidth-1:0] bid;
  logic          [             1:0] bresp;
  logic                             arvalid;
  logic                             arready;
  logic          [     IdWidth-1:0] arid;
  logic          [   AddrWidth-1:0] araddr;
  logic          [             7:0] arlen;
  logic          [             2:0] arsize;
  logic          [             1:0] arburst;
  logic                             arlock;
  logic          [             3:0] arcache;
  logic          [             2:0] arprot;
  logic          [             3:0] arqos;
  logic          [             3:0] arregion;
  logic          [   UserWidth-1:0] aruser;
  logic                             rvalid;
  logic                             rready;
  logic          [     IdWidth-1:0] rid;
  logic          [   DataWidth-1:0] rdata;
  logic          [             1:0] rresp;
  logic                             rlast;

  // APB
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic          [ApbAddrWidth-1:0] paddr;
  logic          [ApbDataWidth-1:0] pwdata;
  logic          [ApbDataWidth-1:0] prdata;
  logic                             pready;
  logic                             pslverr;

  logic                             frame_sync;

  lnd_ref_model                     model;
  lnd_dram_image                    dram;
  int                               passed = 0;
  int                               failed = 0;
  int                               seed;

  // Clock and cycle watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("ERROR: cycle limit %0d reached", CycleLimit);
    $fatal(1, "tb_bfm_loop: hang");
  end

  lnd_axi_master_bfm #(
      .PortIndex(0),
      .IdWidth  (MemIdWidth)
  ) u_line_master (
      .clk     (clk),
      .rst_n   (rst_n),
      .awvalid (line_awvalid),
      .awready (line_awready),
      .awid    (line_awid),
      .awaddr  (line_awaddr),
      .awlen   (line_awlen),
      .awsize  (line_awsize),
      .awburst (line_awburst),
      .awlock  (line_awlock),
      .awcache (line_awcache),
      .awprot  (line_awprot),
      .awqos   (line_awqos),
      .awregion(line_awregion),
      .awuser  (line_awuser),
      .wvalid  (line_wvalid),
      .wready  (line_wready),
      .wdata   (line_wdata),
      .wstrb   (line_wstrb),
      .wlast   (line_wlast),
      .bvalid  (line_bvalid),
      .bready  (line_bready),
      .bid     (line_bid),
      .bresp   (line_bresp),
      .arvalid (line_arvalid),
      .arready (line_arready),
      .arid    (line_arid),
      .araddr  (line_araddr),
      .arlen   (line_arlen),
      .arsize  (line_arsize),
      .arburst (line_arburst),
      .arlock  (line_arlock),
      .arcache (line_arcache),
      .arprot  (line_arprot),
      .arqos   (line_arqos),
      .arregion(line_arregion),
      .aruser  (line_aruser),
      .rvalid  (line_rvalid),
      .rready  (line_rready),
      .rid     (line_rid),
      .rdata   (line_rdata),
      .rresp   (line_rresp),
      .rlast   (line_rlast)
  );

  lnd_axi_mem_bfm #(
      .Index     (0),
      .LatencyMin(8),
      .LatencyMax(60),
      .Seed      (3)
  ) u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(line_awvalid),
      .m_axi_awready(line_awready),
      .m_axi_awid   (line_awid),
      .m_axi_awaddr (line_awaddr),
      .m_axi_awlen  (line_awlen),
      .m_axi_awsize (line_awsize),
      .m_axi_awburst(line_awburst),
      .m_axi_awcache(line_awcache),
      .m_axi_awprot (line_awprot),
      .m_axi_wvalid (line_wvalid),
      .m_axi_wready (line_wready),
      .m_axi_wdata  (line_wdata),
      .m_axi_wstrb  (line_wstrb),
      .m_axi_wlast  (line_wlast),
      .m_axi_bvalid (line_bvalid),
      .m_axi_bready (line_bready),
      .m_axi_bid    (line_bid),
      .m_axi_bresp  (line_bresp),
      .m_axi_arvalid(line_arvalid),
      .m_axi_arready(line_arready),
      .m_axi_arid   (line_arid),
      .m_axi_araddr (line_araddr),
      .m_axi_arlen  (line_arlen),
      .m_axi_arsize (line_arsize),
      .m_axi_arburst(line_arburst),
      .m_axi_arcache(line_arcache),
      .m_axi_arprot (line_arprot),
      .m_axi_rvalid (line_rvalid),
      .m_axi_rready (line_rready),
      .m_axi_rid    (line_rid),
      .m_axi_rdata  (line_rdata),
      .m_axi_rresp  (line_rresp),
      .m_axi_rlast  (line_rlast)
  );

  lnd_axi_master_bfm #(
      .PortIndex(1)
  ) u_burst_master (
      .clk     (clk),
      .rst_n   (rst_n),
      .awvalid (awvalid),
      .awready (awready),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awlock  (awlock),
      .awcache (awcache),
      .awprot  (awprot),
      .awqos   (awqos),
      .awregion(awregion),
      .awuser  (awuser),
      .wvalid  (wvalid),
      .wready  (wready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .bvalid  (bvalid),
      .bready  (bready),
      .bid     (bid),
      .bresp   (bresp),
      .arvalid (arvalid),
      .arready (arready),
      .arid    (arid),
      .araddr  (araddr),
      .arlen   (arlen),
      .arsize  (arsize),
      .arburst (arburst),
      .arlock  (arlock),
      .arcache (arcache),
      .arprot  (arprot),
      .arqos   (arqos),
      .arregion(arregion),
      .aruser  (aruser),
      .rvalid  (rvalid),
      .rready  (rready),
      .rid     (rid),
      .rdata   (rdata),
      .rresp   (rresp),
      .rlast   (rlast)
  );

  lnd_apb_master_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  lnd_frame_sync_gen u_frame_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .frame_sync(frame_sync)
  );

  // Responder for any AXI4 burst, on the shared DRAM image

  typedef struct {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    int                   len;
    int                   size;
    logic [1:0]           kind;
    longint               due;
  } resp_req_t;

  resp_req_t resp_reads[$];
  resp_req_t resp_writes[$];
  resp_req_t resp_acks[$];
  int resp_rbeat = 0;
  int resp_wbeat = 0;
  longint resp_cycle = 0;
  bit resp_corrupt = 1'b0;
  int resp_corrupted = 0;

  // Beat address following the pseudo-code of the AXI4 specification
  function automatic logic [AddrWidth-1:0] resp_addr(resp_req_t request, int beat);
    longint number_bytes;
    longint aligned;
    longint wrap_boundary;
    longint upper;
    longint address;
    number_bytes = longint'(1) << request.size;
    aligned = (longint'(request.addr) / number_bytes) * number_bytes;
    if (request.kind == BurstFixed || beat == 0) return request.addr;
    if (request.kind == BurstIncr) return AddrWidth'(aligned + beat * number_bytes);
    wrap_boundary = (longint'(request.addr) / (number_bytes * (request.len + 1))) * (number_bytes *
                                                                                  (request.len + 1));
    upper = wrap_boundary + number_bytes * (request.len + 1);
    address = aligned + beat * number_bytes;
    if (address >= upper) address = address - number_bytes * (request.len + 1);
    return AddrWidth'(address);
  endfunction

  function automatic logic [DataWidth-1:0] resp_read_beat(logic [AddrWidth-1:0] address);
    line_data_t line;
    line = dram.read_line(address[AddrWidth-1:LineOffsetBits]);
    return line[address[5]*DataWidth+:DataWidth];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      resp_reads.delete();
      resp_writes.delete();
      resp_acks.delete();
      resp_rbeat = 0;
      resp_wbeat = 0;
    end else begin
      resp_cycle++;

      // Address handshakes
      if (arvalid && arready) begin
        resp_reads.push_back('{arid, araddr, int'(arlen), int'(arsize), arburst,
                             resp_cycle + $urandom_range(30, 2)});
      end
      if (awvalid && awready) begin
        resp_writes.push_back('{awid, awaddr, int'(awlen), int'(awsize), awburst, 0});
      end

      // Write beat into the image
      if (wvalid && wready) begin
        logic [AddrWidth-1:0] address;
        line_data_t data;
        line_strb_t strb;
        address = resp_addr(resp_writes[0], resp_wbeat);
        data = '0;
        strb = '0;
        data[address[5]*DataWidth+:DataWidth] = wdata;
        strb[address[5]*StrbWidth+:StrbWidth] = wstrb;
        dram.write_line(address[AddrWidth-1:LineOffsetBits], data, strb);
        if (wlast != (resp_wbeat == resp_writes[0].len)) begin
          $display("ERROR: responder: WLAST %0d on beat %0d of %0d", wlast, resp_wbeat,
                   resp_writes[0].len + 1);
          failed++;
        end
        if (resp_wbeat == resp_writes[0].len) begin
          resp_req_t done;
          done = resp_writes.pop_front();
          done.due = resp_cycle + $urandom_range(20, 1);
          resp_acks.push_back(done);
          resp_wbeat = 0;
        end else begin
          resp_wbeat++;
        end
      end
      if (bvalid && bready) void'(resp_acks.pop_front());
      if (rvalid && rready) begin
        if (resp_rbeat == resp_reads[0].len) begin
          void'(resp_reads.pop_front());
          resp_rbeat = 0;
        end else begin
          resp_rbeat++;
        end
      end

      // Next outputs, with random stalls
      arready <= $urandom_range(3) != 0;
      awready <= $urandom_range(3) != 0;
      wready  <= resp_writes.size() > 0 && $urandom_range(3) != 0;
      bvalid  <= resp_acks.size() > 0 && resp_acks[0].due <= resp_cycle;
      if (resp_acks.size() > 0) bid <= resp_acks[0].id;
      if (!(rvalid && !rready)) begin
        if (resp_reads.size() > 0 && resp_reads[0].due <= resp_cycle) begin
          logic [DataWidth-1:0] beat_data;
          beat_data = resp_read_beat(resp_addr(resp_reads[0], resp_rbeat));
          if (resp_corrupt) begin
            beat_data = ~beat_data;
            resp_corrupt = 1'b0;
            resp_corrupted++;
          end
          rvalid <= 1'b1;
          rid    <= resp_reads[0].id;
          rdata  <= beat_data;
          rresp  <= RespOkay;
          rlast  <= resp_rbeat == resp_reads[0].len;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // Requests held stable until taken
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, aruser}
  ))
  else $error("AR changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awuser}
  ))
  else $error("AW changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("W changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable &&
                   $stable(
      {pwrite, paddr, pwdata}
  ))
  else $error("APB access phase did not follow setup");

  // APB responder: four registers, random wait states, PSLVERR above them
  logic [ApbDataWidth-1:0] apb_regs[4];
  int apb_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      apb_wait = 0;
      foreach (apb_regs[index]) apb_regs[index] <= 32'h1000_0000 + index;
    end else if (psel && penable && !pready) begin
      if (apb_wait > 0) begin
        apb_wait--;
      end else begin
        pready  <= 1'b1;
        pslverr <= paddr >= 12'h010;
        prdata  <= paddr < 12'h010 ? apb_regs[paddr[3:2]] : 32'hDEAD_BEEF;
        if (pwrite && paddr < 12'h010) apb_regs[paddr[3:2]] <= pwdata;
      end
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      apb_wait = $urandom_range(3);
    end
  end

  // Checks

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: check failed: %s", what);
    end
  endfunction

  function automatic void report_counts(string phase);
    $display(
        "[%0t] %s: line master %0d bursts, burst master %0d bursts, model %0d checks, %0d errors",
        $time, phase, u_line_master.bursts_done, u_burst_master.bursts_done, model.checks,
        model.errors);
  endfunction

  // Line bursts with IDs, stalls and backpressure against the memory model
  task automatic line_traffic();
    lnd_mem_cfg cfg;
    cfg = mem_cfg(0);
    cfg.ar_stall_permille = 300;
    cfg.aw_stall_permille = 300;
    cfg.w_stall_permille = 300;
    cfg.interleave_r = 1'b1;
    u_line_master.cfg_line_only = 1'b1;
    u_line_master.cfg_random_attrs = 1'b0;
    u_line_master.cfg_write_stream_per_id = 1'b1;
    u_line_master.cfg_read_stream_per_id = 1'b0;
    u_line_master.cfg_check_line_interleave = 1'b0;
    u_line_master.cfg_id_min = 0;
    u_line_master.cfg_id_max = 31;
    u_line_master.cfg_id_from_line = 1'b1;
    u_line_master.cfg_ar_gap_pct = 30;
    u_line_master.cfg_aw_gap_pct = 30;
    u_line_master.cfg_w_gap_pct = 30;
    u_line_master.cfg_rready_pct = 100;
    u_line_master.cfg_bready_pct = 100;
    u_line_master.cfg_w_early = 1'b1;
    u_line_master.random_traffic(1500, LineWindow, 40'h800);
    u_line_master.cfg_w_early = 1'b0;
    u_line_master.cfg_id_max  = 3;
    u_line_master.random_traffic(1500, LineWindow, 40'h400);
    check(u_line_master.errors == 0, "line master saw no protocol error");
    check(u_line_master.check_fails == 0, "line reads match the reference model");
    check(dram.protocol_errors == 0, "memory model saw no protocol error");
    report_counts("line traffic");
  endtask

  // Narrow, unaligned, WRAP and FIXED bursts against the responder
  task automatic burst_traffic();
    u_burst_master.cfg_beat_requests = 1'b1;
    u_burst_master.cfg_ar_gap_pct = 20;
    u_burst_master.cfg_aw_gap_pct = 20;
    u_burst_master.cfg_w_gap_pct = 20;
    u_burst_master.cfg_rready_pct = 70;
    u_burst_master.cfg_bready_pct = 70;
    u_burst_master.cfg_max_len = 40;
    u_burst_master.cfg_id_min = 0;
    u_burst_master.cfg_id_max = 255;
    u_burst_master.cfg_narrow_pct = 50;
    u_burst_master.cfg_unaligned_pct = 50;
    u_burst_master.cfg_w_early = 1'b1;
    u_burst_master.random_traffic(1500, BurstWindow, 40'h2000);
    u_burst_master.cfg_w_early = 1'b0;
    u_burst_master.cfg_max_len = 255;
    u_burst_master.random_traffic(300, BurstWindow, 40'h4000);
    check(u_burst_master.errors == 0, "burst master saw no protocol error");
    check(u_burst_master.check_fails == 0, "burst reads match the reference model");
    report_counts("burst traffic");
  endtask

  // Directed: a written line reads back, and a narrow write lands in its byte
  task automatic directed();
    logic [2*DataWidth-1:0] data;
    logic [2*DataWidth-1:0] back;
    logic [1:0] resp;
    int handle;
    data = {16{32'hC0DE_0000 + 32'($urandom_range(65535))}};
    u_burst_master.write_line(8'h11, BurstWindow + 40'h40, 5'd0, data, '1, resp);
    check(resp == RespOkay, "line write answered OKAY");
    u_burst_master.read_line(8'h12, BurstWindow + 40'h40, 5'd0, back, resp);
    check(back == data && resp == RespOkay, "line reads back as written");
    handle = u_burst_master.new_burst(1'b1, 8'h13, BurstWindow + 40'h47, 0, 0, BurstIncr, 5'd0);
    u_burst_master.set_beat(handle, 0, {DataWidth / 8{8'h5A}}, '1);
    u_burst_master.submit(handle);
    u_burst_master.wait_done(handle);
    check(u_burst_master.get_lanes(handle, 0) == StrbWidth'(1) << 7, "byte write uses lane 7 only");
    u_burst_master.release_burst(handle);
    u_burst_master.read_line(8'h14, BurstWindow + 40'h40, 5'd0, back, resp);
    check(back[63:56] == 8'h5A && back[55:0] == data[55:0] && back[511:64] == data[511:64],
          "byte write changes exactly its byte");
  endtask

  // The model must flag a corrupted beat
  task automatic corrupted_read();
    int errors_before;
    int fails_before;
    logic [1:0] resp;
    errors_before = int'(model.errors);
    fails_before  = u_burst_master.check_fails;
    $display("note: the next read carries a planted error, which the model must report");
    resp_corrupt = 1'b1;
    u_burst_master.read(8'h21, BurstWindow, 1, 5, BurstIncr, 5'd0, resp);
    check(resp_corrupted == 1, "responder corrupted one beat");
    check(int'(model.errors) > errors_before && u_burst_master.check_fails > fails_before,
          "corrupted beat is flagged by the reference model");
    u_burst_master.errors -= u_burst_master.check_fails - fails_before;
    u_burst_master.check_fails = fails_before;
    model.errors = errors_before;
  endtask

  // APB transfers and PSLVERR
  task automatic apb_transfers();
    logic [31:0] value;
    logic slverr;
    u_apb.write(12'h004, 32'h1234_5678, slverr);
    check(!slverr, "APB write without PSLVERR");
    u_apb.read(12'h004, value, slverr);
    check(!slverr && value == 32'h1234_5678, "APB read returns the written value");
    u_apb.read(12'h008, value, slverr);
    check(!slverr && value == 32'h1000_0002, "APB read returns the reset value");
    u_apb.write(12'h100, 32'h1, slverr);
    check(slverr, "APB write to an unmapped address reports PSLVERR");
    u_apb.read(12'h100, value, slverr);
    check(slverr, "APB read of an unmapped address reports PSLVERR");
    check(u_apb.errors == 0, "APB master saw no time-out");
  endtask

  // Frame-sync pulses: on demand, then periodic
  int sync_high_run = 0;
  int sync_max_run = 0;
  longint sync_edges[$];
  always @(posedge clk) begin
    if (frame_sync) begin
      sync_high_run <= sync_high_run + 1;
      if (sync_high_run + 1 > sync_max_run) sync_max_run <= sync_high_run + 1;
      sync_edges.push_back(u_frame_sync.cycle);
    end else begin
      sync_high_run <= 0;
    end
  end

  task automatic frame_pulses();
    int pulses_before;
    pulses_before = u_frame_sync.pulses;
    u_frame_sync.pulse();
    check(frame_sync, "on-demand pulse is high at the edge pulse() returns on");
    check(u_frame_sync.last_sample_cycle == u_frame_sync.cycle,
          "last_sample_cycle names the edge that samples the pulse");
    repeat (3) @(posedge clk);
    u_frame_sync.pulse();
    repeat (3) @(posedge clk);
    sync_edges.delete();
    u_frame_sync.set_period(37);
    repeat (37 * 5 + 2) @(posedge clk);
    u_frame_sync.set_period(0);
    repeat (50) @(posedge clk);
    check(u_frame_sync.pulses - pulses_before == 7, "two on-demand and five periodic pulses");
    check(sync_max_run == 1, "every pulse is one cycle wide");
    check(sync_edges.size() == 5 && sync_edges[4] - sync_edges[0] == 4 * 37,
          "periodic pulses 37 cycles apart");
  endtask

  // Reset in mid-traffic abandons every burst and leaves the masters usable
  task automatic reset_mid_traffic();
    fork
      u_line_master.random_traffic(400, LineWindow, 40'h800);
      begin
        repeat (300) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        model.cache_reset(cycle_t'(u_line_master.cycle));
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(u_line_master.live.size() == 0, "reset abandoned every line burst");
    u_line_master.random_traffic(300, LineWindow, 40'h800);
    check(u_line_master.errors == 0 && u_line_master.check_fails == 0,
          "line traffic after reset checks clean");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_bfm_loop: seed %0d", seed);
    model = new("model");
    dram = dram_image();
    u_line_master.model = model;
    u_burst_master.model = model;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    $display("phase: directed");
    directed();
    $display("phase: corrupted read");
    corrupted_read();
    $display("phase: line traffic");
    fork
      line_traffic();
      burst_traffic();
    join
    $display("phase: APB and frame sync");
    apb_transfers();
    frame_pulses();
    $display("phase: reset in mid-traffic");
    reset_mid_traffic();

    check(model.errors == 0, "reference model reports no error");
    check(model.open_reads() == 0 && model.open_writes() == 0, "no model transaction left open");
    report_counts("end");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_bfm_loop: FAIL");
    $finish;
  end

endmodule
