// Performance tests of the DRAM controller testbench

bit feed_stop;
bit partial_both;
longint feed_count[NumPorts];

// Keep a master busy with reads or writes from an address generator until feed_stop
task automatic feed_port(input int port, input int kind, input int write_pct, input longint span);
  longint n;
  n = 0;
  feed_count[port] = 0;
  while (!feed_stop) begin
    if (live_bursts(port) < 56) begin
      logic [AddrWidth-1:0] addr;
      bit write;
      logic [63:0] strb;
      case (kind)
        0, 2: addr = line_addr(port, port * 128 + n);
        default: addr = line_addr(0, ({$urandom(), $urandom()} % span));
      endcase
      write = $urandom_range(99) < write_pct;
      strb  = '1;
      if (kind == 2) strb = partial_both ? {$urandom(), $urandom()} : {$urandom(), 32'hFFFF_FFFF};
      if (write) void'(start_write(port, 6'(n % 16), addr, random_line(), strb));
      else void'(start_read(port, 6'(n % 16), addr));
      n++;
      feed_count[port]++;
    end else begin
      @(posedge aclk);
    end
  end
endtask

// Bus use of both channels over a window of DFI clocks of the active set
task automatic measure_use(input int window, output real use_a, output real use_b);
  longint words_a;
  longint words_b;
  longint start;
  words_a = channel_words(0);
  words_b = channel_words(1);
  start   = dfi_clock;
  while (dfi_clock - start < window) @(posedge core_clk);
  use_a = real'(channel_words(0) - words_a) / real'(window);
  use_b = real'(channel_words(1) - words_b) / real'(window);
endtask

task automatic report_use(input string what, input real use_a, input real use_b, input real target);
  string goal;
  goal = target > 0.0 ? $sformatf("target %0.0f%%", 100.0 * target) : "no target at this set";
  note($sformatf(
       "perf %s: channel A %0.1f%%, channel B %0.1f%% of peak, %s",
       what,
       100.0 * use_a,
       100.0 * use_b,
       goal
       ));
  if (target > 0.0) begin
    check(use_a >= target && use_b >= target, $sformatf(
          "%s reaches %0.0f%% of peak per channel", what, 100.0 * target));
  end
endtask

// Streams on all ports: kind 0 sequential, 1 uniform random, 2 partial writes
task automatic run_streams(input int kind, input int write_pct, input longint span,
                           input int warmup, input int window, output real use_a,
                           output real use_b);
  feed_stop = 0;
  fork
    feed_port(0, kind, write_pct, span);
    feed_port(1, kind, write_pct, span);
    feed_port(2, kind, write_pct, span);
    feed_port(3, kind, write_pct, span);
    begin
      repeat (warmup) @(posedge core_clk);
      measure_use(window, use_a, use_b);
      feed_stop = 1;
    end
  join
endtask

task automatic test_perf_seq(input bit all_bank);
  real use_a;
  real use_b;
  all_bank_refresh = all_bank;
  power_on();
  init_dram();
  run_streams(0, 0, 0, 2000, 12000, use_a, use_b);
  report_use(all_bank ? "sequential reads, all-bank refresh" : "sequential reads", use_a, use_b,
             0.85);
  drain_check("sequential reads", 40000);
  note($sformatf(
       "largest refresh debt %0d and %0d", g_chan[0].u_dram.debt_max, g_chan[1].u_dram.debt_max));
endtask

