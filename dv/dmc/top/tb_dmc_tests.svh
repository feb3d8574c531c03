// Data path tests of the DRAM controller testbench

// Write one line and wait for its B
task automatic write_wait(input int port, input logic [IdWidth-1:0] id,
                          input logic [AddrWidth-1:0] addr, input logic [511:0] data,
                          input logic [63:0] strb, output logic [1:0] resp);
  int handle;
  bit done;
  handle = start_write(port, id, addr, data, strb);
  wait_handle(port, handle, 40000, done);
  resp = done ? worst_resp(port, handle) : 2'bxx;
  if (!done) note($sformatf("write to %h on port %0d not answered", addr, port));
endtask

task automatic read_wait(input int port, input logic [IdWidth-1:0] id,
                         input logic [AddrWidth-1:0] addr, output logic [511:0] data,
                         output logic [1:0] resp);
  int handle;
  bit done;
  handle = start_read(port, id, addr);
  wait_handle(port, handle, 40000, done);
  data = line_data(port, handle);
  resp = done ? worst_resp(port, handle) : 2'bxx;
  if (!done) note($sformatf("read of %h on port %0d not answered", addr, port));
endtask

// Per-channel counters against the device models
task automatic check_counters(input string what);
  logic [31:0] value;
  for (int channel = 0; channel < NumChannels; channel++) begin
    longint count_before;
    longint count_after;
    count_before = device_refreshes(channel);
    reg_read(RegChanCountBase + ApbAddrWidth'(channel * ChanCountStride) + 12'h10, value);
    count_after = device_refreshes(channel);
    check(longint'(value) >= count_before && longint'(value) <= count_after, $sformatf(
          "%s: REFRESHES of channel %0d is %0d, the device saw %0d to %0d",
          what,
          channel,
          value,
          count_before,
          count_after
          ));
  end
endtask

function automatic longint device_refreshes(int channel);
  if (channel == 0) return g_chan[0].u_dram.refab_count + g_chan[0].u_dram.refpb_count;
  return g_chan[1].u_dram.refab_count + g_chan[1].u_dram.refpb_count;
endfunction

