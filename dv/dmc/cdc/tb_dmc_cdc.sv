// Crossing wrapper testbench

module tb_dmc_cdc;

  parameter int Phases = 24;
  parameter int PhaseCycles = 3000;

  localparam int WideWidth = 37;
  localparam int WideDepth = 4;
  localparam int NarrowWidth = 16;
  localparam int NarrowDepth = 8;
  localparam int ReqWidth = 45;
  localparam int RspWidth = 33;
  localparam int SyncWidth = 4;
  localparam int HandshakeLimit = 400;

  typedef logic [WideWidth-1:0] wide_t;
  typedef logic [NarrowWidth-1:0] narrow_t;
  typedef logic [ReqWidth-1:0] req_t;
  typedef logic [RspWidth-1:0] rsp_t;

  // Clocks on a grid of 10 time units; resets move between grid points
  logic wclk;
  logic rclk;
  int wclk_half;
  int rclk_half;

  // Domain resets, and the crossing reset and open state of each side
  logic wside_rst_n;
  logic rside_rst_n;
  logic wdom_rst_n;
  logic rdom_rst_n;
  logic wr_rst_n;
  logic rd_rst_n;
  logic w_open;
  logic r_open;
  logic r_in_reset;

  logic wide_wr_valid;
  logic wide_wr_ready;
  wide_t wide_wr_data;
  logic wide_rd_valid;
  logic wide_rd_ready;
  wide_t wide_rd_data;

  logic narrow_wr_valid;
  logic narrow_wr_ready;
  narrow_t narrow_wr_data;
  logic narrow_rd_valid;
  logic narrow_rd_ready;
  narrow_t narrow_rd_data;

  logic src_req_valid;
  req_t src_req_data;
  logic src_req_busy;
  logic src_rsp_valid;
  rsp_t src_rsp_data;
  logic dst_req_valid;
  req_t dst_req_data;
  logic dst_rsp_valid;
  rsp_t dst_rsp_data;

  logic [SyncWidth-1:0] sync_in;
  logic [SyncWidth-1:0] sync_out;

  int passed;
  int failed;
  int cycle;
  int phase;

  // Traffic knobs of the current phase, in percent
  int wide_write_rate;
  int wide_read_rate;
  int narrow_write_rate;
  int narrow_read_rate;
  int request_rate;
  int sync_rate;
  bit reset_often;
  bit stop_traffic;
  bit request_once;

  // Scoreboards and tallies
  wide_t wide_expected[$];
  narrow_t narrow_expected[$];
  int wide_moved;
  int narrow_moved;
  int wide_taken;
  int narrow_taken;
  int wide_full_cycles;
  int narrow_full_cycles;
  int handshakes;
  int resets;
  int wside_resets;
  int rside_resets;
  int sync_checks;
  int lost;
  int closed_checks;

  bit hs_outstanding;
  req_t hs_sent;
  int hs_wait;
  logic [15:0] hs_sequence = 16'd0;
  logic [15:0] hs_delivered;
  bit hs_delivered_any;
  int hs_requests_taken;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic rsp_t response_of(req_t req);
    return {req[44] ^ req[0], req[31:0] ^ 32'hA5C3_5A3C ^ {20'd0, req[43:32]}};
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

  // Clocks
  initial begin
    wclk = 1'b0;
    wclk_half = 130;
    #3;
    forever begin
      #(wclk_half) wclk = !wclk;
    end
  end

  initial begin
    rclk = 1'b0;
    rclk_half = 90;
    #7;
    forever begin
      #(rclk_half) rclk = !rclk;
    end
  end

  // Resets as in the controller: each domain's own reset, and the crossing reset handshake led
  // by the write clock's domain
  lnd_rst_sync u_wdom_rst (
      .clk        (wclk),
      .rst_n_async(wside_rst_n),
      .rst_n_sync (wdom_rst_n)
  );

  lnd_rst_sync u_rdom_rst (
      .clk        (rclk),
      .rst_n_async(rside_rst_n),
      .rst_n_sync (rdom_rst_n)
  );

  lnd_cdc_reset u_xing_rst (
      .lead_clk          (wclk),
      .lead_rst_n        (wdom_rst_n),
      .lead_xing_rst_n   (wr_rst_n),
      .lead_open         (w_open),
      .lead_peer_in_reset(r_in_reset),
      .follow_clk        (rclk),
      .follow_rst_n      (rdom_rst_n),
      .follow_xing_rst_n (rd_rst_n),
      .follow_open       (r_open)
  );

  // Devices under test
  lnd_cdc_fifo #(
      .Width(WideWidth),
      .Depth(WideDepth)
  ) u_wide (
      .wr_clk  (wclk),
      .wr_rst_n(wr_rst_n),
      .wr_open (w_open),
      .wr_valid(wide_wr_valid),
      .wr_ready(wide_wr_ready),
      .wr_data (wide_wr_data),
      .rd_clk  (rclk),
      .rd_rst_n(rd_rst_n),
      .rd_open (r_open),
      .rd_valid(wide_rd_valid),
      .rd_ready(wide_rd_ready),
      .rd_data (wide_rd_data)
  );

  // The narrow FIFO runs against the other clock
  lnd_cdc_fifo #(
      .Width(NarrowWidth),
      .Depth(NarrowDepth)
  ) u_narrow (
      .wr_clk  (rclk),
      .wr_rst_n(rd_rst_n),
      .wr_open (r_open),
      .wr_valid(narrow_wr_valid),
      .wr_ready(narrow_wr_ready),
      .wr_data (narrow_wr_data),
      .rd_clk  (wclk),
      .rd_rst_n(wr_rst_n),
      .rd_open (w_open),
      .rd_valid(narrow_rd_valid),
      .rd_ready(narrow_rd_ready),
      .rd_data (narrow_rd_data)
  );

  lnd_cdc_handshake #(
      .ReqWidth(ReqWidth),
      .RspWidth(RspWidth)
  ) u_handshake (
      .src_clk      (wclk),
      .src_rst_n    (wr_rst_n),
      .src_open     (w_open),
      .src_req_valid(src_req_valid),
      .src_req_data (src_req_data),
      .src_req_busy (src_req_busy),
      .src_rsp_valid(src_rsp_valid),
      .src_rsp_data (src_rsp_data),
      .dst_clk      (rclk),
      .dst_rst_n    (rd_rst_n),
      .dst_open     (r_open),
      .dst_req_valid(dst_req_valid),
      .dst_req_data (dst_req_data),
      .dst_rsp_valid(dst_rsp_valid),
      .dst_rsp_data (dst_rsp_data)
  );

  lnd_cdc_sync #(
      .Width     (SyncWidth),
      .ResetValue(1'b0)
  ) u_sync (
      .clk     (rclk),
      .rst_n   (rdom_rst_n),
      .in_async(sync_in),
      .out_sync(sync_out)
  );

  // A FIFO loses its entries when its read side is cleared, or when its write side is cleared
  // while the read side is held in reset
  task automatic lose_wide();
    lost += wide_expected.size();
    wide_expected.delete();
  endtask

  task automatic lose_narrow();
    lost += narrow_expected.size();
    narrow_expected.delete();
  endtask

  always @(negedge rd_rst_n) begin
    lose_wide();
    if (!wr_rst_n) lose_narrow();
    resets++;
  end

  always @(negedge wr_rst_n) begin
    lose_narrow();
    if (!rd_rst_n) lose_wide();
    resets++;
  end

  // A crossing's outputs move only at the edges of their own clock, unless that clock's domain
  // is in reset
  realtime wclk_edge_time = 0.0;
  realtime rclk_edge_time = 0.0;
  always @(posedge wclk) wclk_edge_time = $realtime;
  always @(posedge rclk) rclk_edge_time = $realtime;

  always @(wide_wr_ready or narrow_rd_valid or src_req_busy or src_rsp_valid or w_open) begin
    if (wdom_rst_n && $realtime != wclk_edge_time) begin
      check(1'b0, "a write clock side output moved between write clock edges");
    end
  end

  always @(wide_rd_valid or narrow_wr_ready or dst_req_valid or r_open) begin
    if (rdom_rst_n && $realtime != rclk_edge_time) begin
      check(1'b0, "a read clock side output moved between read clock edges");
    end
  end

  // Closed sides take nothing
  always @(posedge wclk) begin
    if (wdom_rst_n && !w_open) begin
      check(!(wide_wr_valid && wide_wr_ready) && !(narrow_rd_valid && narrow_rd_ready),
            "the write clock side moved while closed");
      closed_checks++;
    end
  end

  always @(posedge rclk) begin
    if (rdom_rst_n && !r_open) begin
      check(!(wide_rd_valid && wide_rd_ready) && !(narrow_wr_valid && narrow_wr_ready),
            "the read clock side moved while closed");
      closed_checks++;
    end
  end

  // The read clock domain's reset is reported on the write clock within a synchronizer delay,
  // once the write clock's own synchronizer has filled after its reset
  realtime rdom_fell_time = 0.0;
  realtime rdom_rose_time = 0.0;
  realtime wdom_rose_time = 0.0;
  int peer_checks;
  always @(negedge rdom_rst_n) rdom_fell_time = $realtime;
  always @(posedge rdom_rst_n) rdom_rose_time = $realtime;
  always @(posedge wdom_rst_n) wdom_rose_time = $realtime;

  always @(posedge wclk) begin
    automatic realtime limit = 6.0 * wclk_half + 4.0 * rclk_half;
    if (wdom_rst_n && ($realtime - wdom_rose_time > limit) && $realtime > 2000.0) begin
      if (r_in_reset) begin
        check(!rdom_rst_n || ($realtime - rdom_rose_time < limit),
              "read domain reported in reset long after its reset ended");
      end else begin
        check(rdom_rst_n || ($realtime - rdom_fell_time < limit),
              "read domain not reported in reset long after its reset began");
      end
      peer_checks++;
    end
  end

  // Cycles from the end of a domain's reset until both sides are open again
  int wside_reopen_max = 0;
  int rside_reopen_max = 0;
  int reopen_count;
  bit reopen_wait;
  bit reopen_write_side;
  int reopen_wclk;
  int reopen_rclk;

  always @(posedge wclk) begin
    if (reopen_wait) begin
      reopen_wclk++;
      if (w_open && r_open) begin
        if (reopen_write_side && reopen_wclk > wside_reopen_max) wside_reopen_max = reopen_wclk;
        if (!reopen_write_side && reopen_rclk > rside_reopen_max) rside_reopen_max = reopen_rclk;
        reopen_count++;
        reopen_wait = 1'b0;
      end
    end
  end

  always @(posedge rclk) begin
    if (reopen_wait) reopen_rclk++;
  end

  task automatic reopen_start(bit write_side);
    reopen_wait = 1'b1;
    reopen_write_side = write_side;
    reopen_wclk = 0;
    reopen_rclk = 0;
  endtask

  always @(posedge wdom_rst_n) if (rdom_rst_n) reopen_start(1'b1);
  always @(posedge rdom_rst_n) if (wdom_rst_n) reopen_start(1'b0);

  // Wide FIFO writer and scoreboard push
  always @(posedge wclk or negedge wdom_rst_n) begin
    if (!wdom_rst_n) begin
      wide_wr_valid <= 1'b0;
      wide_wr_data  <= '0;
    end else begin
      cycle++;
      if (wide_wr_valid && wide_wr_ready) begin
        wide_expected.push_back(wide_wr_data);
      end
      if (wide_wr_valid && !wide_wr_ready) begin
        wide_full_cycles++;
      end
      if (!wide_wr_valid || wide_wr_ready) begin
        wide_wr_valid <= !stop_traffic && chance(wide_write_rate);
        wide_wr_data  <= wide_t'({$urandom, $urandom});
      end
    end
  end

  // Wide FIFO reader and check
  always @(posedge rclk or negedge rdom_rst_n) begin
    if (!rdom_rst_n) begin
      wide_rd_ready <= 1'b0;
    end else begin
      if (wide_rd_valid && wide_rd_ready) begin
        wide_taken++;
        if (wide_expected.size() == 0) begin
          check(1'b0, "wide FIFO gave an entry that was never written");
        end else begin
          automatic wide_t expected = wide_expected.pop_front();
          check(wide_rd_data == expected, $sformatf(
                "wide FIFO gave %h, expected %h", wide_rd_data, expected));
          wide_moved++;
        end
      end
      wide_rd_ready <= chance(wide_read_rate);
    end
  end

  // Narrow FIFO writer, on the other clock
  always @(posedge rclk or negedge rdom_rst_n) begin
    if (!rdom_rst_n) begin
      narrow_wr_valid <= 1'b0;
      narrow_wr_data  <= '0;
    end else begin
      if (narrow_wr_valid && narrow_wr_ready) begin
        narrow_expected.push_back(narrow_wr_data);
      end
      if (narrow_wr_valid && !narrow_wr_ready) begin
        narrow_full_cycles++;
      end
      if (!narrow_wr_valid || narrow_wr_ready) begin
        narrow_wr_valid <= !stop_traffic && chance(narrow_write_rate);
        narrow_wr_data  <= narrow_t'($urandom);
      end
    end
  end

  // Narrow FIFO reader
  always @(posedge wclk or negedge wdom_rst_n) begin
    if (!wdom_rst_n) begin
      narrow_rd_ready <= 1'b0;
    end else begin
      if (narrow_rd_valid && narrow_rd_ready) begin
        narrow_taken++;
        if (narrow_expected.size() == 0) begin
          check(1'b0, "narrow FIFO gave an entry that was never written");
        end else begin
          automatic narrow_t expected = narrow_expected.pop_front();
          check(narrow_rd_data == expected, $sformatf(
                "narrow FIFO gave %h, expected %h", narrow_rd_data, expected));
          narrow_moved++;
        end
      end
      narrow_rd_ready <= chance(narrow_read_rate);
    end
  end

  // Handshake source: one request at a time, offered only while the side is open, and its
  // answer checked against the sent request
  logic src_offer;
  req_t src_offer_data;

  assign src_req_valid = src_offer && w_open;
  assign src_req_data  = src_offer_data;

  always @(posedge wclk or negedge wdom_rst_n) begin
    if (!wdom_rst_n) begin
      src_offer      <= 1'b0;
      src_offer_data <= '0;
      hs_wait = 0;
      hs_outstanding = 1'b0;
    end else begin
      if (src_req_valid) begin
        hs_sent = src_offer_data;
        hs_outstanding = 1'b1;
        hs_wait = 0;
      end
      // Request data counts only in its request cycle
      src_offer      <= 1'b0;
      src_offer_data <= req_t'({$urandom, $urandom});
      if (src_rsp_valid) begin
        check(hs_outstanding, "handshake answered with no request outstanding");
        check(src_rsp_data == response_of(hs_sent), $sformatf(
              "handshake answer %h, expected %h", src_rsp_data, response_of(hs_sent)));
        hs_outstanding = 1'b0;
        handshakes++;
      end else if (hs_outstanding && !w_open) begin
        // A request is lost when the crossing closes before its answer
        hs_outstanding = 1'b0;
      end else if (hs_outstanding) begin
        hs_wait++;
        if (hs_wait == HandshakeLimit) begin
          check(1'b0, "handshake request never answered");
        end
      end
      if (!hs_outstanding && !src_req_valid && w_open && !src_req_busy &&
          (request_once || (!stop_traffic && chance(
              request_rate
          )))) begin
        src_offer      <= 1'b1;
        src_offer_data <= req_t'({$urandom, $urandom, hs_sequence});
        hs_sequence++;
        request_once = 1'b0;
      end
    end
  end

  // Handshake destination: answer after a random delay
  int   dst_delay;
  logic dst_pending;

  always @(posedge rclk or negedge rdom_rst_n) begin
    if (!rdom_rst_n) begin
      dst_rsp_valid <= 1'b0;
      dst_rsp_data  <= '0;
      dst_pending = 1'b0;
    end else begin
      dst_rsp_valid <= 1'b0;
      if (!rd_rst_n) begin
        dst_pending = 1'b0;
      end
      if (dst_req_valid) begin
        hs_requests_taken++;
        check(!dst_pending, "second handshake request before the answer");
        check(dst_req_data == hs_sent, $sformatf(
              "handshake delivered %h, expected %h", dst_req_data, hs_sent));
        check(!hs_delivered_any || (dst_req_data[15:0] != hs_delivered), $sformatf(
              "handshake request %h delivered twice", dst_req_data));
        hs_delivered = dst_req_data[15:0];
        hs_delivered_any = 1'b1;
        dst_pending = 1'b1;
        dst_delay = between(0, 6);
      end else if (dst_pending) begin
        if (dst_delay == 0) begin
          dst_rsp_valid <= 1'b1;
          dst_rsp_data  <= response_of(dst_req_data);
          dst_pending = 1'b0;
        end else begin
          dst_delay--;
        end
      end
    end
  end

  // Synchronizer: each output equals the input sampled two clocks before
  int sync_edges;
  logic [SyncWidth-1:0] sync_seen_1;
  logic [SyncWidth-1:0] sync_seen_2;

  always @(posedge wclk or negedge wdom_rst_n) begin
    if (!wdom_rst_n) begin
      sync_in <= '0;
    end else if (chance(sync_rate)) begin
      sync_in <= SyncWidth'($urandom);
    end
  end

  always @(posedge rclk or negedge rdom_rst_n) begin
    if (!rdom_rst_n) begin
      sync_edges  = 0;
      sync_seen_1 = '0;
      sync_seen_2 = '0;
    end else begin
      if (sync_edges >= 2) begin
        check(sync_out == sync_seen_2, $sformatf(
              "synchronizer gave %h, expected %h from two clocks before", sync_out, sync_seen_2));
        sync_checks++;
      end else begin
        sync_edges++;
      end
      sync_seen_2 = sync_seen_1;
      sync_seen_1 = sync_in;
    end
  end

  // Reset pulses of one side, at a point spread over the other clock's cycle
  task automatic side_reset(bit write_side, int length);
    if (write_side) begin
      @(posedge rclk);
      #(5 + 10 * between(0, rclk_half / 5 - 1));
      wside_rst_n = 1'b0;
      wside_resets++;
    end else begin
      @(posedge wclk);
      #(5 + 10 * between(0, wclk_half / 5 - 1));
      rside_rst_n = 1'b0;
      rside_resets++;
    end
    #(10 * length + 5);
    if (write_side) begin
      wside_rst_n = 1'b1;
    end else begin
      rside_rst_n = 1'b1;
    end
  endtask

  // Early pointer cases. Each resets one side with its crossings idle, while one synchronizer
  // of the other side resolves a cycle early: its output is forced to its first stage from
  // before the reset until the other side has seen the reset state and closed. The reset lands
  // in the middle of that side's clock cycle, so its state synchronizer takes two edges and the
  // forced one a single edge. No entry, request or response may come out meanwhile.
  task automatic settle();
    stop_traffic = 1'b1;
    request_once = 1'b0;
    wide_read_rate = 100;
    narrow_read_rate = 100;
    repeat (100) @(negedge wclk);
    check(
        w_open && r_open && !src_req_busy && !hs_outstanding && wide_expected.size() == 0 &&
              narrow_expected.size() == 0,
        "crossings idle and open before an early pointer case");
  endtask

  // Write one clock of traffic of the given kinds, then settle again
  task automatic nudge(bit wide, bit narrow, bit request);
    wide_write_rate = wide ? 100 : 0;
    narrow_write_rate = narrow ? 100 : 0;
    request_rate = 0;
    request_once = request;
    stop_traffic = !(wide || narrow);
    @(negedge wclk);
    @(negedge rclk);
    settle();
  endtask

  task automatic write_side_reset_at_read_edge();
    @(posedge rclk);
    #5;
    wside_rst_n = 1'b0;
  endtask

  task automatic read_side_reset_at_write_edge();
    @(posedge wclk);
    #5;
    rside_rst_n = 1'b0;
  endtask

  // Count the edges of a side that is still open after the other side's reset, then release
  // the reset and wait until both sides are open again
  task automatic early_case_end(bit write_side, output int open_edges);
    open_edges = 0;
    if (write_side) begin
      while (r_open) begin
        @(posedge rclk);
        #1;
        if (r_open) open_edges++;
      end
    end else begin
      while (w_open) begin
        @(posedge wclk);
        #1;
        if (w_open) open_edges++;
      end
    end
  endtask

  task automatic early_case_reopen(string what);
    repeat (8) @(negedge wclk);
    wside_rst_n = 1'b1;
    rside_rst_n = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 2000 && !(w_open && r_open); wait_cycles++) begin
      @(negedge wclk);
    end
    check(w_open && r_open, $sformatf("%s: both sides open again", what));
  endtask

  task automatic early_wide_pointer();
    string what = "write side reset, wide FIFO pointer early";
    int taken;
    int errors;
    int open_edges;
    settle();
    for (int tries = 0; tries < 16 && u_wide.rd_gray_q == '0; tries++) nudge(1, 0, 0);
    check(u_wide.rd_gray_q != '0, $sformatf("%s: read pointer away from zero", what));
    taken  = wide_taken;
    errors = failed;
    force u_wide.u_wr_gray_sync.out_sync = u_wide.u_wr_gray_sync.sync_meta_q;
    write_side_reset_at_read_edge();
    early_case_end(1'b1, open_edges);
    @(posedge rclk);
    #1;
    release u_wide.u_wr_gray_sync.out_sync;
    check(open_edges == 1, $sformatf(
          "%s: read side open %0d edges after the reset, not 1", what, open_edges));
    check(wide_taken == taken && failed == errors, $sformatf(
          "%s: %0d entries taken from the empty FIFO", what, wide_taken - taken));
    early_case_reopen(what);
    $display("tb_dmc_cdc: %s done", what);
  endtask

  task automatic early_narrow_pointer();
    string what = "read side reset, narrow FIFO pointer early";
    int taken;
    int errors;
    int open_edges;
    settle();
    for (int tries = 0; tries < 16 && u_narrow.rd_gray_q == '0; tries++) nudge(0, 1, 0);
    check(u_narrow.rd_gray_q != '0, $sformatf("%s: read pointer away from zero", what));
    taken  = narrow_taken;
    errors = failed;
    force u_narrow.u_wr_gray_sync.out_sync = u_narrow.u_wr_gray_sync.sync_meta_q;
    read_side_reset_at_write_edge();
    early_case_end(1'b0, open_edges);
    @(posedge wclk);
    #1;
    release u_narrow.u_wr_gray_sync.out_sync;
    check(open_edges == 1, $sformatf(
          "%s: write side open %0d edges after the reset, not 1", what, open_edges));
    check(narrow_taken == taken && failed == errors, $sformatf(
          "%s: %0d entries taken from the empty FIFO", what, narrow_taken - taken));
    early_case_reopen(what);
    $display("tb_dmc_cdc: %s done", what);
  endtask

  task automatic early_request_toggle();
    string what = "write side reset, request toggle early";
    int taken;
    int errors;
    int open_edges;
    settle();
    if (!u_handshake.src_req_toggle_q) nudge(0, 0, 1);
    check(u_handshake.src_req_toggle_q, $sformatf("%s: request toggle set", what));
    taken  = hs_requests_taken;
    errors = failed;
    force u_handshake.u_req_sync.out_sync = u_handshake.u_req_sync.sync_meta_q;
    write_side_reset_at_read_edge();
    early_case_end(1'b1, open_edges);
    repeat (2) @(posedge rclk);
    #1;
    release u_handshake.u_req_sync.out_sync;
    check(open_edges == 1, $sformatf(
          "%s: destination open %0d edges after the reset, not 1", what, open_edges));
    check(hs_requests_taken == taken && failed == errors, $sformatf(
          "%s: %0d requests delivered again", what, hs_requests_taken - taken));
    early_case_reopen(what);
    $display("tb_dmc_cdc: %s done", what);
  endtask

  task automatic early_response_toggle();
    string what = "read side reset, response toggle early";
    int answered;
    int errors;
    int open_edges;
    settle();
    if (!u_handshake.dst_rsp_toggle_q) nudge(0, 0, 1);
    check(u_handshake.dst_rsp_toggle_q, $sformatf("%s: response toggle set", what));
    answered = handshakes;
    errors   = failed;
    force u_handshake.u_rsp_sync.out_sync = u_handshake.u_rsp_sync.sync_meta_q;
    read_side_reset_at_write_edge();
    early_case_end(1'b0, open_edges);
    repeat (2) @(posedge wclk);
    #1;
    release u_handshake.u_rsp_sync.out_sync;
    check(open_edges == 1, $sformatf(
          "%s: source open %0d edges after the reset, not 1", what, open_edges));
    check(handshakes == answered && failed == errors, $sformatf(
          "%s: %0d responses with no request", what, handshakes - answered));
    early_case_reopen(what);
    $display("tb_dmc_cdc: %s done", what);
  endtask

  task automatic new_phase();
    wclk_half = 10 * between(3, 14);
    rclk_half = 10 * between(3, 14);
    wide_write_rate = between(5, 100);
    wide_read_rate = chance(20) ? between(1, 10) : between(20, 100);
    narrow_write_rate = between(5, 100);
    narrow_read_rate = chance(20) ? between(1, 10) : between(20, 100);
    request_rate = between(5, 100);
    sync_rate = between(5, 50);
    reset_often = chance(25);
  endtask

  // A falling edge at the start resets every flop from any start state
  initial begin
    wside_rst_n  = 1'b1;
    rside_rst_n  = 1'b1;
    stop_traffic = 1'b0;
    request_once = 1'b0;
    #1;
    wside_rst_n = 1'b0;
    rside_rst_n = 1'b0;
    new_phase();
    #1005;
    wside_rst_n = 1'b1;
    rside_rst_n = 1'b1;

    for (phase = 0; phase < Phases; phase++) begin
      new_phase();
      $display("tb_dmc_cdc: phase %0d, half periods %0d and %0d, rates %0d/%0d %0d/%0d", phase,
               wclk_half, rclk_half, wide_write_rate, wide_read_rate, narrow_write_rate,
               narrow_read_rate);
      repeat (PhaseCycles) begin
        @(negedge wclk);
        // Some phases reset often, so that a reset also lands in the handshake of the last one
        if (reset_often ? chance(2) : (chance(1) && chance(10))) begin
          side_reset(chance(50), chance(30) ? 0 : between(1, 40));
        end
      end
      $display(
          "tb_dmc_cdc: phase %0d done, %0d wide and %0d narrow moved, %0d handshakes, %0d resets",
          phase, wide_moved, narrow_moved, handshakes, resets);
    end

    // Drain both FIFOs and the handshake
    $display("tb_dmc_cdc: drain");
    stop_traffic = 1'b1;
    wide_read_rate = 100;
    narrow_read_rate = 100;
    repeat (200) @(negedge wclk);
    check(wide_expected.size() == 0, $sformatf(
          "%0d wide entries never came out", wide_expected.size()));
    check(narrow_expected.size() == 0, $sformatf(
          "%0d narrow entries never came out", narrow_expected.size()));
    check(!wide_rd_valid && !narrow_rd_valid, "a FIFO still offers an entry after the drain");
    check(!hs_outstanding && !src_req_busy, "handshake still busy after the drain");

    // Early pointer cases
    $display("tb_dmc_cdc: early pointer cases");
    early_wide_pointer();
    early_narrow_pointer();
    early_request_toggle();
    early_response_toggle();

    // The run must have met every case
    check(wide_moved > 10000, $sformatf("only %0d wide entries moved", wide_moved));
    check(narrow_moved > 10000, $sformatf("only %0d narrow entries moved", narrow_moved));
    check(wide_full_cycles > 1000, "wide FIFO hardly ever full");
    check(narrow_full_cycles > 1000, "narrow FIFO hardly ever full");
    check(handshakes > 1000, $sformatf("only %0d handshakes", handshakes));
    check(resets > 10, $sformatf("only %0d resets", resets));
    check(wside_resets > 5 && rside_resets > 5, $sformatf(
          "only %0d write side and %0d read side resets", wside_resets, rside_resets));
    check(closed_checks > 50, $sformatf("only %0d closed cycles", closed_checks));
    check(reopen_count > 10, $sformatf("only %0d reopenings", reopen_count));
    check(sync_checks > 1000, $sformatf("only %0d synchronizer checks", sync_checks));
    $display(
        "tb_dmc_cdc: %0d wide and %0d narrow entries, %0d handshakes, %0d resets, %0d entries lost",
        wide_moved, narrow_moved, handshakes, resets, lost);
    $display("tb_dmc_cdc: open again at most %0d write clocks after a write side reset",
             wside_reopen_max);
    $display("tb_dmc_cdc: open again at most %0d read clocks after a read side reset",
             rside_reopen_max);
    $display("tb_dmc_cdc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmc_cdc: FAIL");
    end
    $finish;
  end

  // Cycle watchdog, so that a hang ends as a failure
  int unsigned watchdog_cycles;
  int unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 400000;
    watchdog_cycles = 0;
    forever begin
      @(posedge wclk);
      watchdog_cycles++;
      if (watchdog_cycles >= watchdog_limit) begin
        failed++;
        $error("tb_dmc_cdc: no end after %0d cycles", watchdog_limit);
        $display("tb_dmc_cdc: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

  final $display("tb_dmc_cdc: ran %0d cycles", watchdog_cycles);

endmodule