task automatic test_perf_random(input int set);
  real use_a;
  real use_b;
  boot_set = set;
  power_on();
  init_dram();
  run_streams(1, 0, 64'h40_0000, 2000, 12000, use_a, use_b);
  report_use($sformatf("uniform random reads at the %s set", SetName[set]), use_a, use_b,
             set == 0 ? 0.55 : 0.0);
  drain_check("random reads", 40000);
endtask

task automatic test_perf_mix();
  real use_a;
  real use_b;
  power_on();
  init_dram();
  run_streams(1, 33, 64'h40_0000, 2000, 12000, use_a, use_b);
  report_use("random reads and full-line writes 2:1", use_a, use_b, 0.45);
  drain_check("mixed traffic", 40000);
endtask

// Unloaded reads to idle banks; a read that meets a refresh of its bank is left out
task automatic test_perf_latency();
  longint samples[$];
  longint sorted[$];
  real allowance;
  real worst;
  real median;
  timing_t t;
  int phy_latency;
  int discarded;
  int wanted;
  phy_latency = 3;
  cfg_page_idle = 8;
  wanted = 32;
  discarded = 0;
  power_on();
  init_dram();
  g_chan[0].u_dram.fixed_latency = phy_latency;
  g_chan[1].u_dram.fixed_latency = phy_latency;
  t = sets[0];
  for (int n = 0; n < 4 * wanted && samples.size() < wanted; n++) begin
    int ticket;
    int port;
    int channel;
    int bank;
    bit done;
    longint first;
    longint issued;
    longint start_clock;
    longint refreshed;
    longint refreshed_all;
    port = n % NumPorts;
    channel = n % 2;
    bank = n / 2 % NumBanks;
    repeat (300) @(posedge aclk);
    start_clock = dfi_clock;
    ticket = start_read(port, 6'h1, place_addr(channel, bank, 100 + n, n % 32));
    wait_handle(port, ticket, 20000, done);
    if (!done) check(0, $sformatf("unloaded read %0d answered", n));
    `DMC_BFM_GET(port, first, get_first_cycle(handle_of(ticket)))
    `DMC_BFM_GET(port, issued, get_addr_cycle(handle_of(ticket)))

    // Leave out a read whose bank was refreshed from RFC_PB or RFC_AB before its AR to its answer
    if (channel == 0) begin
      refreshed = g_chan[0].u_dram.bank_refpb[bank];
      refreshed_all = g_chan[0].u_dram.last_refab;
    end else begin
      refreshed = g_chan[1].u_dram.bank_refpb[bank];
      refreshed_all = g_chan[1].u_dram.last_refab;
    end
    if (refreshed_all >= start_clock - longint'(t.rfc_ab)) refreshed = refreshed_all;
    else if (refreshed < start_clock - longint'(t.rfc_pb)) refreshed = -1;
    if (refreshed >= 0) begin
      discarded++;
      note($sformatf(
           "read %0d to bank %0d of channel %0d met a refresh at DFI clock %0d, %0d aclk cycles left out",
           n,
           bank,
           channel,
           refreshed,
           first - issued
           ));
    end else begin
      samples.push_back(first - issued);
    end
  end
  check(samples.size() >= wanted, $sformatf(
        "%0d unloaded reads measured, %0d wanted", samples.size(), wanted));
  sorted = samples;
  sorted.sort();
  worst = real'(sorted[sorted.size()-1]) * 2.0 * AclkHalf;
  median = real'(sorted[sorted.size()/2]) * 2.0 * AclkHalf;
  allowance = real'(int'(t.rcd) + int'(t.rl) + 4 + phy_latency + 12) * SetPeriod[0] +
      8.0 * 2.0 * AclkHalf;
  note($sformatf(
       "perf unloaded read: AR to first R beat %0d to %0d aclk cycles, worst %0.1f ns, median %0.1f ns, %0d reads kept, %0d met a refresh and were left out, allowed %0.1f ns (RCD %0d, RL %0d, burst 4, PHY %0d, plus 12 DFI clocks and 8 aclk cycles)",
       sorted[0],
       sorted[sorted.size()-1],
       worst / 1000.0,
       median / 1000.0,
       samples.size(),
       discarded,
       allowance / 1000.0,
       t.rcd,
       t.rl,
       phy_latency
       ));
  check(worst <= allowance, "worst unloaded read latency within the specification's allowance");
  cfg_page_idle = 0;
endtask

// One port alone streaming reads over both channels (D1, D11)
task automatic test_perf_one_port();
  real use_a;
  real use_b;
  longint start;
  longint lines;
  real rate;
  power_on();
  init_dram();
  feed_stop = 0;
  fork
    feed_port(0, 0, 0, 0);
    begin
      repeat (2000) @(posedge core_clk);
      lines = g_port[0].u_monitor.read_lines_okay;
      start = aclk_cycle;
      measure_use(12000, use_a, use_b);
      lines = g_port[0].u_monitor.read_lines_okay - lines;
      rate = real'(lines) * 64.0 / (real'(aclk_cycle - start) * 2.0 * AclkHalf / 1000.0);
      feed_stop = 1;
    end
  join
  note($sformatf(
       "perf one port: %0.2f GB/s, channel A %0.1f%%, channel B %0.1f%% of peak; its R channel carries 12.3 GB/s",
       rate,
       100.0 * use_a,
       100.0 * use_b
       ));
  drain_check("one-port stream", 40000);
  check(g_port[0].u_monitor.errors == 0 && model.errors == 0,
        "every line of the one-port stream returned intact");
endtask

// Partial-write streams with reads waiting (D12)
task automatic test_perf_partial();
  real use_a;
  real use_b;
  power_on();
  init_dram();
  for (int phase = 0; phase < 2; phase++) begin
    longint writes_before;
    writes_before = g_port[0].u_monitor.writes + g_port[1].u_monitor.writes;
    partial_both = phase == 1;
    feed_stop = 0;
    fork
      feed_port(0, 2, 100, 64'h1_0000);
      feed_port(1, 2, 100, 64'h1_0000);
      feed_port(2, 1, 0, 64'h10_0000);
      feed_port(3, 1, 0, 64'h10_0000);
      begin
        repeat (2000) @(posedge core_clk);
        measure_use(8000, use_a, use_b);
        feed_stop = 1;
      end
    join
    note($sformatf(
         "perf partial writes (%s): bus use A %0.1f%% B %0.1f%%, %0d writes, longest read wait %0d aclk cycles",
         phase == 0 ? "one half masked" : "both halves masked",
         100.0 * use_a,
         100.0 * use_b,
         g_port[0].u_monitor.writes + g_port[1].u_monitor.writes - writes_before,
         longest_read_wait()
         ));
    drain_check("partial-write streams", 40000);
  end
endtask