task automatic test_smoke();
  logic [ 31:0] value;
  logic [511:0] data;
  logic [511:0] back;
  logic [  1:0] resp;
  power_on();
  reg_read(RegId, value);
  check(value == DmcIdValue, $sformatf("ID reads %h", value));
  reg_read(RegVersion, value);
  check(value == DmcVersionValue, $sformatf("VERSION reads %h", value));
  init_dram();
  reg_read(RegStatus, value);
  check(value[2:0] == 3'd2 && value[8], $sformatf("STATUS %h shows Normal and initialized", value));
  data = random_line();
  write_wait(0, 6'h01, line_addr(0, 5), data, '1, resp);
  check(resp == RespOkay, "line write answered OKAY");
  read_wait(1, 6'h02, line_addr(0, 5), back, resp);
  check(resp == RespOkay && back == data, "line read returns the written data");
  read_wait(2, 6'h03, line_addr(0, 6), back, resp);
  check(resp == RespOkay, "read of an unwritten line answered OKAY");
  reg_read(RegChanCountBase, value);
  reg_read(RegChanCountBase + ApbAddrWidth'(ChanCountStride), data[31:0]);
  check(value + data[31:0] == 2, $sformatf(
        "READS counters add up to 2 (%0d + %0d)", value, data[31:0]));
endtask

// Random bursts on four ports with R and B backpressure
task automatic test_random();
  power_on();
  init_dram();
  for (int port = 0; port < NumPorts; port++) begin
    set_rready(port, 70);
    set_bready(port, 70);
  end
  note("narrow, unaligned and wrapping bursts");
  all_ports_traffic(300, line_addr(0, 0), 40'h8000, 50, 40, 0);
  note("line bursts over a wider span");
  all_ports_traffic(300, line_addr(1, 0), 40'h4_0000, 40, 30, 1);
  drain_check("random traffic", 50000);
endtask

// Random traffic with MR4 polled every 1,024 DFI clocks
task automatic test_random_mr4();
  cfg_mr4_interval = 16;
  test_random();
endtask

// Reads and writes of several ports meeting on a few lines
task automatic test_same_line();
  power_on();
  init_dram();
  for (int port = 0; port < NumPorts; port++) begin
    set_rready(port, 80);
    set_bready(port, 60);
  end
  all_ports_traffic(250, line_addr(0, 0), 40'h100, 50, 50, 1);
  all_ports_traffic(150, line_addr(0, 0), 40'h100, 50, 50, 0);
  drain_check("same-line traffic", 50000);
endtask

// Row hits and conflicts in a few banks of both channels
task automatic test_rows();
  bit done;
  power_on();
  init_dram();
  for (int n = 0; n < 600; n++) begin
    int port;
    logic [AddrWidth-1:0] addr;
    logic [63:0] strb;
    logic [IdWidth-1:0] id;
    port = n % NumPorts;
    id = 6'($urandom_range(15));
    addr =
        place_addr($urandom_range(1), $urandom_range(1), 16 + $urandom_range(3), $urandom_range(7));
    strb = {$urandom(), $urandom()} | 64'hFFFF_0000_FFFF_0000;
    if ($urandom_range(99) < 35) void'(start_write(port, id, addr, random_line(), strb));
    else void'(start_read(port, id, addr));
    if (n % 64 == 63) drain(20000, done);
  end
  drain_check("row hits and conflicts", 50000);
endtask

// Partial writes: one half masked, both halves, no strobes, then read back
task automatic test_partial();
  logic [511:0] expect_line;
  logic [511:0] data;
  logic [511:0] back;
  logic [63:0] strb;
  logic [1:0] resp;
  bit good;
  power_on();
  init_dram();
  for (int n = 0; n < 24; n++) begin
    logic [AddrWidth-1:0] addr;
    addr = line_addr(0, 64 * n + 3);
    expect_line = random_line();
    write_wait(n % 4, 6'(n), addr, expect_line, '1, resp);
    for (int step = 0; step < 5; step++) begin
      data = random_line();
      case (step)
        0: strb = {32'hFFFF_FFFF, 32'h0};
        1: strb = {32'h0, {$urandom()} & 32'h0F0F_F0F0};
        2: strb = {$urandom(), $urandom()};
        3: strb = {32'hFFFF_FFFF, $urandom()};
        default: strb = '0;
      endcase
      write_wait((n + step) % 4, 6'(n), addr, data, strb, resp);
      for (int index = 0; index < 64; index++) begin
        if (strb[index]) expect_line[index*8+:8] = data[index*8+:8];
      end
    end
    read_wait((n + 1) % 4, 6'(n), addr, back, resp);
    good = resp == RespOkay && back == expect_line;
    if (!good || n % 8 == 0) check(good, $sformatf("partial writes to line %h read back", addr));
  end

  // Partial then full-line writes back to back, then a read
  for (int n = 0; n < 16; n++) begin
    int first;
    int second;
    logic [AddrWidth-1:0] addr;
    addr = line_addr(2, 32 * n);
    data = random_line();
    expect_line = random_line();
    first = start_write(0, 6'h3, addr, data, 64'h0000_FFFF_0000_00FF);
    second = start_write(0, 6'h4, addr, expect_line, '1);
    drain(20000, good);
    read_wait(1, 6'h3, addr, back, resp);
    if (back != expect_line || n == 0) begin
      check(back == expect_line, $sformatf("full-line write after a partial one wins at %h", addr));
    end
  end
  drain_check("partial writes", 20000);
endtask

// Refused bursts and their order against good ones
typedef struct {
  bit write;
  logic [AddrWidth-1:0] addr;
  int len;
  int size;
  logic [1:0] kind;
  logic [1:0] resp;
  string what;
} burst_case_t;

task automatic test_burst_errors();
  burst_case_t cases[$];
  int handles[$];
  bit done;
  power_on();
  init_dram();
  cases.push_back('{0, OutsideBase + 40'h40, 1, 5, BurstIncr, RespDecErr, "read outside"});
  cases.push_back('{1, OutsideBase + 40'h80, 1, 5, BurstIncr, RespDecErr, "write outside"});
  cases.push_back('{0, 40'h0, 0, 2, BurstIncr, RespDecErr, "read below the window"});
  cases.push_back('{0, line_addr(0, 3) + 40'h20, 1, 5, BurstIncr, RespSlvErr,
                  "read leaving its line"});
  cases.push_back('{1, line_addr(0, 4) + 40'h38, 3, 2, BurstIncr, RespSlvErr,
                  "narrow write leaving its line"});
  cases.push_back('{0, line_addr(0, 5), 2, 4, BurstFixed, RespSlvErr, "FIXED read of 3 beats"});
  cases.push_back('{1, line_addr(0, 6), 1, 5, BurstFixed, RespSlvErr, "FIXED write of 2 beats"});
  cases.push_back('{0, line_addr(0, 7), 3, 5, BurstWrap, RespSlvErr, "WRAP of 128 bytes"});
  cases.push_back('{0, line_addr(0, 8) + 40'h20, 1, 5, BurstWrap, RespOkay, "WRAP in a line"});
  cases.push_back('{1, line_addr(0, 9) + 40'h8, 7, 3, BurstWrap, RespOkay,
                  "narrow WRAP write in a line"});
  cases.push_back('{0, line_addr(0, 10) + 40'h5, 3, 3, BurstIncr, RespOkay, "unaligned narrow read"
                  });
  cases.push_back('{0, line_addr(0, 11) + 40'h7, 0, 0, BurstFixed, RespOkay,
                  "FIXED single byte read"});
  cases.push_back('{1, line_addr(0, 12) + 40'h21, 0, 4, BurstIncr, RespOkay, "unaligned write"});

  // Same ID for all, so an early error answer shows as an order fault
  for (int round = 0; round < 3; round++) begin
    foreach (cases[n]) begin
      int port;
      port = (n + round) % NumPorts;
      handles.push_back(start_read(port, 6'h9, line_addr(1, n + 16 * round)));
      handles.push_back(
          start_burst(
          port, cases[n].write, 6'h9, cases[n].addr, cases[n].len, cases[n].size, cases[n].kind));
    end
  end

  // An exclusive read is answered OKAY
  begin
    int handle;
    handle = start_req(2, 0, 0, 6'h11, line_addr(0, 20), '0, '0, 1, 5, BurstIncr, 1);
    drain(40000, done);
    check(done && worst_resp(2, handle) == RespOkay, "exclusive read answered OKAY");
  end
  drain_check("refused bursts", 40000);
  begin
    longint refused;
    refused = 0;
    for (int port = 0; port < NumPorts; port++) begin
      longint count;
      `DMC_MON_GET(port, count, error_reads)
      refused += count;
      `DMC_MON_GET(port, count, error_writes)
      refused += count;
    end
    check(refused == 3 * 8, $sformatf("%0d bursts refused with DECERR or SLVERR, 24 due", refused));
  end
endtask

// Reads of one ID alternate channels while banks refresh
task automatic test_same_id();
  bit done;
  power_on();
  init_dram();
  fork
    begin
      for (int n = 0; n < 400; n++) begin
        void'(start_read(0, 6'h5, line_addr(0, n)));
        if (n % 2 == 0) void'(start_read(1, 6'h5, line_addr(3, 2 * n)));
        if (n % 50 == 49) repeat (100) @(posedge aclk);
      end
    end
    port_traffic(2, 300, line_addr(2, 0), 40'h2_0000, 30, 0, 1);
    port_traffic(3, 300, line_addr(2, 0), 40'h2_0000, 30, 0, 1);
  join
  drain_check("same-ID reads", 50000);
  check(
      g_chan[0].u_dram.refpb_count + g_chan[0].u_dram.refab_count > 0 &&
        g_chan[1].u_dram.refpb_count + g_chan[1].u_dram.refab_count > 0,
      "banks refreshed while the reads ran");
endtask

// Lines per microsecond of ports 0, 2 and 3 streaming reads
task automatic stream_rate(input int lines, output real rate);
  longint start;
  bit done;
  start = aclk_cycle;
  fork
    for (int n = 0; n < lines; n++) void'(start_read(0, 6'(n % 16), line_addr(0, n)));
    for (int n = 0; n < lines; n++) void'(start_read(2, 6'(n % 16), line_addr(2, n)));
    for (int n = 0; n < lines; n++) void'(start_read(3, 6'(n % 16), line_addr(3, n)));
  join
  for (int port = 0; port < NumPorts; port++) begin
    if (port == 1) continue;
    for (int waited = 0; waited < 100000 && live_bursts(port) != 0; waited++) @(posedge aclk);
  end
  rate = 3.0 * lines / (real'(aclk_cycle - start) * AclkHalf * 2.0 / 1.0e6);
endtask

// One port holds RREADY low while the others stream (D5)
task automatic test_credits();
  real free_rate;
  real held_rate;
  bit  done;
  power_on();
  init_dram();
  stream_rate(400, free_rate);
  set_rready(1, 0);
  for (int n = 0; n < 60; n++) void'(start_read(1, 6'(n % 8), line_addr(1, n)));
  repeat (400) @(posedge aclk);
  stream_rate(400, held_rate);
  note($sformatf(
       "ports 0, 2, 3 read %0.1f lines per us with port 1 taking R, %0.1f with it held",
       free_rate,
       held_rate
       ));
  check(held_rate > 0.0 && live_bursts(0) == 0 && live_bursts(2) == 0 && live_bursts(3) == 0,
        "other ports keep streaming while port 1 holds RREADY low");
  check(live_bursts(1) != 0, "port 1's reads wait while it holds RREADY low");
  set_rready(1, 100);
  drain_check("credits", 40000);
endtask

// Reads of one port kept ready until load_stop
bit load_stop;

task automatic read_load(input int port);
  int n;
  n = 0;
  while (!load_stop) begin
    if (live_bursts(port) < 48) begin
      void'(start_read(port, 6'(n % 16), line_addr(port, $urandom_range(4095))));
      n++;
    end else begin
      @(posedge aclk);
    end
  end
endtask

// Write-back then re-read of one line with reads always ready (D3)
task automatic test_writeback_reread();
  logic [511:0] data;
  logic [511:0] back;
  logic [1:0] resp;
  longint worst;
  power_on();
  init_dram();
  load_stop = 0;
  worst = 0;
  fork
    begin
      for (int round = 0; round < 12; round++) begin
        longint start;
        logic [AddrWidth-1:0] addr;
        addr = line_addr(0, 97 * round);
        data = random_line();
        write_wait(0, 6'h20, addr, data, '1, resp);
        start = aclk_cycle;
        read_wait(0, 6'h21, addr, back, resp);
        if (aclk_cycle - start > worst) worst = aclk_cycle - start;
        check(resp == RespOkay && back == data, $sformatf(
              "re-read of written line %0d returns its data after %0d aclk cycles",
              round,
              aclk_cycle - start
              ));
      end
      load_stop = 1;
    end
    read_load(1);
    read_load(2);
    read_load(3);
  join
  note($sformatf("longest write-back re-read %0d aclk cycles", worst));
  drain_check("write-back re-read", 40000);
endtask

// W1, R1, W2 on one line from two ports: R1 returns W1's data (D4)
task automatic test_w1r1w2();
  logic [511:0] first;
  logic [511:0] second;
  logic [511:0] expect_line;
  logic [63:0] partial_strb;
  logic [1:0] resp;
  int read_handle;
  bit done;
  power_on();
  init_dram();
  partial_strb = 64'hFFFF_FFFF_0000_FFFF;
  for (int round = 0; round < 16; round++) begin
    logic [AddrWidth-1:0] addr;
    addr = line_addr(0, 33 * round + 1);

    // Keep the channel busy so the write waits in its queue
    for (int n = 0; n < 24; n++) void'(start_read(2, 6'(n % 4), line_addr(2, 32 * n + round)));
    first = random_line();
    second = random_line();
    expect_line = first;
    if (round % 2 == 1) begin
      logic [511:0] base;
      base = random_line();
      write_wait(3, 6'h7, addr, base, '1, resp);
      for (int index = 0; index < 64; index++) begin
        if (!partial_strb[index]) expect_line[index*8+:8] = base[index*8+:8];
      end
    end
    write_wait(0, 6'h7, addr, first, round % 2 == 0 ? '1 : partial_strb, resp);
    read_handle = start_read(1, 6'h8, addr);
    repeat (40) @(posedge aclk);
    void'(start_write(0, 6'h7, addr, second, '1));
    wait_handle(1, read_handle, 40000, done);
    check(done && worst_resp(1, read_handle) == RespOkay && line_data(1, read_handle
          ) == expect_line, $sformatf("R1 of round %0d returns W1's data, not W2's", round));
    drain(40000, done);
  end
  drain_check("W1 R1 W2", 40000);
endtask

// aclk reset alone with reads queued, then an AR of the same ID at once (D7)
task automatic test_aclk_reset();
  logic [511:0] data;
  logic [511:0] back;
  logic [1:0] resp;
  int handle;
  bit done;
  power_on();
  init_dram();
  data = random_line();
  write_wait(2, 6'h1, line_addr(2, 7), data, '1, resp);
  for (int round = 0; round < 3; round++) begin
    set_rready(0, 0);
    for (int n = 0; n < 40; n++) void'(start_read(0, 6'h0, line_addr(0, 2 * n + round)));
    for (int n = 0; n < 8; n++) begin
      void'(start_write(1, 6'h3, line_addr(1, n), random_line(), '1));
    end
    repeat (150 + 50 * round) @(posedge aclk);
    note("aclk reset pulse");
    @(negedge aclk);
    aresetn = 1'b0;
    repeat (3) @(posedge aclk);
    @(negedge aclk);
    aresetn = 1'b1;
    set_rready(0, 100);
    handle = start_read(0, 6'h0, line_addr(2, 7));
    wait_handle(0, handle, 40000, done);
    back = line_data(0, handle);
    check(done && worst_resp(0, handle) == RespOkay && back == data, $sformatf(
          "AR of ID 0 right after the aclk reset returns its own line (round %0d)", round));
  end
  all_ports_traffic(100, line_addr(1, 0), 40'h1000, 50, 20, 1);
  drain_check("aclk reset", 40000);
endtask

// core_clk reset alone with writes queued, then an access at once
task automatic test_core_reset();
  logic [511:0] data;
  logic [511:0] back;
  logic [31:0] value;
  logic [1:0] resp;
  logic slverr;
  int handle;
  bit done;
  power_on();
  init_dram();
  data = random_line();
  write_wait(3, 6'h1, line_addr(3, 9), data, '1, resp);
  repeat (500) @(posedge aclk);
  allow_slverr(1);
  for (int n = 0; n < 12; n++) void'(start_write(n % 4, 6'h2, line_addr(0, n), random_line(), '1));
  for (int n = 0; n < 12; n++) void'(start_read(n % 4, 6'h4, line_addr(1, n)));
  repeat (30) @(posedge aclk);
  note("core_clk reset pulse");
  core_rst_n = 1'b0;
  model.core_reset();
  repeat (20) @(posedge aclk);
  reg_read_status(RegStatus, value, slverr);
  check(slverr && value == 0, "register read during core reset answered PSLVERR with zero");
  drain(2000, done);
  check(done, "requests that had crossed answered during core reset");

  // The first access after the reset sees CONFIG at its reset value, a window at address zero
  g_port[2].u_monitor.window_base = 9'h000;
  g_port[2].u_monitor.check_data = 0;
  core_rst_n = 1'b1;
  handle = start_read(2, 6'h9, line_addr(3, 9) - WindowBase);
  repeat (200) @(posedge aclk);
  allow_slverr(0);
  init_dram();
  wait_handle(2, handle, 40000, done);
  back = line_data(2, handle);
  check(done && worst_resp(2, handle) == RespOkay && back == data,
        "read issued right after core reset returns data written before it");
  g_port[2].u_monitor.window_base = WindowBaseField;
  g_port[2].u_monitor.check_data  = 1;
  all_ports_traffic(80, line_addr(0, 0), 40'h1000, 50, 20, 1);
  drain_check("core reset", 40000);
endtask

// Read data time-out: a dropped word, then a delayed line (D6)
task automatic test_dropped_word();
  logic [31:0] value;
  logic [31:0] log0;
  bit seen;
  bit done;
  power_on();
  init_dram();

  for (int round = 0; round < 2; round++) begin
    int channel;
    channel = round;
    allow_slverr(1);
    fork
      all_ports_traffic(120, line_addr(0, 0), 40'h2_0000, 20, 0, 1);
      begin
        repeat (400) @(posedge aclk);
        if (round == 0) g_chan[0].u_dram.drop_words = 1;
        else g_chan[1].u_dram.delay_line = 3 * int'(sets[active_set].rdlat_max) + 10;
        note($sformatf(
             "channel %0d %s", channel, round == 0 ? "drops a read word" : "delays a read line"));
      end
    join
    drain_check($sformatf("traffic around the time-out of channel %0d", channel), 40000);
    wait_irq(IrqRdTimeout, 4000, seen);
    check(seen, "RD_TIMEOUT raised");
    reg_read(RegStatus, value);
    check(value[12+channel] && !value[13-channel], $sformatf(
          "STATUS.STOPPED %b names channel %0d", value[13:12], channel));
    reg_read(RegErrAddrLo, log0);
    check(log0[31] && log0[28] == 1'(channel), $sformatf(
          "ERR_LOG0 %h valid for channel %0d", log0, channel));
    reg_write(RegErrAddrLo, 32'h8000_0000);
    reg_write(RegCtrl, 32'h8);
    for (int waited = 0; waited < 100; waited++) begin
      reg_read(RegStatus, value);
      if (value[13:12] == 2'b00) break;
      repeat (20) @(posedge aclk);
    end
    check(value[13:12] == 2'b00, "RECOVER restarts the channel");
    allow_slverr(0);
    all_ports_traffic(60, line_addr(1, 0), 40'h2_0000, 30, 0, 1);
    drain_check("traffic after recovery", 40000);
  end
endtask

// Refresh under traffic, per bank or all banks
task automatic refresh_traffic(input bit all_bank);
  logic [31:0] value;
  all_bank_refresh = all_bank;
  power_on();
  init_dram();
  for (int port = 0; port < NumPorts; port++) set_rready(port, 90);
  all_ports_traffic(1200, line_addr(0, 0), 40'h10_0000, 35, 20, 1);
  drain_check("refresh traffic", 40000);
  repeat (3000) @(posedge aclk);
  check_counters(all_bank ? "all-bank refresh" : "per-bank refresh");
  check((all_bank ? g_chan[0].u_dram.refpb_count : g_chan[0].u_dram.refab_count) == 0 || !all_bank,
        "only the chosen refresh kind is used");
  reg_read(RegRefreshDebt, value);
  note($sformatf(
       "REFRESH_DEBT %0d and %0d, device %0d and %0d",
       $signed(
           value[7:0]
       ),
       $signed(
           value[15:8]
       ),
       g_chan[0].u_dram.debt,
       g_chan[1].u_dram.debt
       ));
endtask

task automatic test_refresh_pb();
  refresh_traffic(0);
endtask

task automatic test_refresh_ab();
  refresh_traffic(1);
endtask

task automatic run_test(input string name);
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "random_mr4": test_random_mr4();
    "same_line": test_same_line();
    "rows": test_rows();
    "partial": test_partial();
    "burst_errors": test_burst_errors();
    "same_id": test_same_id();
    "credits": test_credits();
    "writeback_reread": test_writeback_reread();
    "w1r1w2": test_w1r1w2();
    "aclk_reset": test_aclk_reset();
    "core_reset": test_core_reset();
    "dropped_word": test_dropped_word();
    "refresh_pb": test_refresh_pb();
    "refresh_ab": test_refresh_ab();
    "perf_seq": test_perf_seq(0);
    "perf_random": test_perf_random(0);
    "perf_mix": test_perf_mix();
    "perf_latency": test_perf_latency();
    "perf_one_port": test_perf_one_port();
    "perf_slow": test_perf_random(1);
    "perf_partial": test_perf_partial();
    "perf_allbank": test_perf_seq(1);
    "switch_pairs": test_switch_pairs();
    "switch_phyupd": test_switch_phyupd();
    "switch_no_answer": test_switch_no_answer();
    "switch_debt": test_switch_debt();
    "switch_refused": test_switch_refused();
    "power": test_power();
    "mr4": test_mr4();
    "mr_cmd": test_mr_cmd();
    "switch_dropped": test_switch_dropped();
    "ctrlupd": test_ctrlupd();
    "reset_core_queued": test_reset_core_queued();
    "reset_apb_early": test_reset_apb_early();
    "reset_core_edges": test_reset_core_edges();
    "reset_aclk_edges": test_reset_aclk_edges();
    default: begin
      failed++;
      $error("tb_dmc: unknown test %s", name);
    end
  endcase
endtask
