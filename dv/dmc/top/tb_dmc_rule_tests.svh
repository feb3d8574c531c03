// DRAM and DFI rule tests of the DRAM controller testbench

// Give the PHY model the waits that each channel's issued commands impose
always @(negedge core_clk) begin
  u_phy.busy_known = 1;
  u_phy.set_point_ahead = g_chan[0].u_dram.set_point_ahead();
  u_phy.busy_until[0] = g_chan[0].u_dram.busy_until();
  u_phy.busy_until[1] = g_chan[1].u_dram.busy_until();
end

function automatic int model_errors();
  return g_chan[0].u_dram.errors + g_chan[1].u_dram.errors + u_phy.errors;
endfunction

// Wait for STATUS.MR_BUSY to clear
task automatic wait_mr_idle(output bit idle);
  logic [31:0] value;
  idle = 0;
  for (int waited = 0; waited < 4000 && !idle; waited += 40) begin
    reg_read(RegStatus, value);
    idle = !value[16];
  end
endtask

// One read to every bank of a channel, each to its own row, answered before the next step
task automatic open_every_bank(input int channel, input int row_base);
  bit done;
  for (int bank = 0; bank < NumBanks; bank++) begin
    void'(start_read(bank % NumPorts, 6'(bank), place_addr(channel, bank, row_base + bank, 3)));
  end
  drain(20000, done);
  check(done, $sformatf("reads to the eight banks of channel %0d answered", channel));
endtask

// MRW and SRE right after the pages of every bank were closed
task automatic test_rule_precharge();
  int errors_before;
  bit reached;
  bit idle;
  cfg_page_idle = 0;
  power_on();
  init_dram();

  // Software MRW with every page open
  for (int round = 0; round < 4; round++) begin
    open_every_bank(0, 64 + 16 * round);
    errors_before = model_errors();
    note($sformatf("MRW MR23 on channel A with eight pages open (round %0d)", round));
    reg_write(RegMrCmd, {1'b1, 13'b0, 1'b0, 1'b1, 8'(8'h21 + round), 2'b0, 6'd23});
    wait_mr_idle(idle);
    check(idle, "MRW done");
    check(model_errors() == errors_before,
          "MRW waits RP_AB after PRE all banks and RP_PB after each bank's PRE");
  end

  // Self-refresh entry with every page open
  for (int round = 0; round < 2; round++) begin
    open_every_bank(0, 200 + 16 * round);
    errors_before = model_errors();
    note($sformatf("CTRL.SR_ENTER with eight pages open (round %0d)", round));
    reg_write(RegCtrl, 32'h2);
    wait_state(4, 4000, reached);
    check(reached, "self-refresh entered");
    repeat (200) @(posedge aclk);
    reg_write(RegCtrl, 32'h4);
    wait_state(2, 4000, reached);
    check(reached, "self-refresh left");
    check(model_errors() == errors_before, "SRE waits out the precharge of every bank");
  end
endtask

// Self-refresh entered from power-down and left by software a few clocks later
task automatic test_rule_sr_exit();
  logic [31:0] value;
  logic [31:0] count_before;
  bit reached;
  int errors_before;
  cfg_pd_idle = 20;
  power_on();
  init_dram();
  errors_before = model_errors();
  for (int round = 0; round < 24; round++) begin
    all_ports_traffic(4, line_addr(0, 64 * round), 40'h1_0000, 30, 0, 1);
    drain_check($sformatf("traffic before round %0d", round), 20000);
    wait_state(3, 8000, reached);
    check(reached, $sformatf("power-down entered (round %0d)", round));
    reg_read(RegSrCount, count_before);
    repeat (round * 37 % 300) @(posedge aclk);
    reg_write(RegIrqStatus, 32'(1) << IrqRefused);
    reg_write(RegCtrl, 32'h2);
    repeat (round % 6 * 4) @(posedge aclk);
    reg_write(RegCtrl, 32'h4);

    // An exit written while the entry still waits to start is refused, so send it again
    reg_read(RegIrqStatus, value);
    if (value[IrqRefused]) begin
      note($sformatf("CTRL.SR_EXIT refused before the entry started (round %0d)", round));
      reg_write(RegIrqStatus, 32'(1) << IrqRefused);
      wait_state(4, 8000, reached);
      check(reached, $sformatf("self-refresh entered after the refused exit (round %0d)", round));
      reg_write(RegCtrl, 32'h4);
    end

    // Left once the entry is counted and the state is Normal, or PowerDown again after
    // POWER_IDLE.PD idle clocks
    reached = 0;
    for (int waited = 0; waited < 8000 && !reached; waited += 40) begin
      reg_read(RegSrCount, value);
      if (value == count_before + 1) begin
        reg_read(RegStatus, value);
        reached = (value[2:0] == 3'd2) || (value[2:0] == 3'd3);
      end
      if (!reached) repeat (32) @(posedge aclk);
    end
    reg_read(RegStatus, value);
    check(reached, $sformatf("self-refresh left by CTRL.SR_EXIT, STATUS %08h", value));
    check(model_errors() == errors_before, $sformatf(
          "no command but deselects before SRX (round %0d)", round));
    errors_before = model_errors();
  end
  cfg_pd_idle = 0;
endtask

// A switch that waits for a PHY update taken in power-down
task automatic test_rule_switch_hold();
  bit reached;
  int errors_before;
  int result;
  int waited;
  cfg_pd_idle = 20;
  power_on();
  init_dram();
  errors_before = model_errors();
  for (int round = 0; round < 8; round++) begin
    int target;
    target = active_set == 0 ? 1 + round % 3 : 0;
    all_ports_traffic(4, line_addr(1, 64 * round), 40'h1_0000, 30, 0, 1);
    drain_check($sformatf("traffic before round %0d", round), 20000);
    wait_state(3, 8000, reached);
    check(reached, $sformatf("power-down entered (round %0d)", round));
    repeat (round * 53 % 400) @(posedge aclk);
    fork
      u_phy.phy_update(round % 2, 600, waited);
      begin
        while (dfi_phyupd_ack == '0) @(posedge aclk);
        note($sformatf(
             "PHY update acknowledged in power-down, switch to the %s set", SetName[target]));
        switch_to(target, 60000, result);
      end
    join
    check(result == 1, $sformatf("switch after the update completes (round %0d)", round));
    check(model_errors() == errors_before, $sformatf(
          "only deselects from dfi_init_start to the end of FC (round %0d)", round));
    errors_before = model_errors();
  end
  cfg_pd_idle = 0;
endtask

// PHY updates under traffic at the least latencies, with MR4 polled often
task automatic test_rule_phyupd();
  int waited;
  int errors_before;
  for (int set = 0; set < NumSets; set++) begin
    sets[set].rl = 8'd1;
    sets[set].rdlat_max = 8'd1;
  end
  share_sets();
  cfg_mr4_interval = 1;
  power_on();
  init_dram();
  background_traffic(30);
  for (int round = 0; round < 40; round++) begin
    errors_before = model_errors();
    repeat (60 + $urandom_range(200)) @(posedge core_clk);
    u_phy.phy_update(round % 2, 6, waited);
    note($sformatf(
         "PHY update %0d on channel %0d acknowledged after %0d DFI clocks", round, round % 2, waited
         ));
    check(model_errors() == errors_before, $sformatf(
          "update %0d: no new command after the request, acknowledge in time", round));
  end
  stop_traffic("traffic across PHY updates");
  cfg_mr4_interval = 0;
endtask

// LPDDR4-800 timing in every set, REFI 384
function automatic void slow_sets();
  for (int set = 0; set < NumSets; set++) begin
    timing_t t;
    int period;
    period = 10000;
    t = sets[set];
    t.rcd = 8'(clocks(18.0, period));
    t.rp_pb = 8'(clocks(18.0, period));
    t.rp_ab = 8'(clocks(21.0, period));
    t.ras = 8'(clocks(42.0, period));
    t.rc = 8'(clocks(60.0, period));
    t.rrd = 8'(clocks(10.0, period));
    t.faw = 8'(clocks(40.0, period));
    t.rtw = 8'((6 + 16 + 8 - 8 + 3) / 4 + 1);
    t.wtr = 8'((8 + 16 + 3) / 4 + clocks(10.0, period));
    t.rtp = 8'(clocks(7.5, period) + 2);
    t.wr_pre = 8'((8 + 16 + 3) / 4 + clocks(18.0, period) + 1);
    t.rfc_ab = 8'(clocks(280.0, period));
    t.rfc_pb = 8'(clocks(140.0, period));
    t.pbr2pbr = 8'(clocks(90.0, period));
    t.mrw = 8'(at_least(clocks(10.0, period), 3));
    t.xp = 8'(at_least(clocks(7.5, period), 2));
    t.cke = 8'(clocks(7.5, period));
    t.sr = 8'(clocks(15.0, period));
    t.xsr = 8'(clocks(287.5, period));
    t.zqlat = 8'(at_least(clocks(30.0, period), 2));
    t.wl = 8'd2;
    t.rl = 8'd2;
    t.refi = 16'd384;
    t.zqcal = 16'(clocks(1000.0, period));
    t.fc = 16'(at_least(clocks(250.0, period), 40));
    sets[set] = t;
  end
  share_sets();
  for (int set = 0; set < NumSets; set++) u_phy.map_code(SetCode[set], set, 10000);
endfunction

// Keep every port busy with reads and writes that conflict in the rows of every bank
task automatic conflict_port(input int port, input int write_pct);
  int n;
  n = 0;
  while (!feed_stop) begin
    if (live_bursts(port) < 40) begin
      logic [AddrWidth-1:0] addr;
      addr = place_addr($urandom_range(1), $urandom_range(7), 32 + $urandom_range(7),
                        $urandom_range(31));
      if ($urandom_range(99) < write_pct) begin
        void'(start_write(port, 6'(n % 16), addr, random_line(), '1));
      end else begin
        void'(start_read(port, 6'(n % 16), addr));
      end
      n++;
    end else begin
      @(posedge aclk);
    end
  end
endtask

// Run traffic and read the refresh debt of both channels as it goes
task automatic debt_run(input bit conflicts, input int cycles, input string what);
  logic [31:0] value;
  int highest;
  feed_stop = 0;
  highest   = -128;
  fork
    if (conflicts) conflict_port(0, 30);
    else feed_port(0, 1, 30, 64'h4_0000);
    if (conflicts) conflict_port(1, 30);
    else feed_port(1, 1, 30, 64'h4_0000);
    if (conflicts) conflict_port(2, 30);
    else feed_port(2, 1, 30, 64'h4_0000);
    if (conflicts) conflict_port(3, 30);
    else feed_port(3, 1, 30, 64'h4_0000);
    begin
      for (int waited = 0; waited < cycles; waited += 200) begin
        repeat (200) @(posedge aclk);
        reg_read(RegRefreshDebt, value);
        if ($signed(value[7:0]) > highest) highest = $signed(value[7:0]);
        if ($signed(value[15:8]) > highest) highest = $signed(value[15:8]);
      end
      feed_stop = 1;
    end
  join
  drain_check(what, 60000);
  note($sformatf(
       "%s: REFRESH_DEBT read up to %0d, the devices saw %0d and %0d",
       what,
       highest,
       g_chan[0].u_dram.debt_max,
       g_chan[1].u_dram.debt_max
       ));
  check(g_chan[0].u_dram.debt_max <= 65 && g_chan[1].u_dram.debt_max <= 65, $sformatf(
        "%s: refresh debt at the pins stays within +64 and the counter's phase", what));
endtask

// MR4 rate 6 at LPDDR4-800 with ZQ calibration and MR4 polls every 128 DFI clocks
task automatic test_rule_debt();
  slow_sets();
  cfg_mr4_interval = 2;
  cfg_zq_interval  = 2;
  power_on();
  init_dram();
  reg_write(RegMr4Limit, 32'h7);
  g_chan[0].u_dram.mr4_value = 8'h06;
  g_chan[1].u_dram.mr4_value = 8'h06;
  debt_run(0, 60000, "random traffic at LPDDR4-800, MR4 rate 6");
  cfg_mr4_interval = 0;
  cfg_zq_interval  = 200;
endtask

// MR4 rate 7 at LPDDR4-800 with MR4 polled every 64 DFI clocks and row conflicts on every bank
task automatic test_rule_debt_hot();
  slow_sets();
  cfg_mr4_interval = 1;
  cfg_zq_interval  = 2;
  power_on();
  init_dram();
  reg_write(RegMr4Limit, 32'h7);
  g_chan[0].u_dram.mr4_value = 8'h07;
  g_chan[1].u_dram.mr4_value = 8'h07;
  debt_run(1, 60000, "row conflicts on every bank at LPDDR4-800, MR4 rate 7");
  cfg_mr4_interval = 0;
  cfg_zq_interval  = 200;
endtask

// Reads queued on channel A when the PHY drops the sixth data word
task automatic test_rule_timeout_en();
  bit seen;
  logic [31:0] value;
  power_on();
  init_dram();
  allow_slverr(1);
  g_chan[0].u_dram.drop_skip  = 5;
  g_chan[0].u_dram.drop_words = 1;
  note("24 reads to channel A, the sixth read word dropped");
  for (int n = 0; n < 24; n++) begin
    void'(start_read(n % NumPorts, 6'(n % 4), place_addr(0, n % 8, 40 + n / 8, n)));
  end
  drain_check("reads around the time-out", 40000);
  wait_irq(IrqRdTimeout, 4000, seen);
  check(seen, "RD_TIMEOUT raised");
  note($sformatf("%0d read words reached channel A's device", g_chan[0].u_dram.rd_words));
  reg_write(RegCtrl, 32'h8);
  for (int waited = 0; waited < 100; waited++) begin
    reg_read(RegStatus, value);
    if (value[13:12] == 2'b00) break;
    repeat (20) @(posedge aclk);
  end
  check(value[13:12] == 2'b00, "RECOVER restarts the channel");
  allow_slverr(0);
  check(model_errors() == 0, "dfi_rddata_en high for every RD sent, also after the time-out");
endtask

// Reads and writes of one port to a few lines, IDs 0 and 1, until feed_stop
task automatic hot_feed(input int port, input logic [AddrWidth-1:0] hot[8]);
  while (!feed_stop) begin
    if (live_bursts(port) < 40) begin
      logic [AddrWidth-1:0] addr;
      addr = hot[$urandom_range(7)];
      if ($urandom_range(99) < 30) begin
        void'(start_write(port, 6'($urandom_range(1)), addr, random_line(), '1));
      end else begin
        void'(start_read(port, 6'($urandom_range(1)), addr));
      end
    end else begin
      @(posedge aclk);
    end
  end
endtask

// List the bursts a port still waits for
function automatic void report_live(int port);
  case (port)
    0:
    foreach (g_port[0].u_bfm.live[handle]) begin
      note($sformatf(
           "  port 0 %s ID %0d addr %h queued at %0d, address %s at %0d, %0d beats sent",
           g_port[0].u_bfm.live[handle].write ? "write" : "read",
           g_port[0].u_bfm.live[handle].id,
           g_port[0].u_bfm.live[handle].addr,
           g_port[0].u_bfm.live[handle].queued_cycle,
           g_port[0].u_bfm.live[handle].addr_done ? "taken" : "not taken",
           g_port[0].u_bfm.live[handle].addr_cycle,
           g_port[0].u_bfm.live[handle].beats_sent
           ));
    end
    1:
    foreach (g_port[1].u_bfm.live[handle]) begin
      note($sformatf(
           "  port 1 %s ID %0d addr %h queued at %0d, address %s at %0d, %0d beats sent",
           g_port[1].u_bfm.live[handle].write ? "write" : "read",
           g_port[1].u_bfm.live[handle].id,
           g_port[1].u_bfm.live[handle].addr,
           g_port[1].u_bfm.live[handle].queued_cycle,
           g_port[1].u_bfm.live[handle].addr_done ? "taken" : "not taken",
           g_port[1].u_bfm.live[handle].addr_cycle,
           g_port[1].u_bfm.live[handle].beats_sent
           ));
    end
    2:
    foreach (g_port[2].u_bfm.live[handle]) begin
      note($sformatf(
           "  port 2 %s ID %0d addr %h queued at %0d, address %s at %0d, %0d beats sent",
           g_port[2].u_bfm.live[handle].write ? "write" : "read",
           g_port[2].u_bfm.live[handle].id,
           g_port[2].u_bfm.live[handle].addr,
           g_port[2].u_bfm.live[handle].queued_cycle,
           g_port[2].u_bfm.live[handle].addr_done ? "taken" : "not taken",
           g_port[2].u_bfm.live[handle].addr_cycle,
           g_port[2].u_bfm.live[handle].beats_sent
           ));
    end
    default:
    foreach (g_port[3].u_bfm.live[handle]) begin
      note($sformatf(
           "  port 3 %s ID %0d addr %h queued at %0d, address %s at %0d, %0d beats sent",
           g_port[3].u_bfm.live[handle].write ? "write" : "read",
           g_port[3].u_bfm.live[handle].id,
           g_port[3].u_bfm.live[handle].addr,
           g_port[3].u_bfm.live[handle].queued_cycle,
           g_port[3].u_bfm.live[handle].addr_done ? "taken" : "not taken",
           g_port[3].u_bfm.live[handle].addr_cycle,
           g_port[3].u_bfm.live[handle].beats_sent
           ));
    end
  endcase
endfunction

// Drain every port within a cycle limit, and list what is left when it runs out
task automatic drain_report(input string what, input int limit, output bit idle);
  drain(limit, idle);
  check(idle, $sformatf("%s: every request answered within %0d aclk cycles", what, limit));
  if (!idle) begin
    for (int port = 0; port < NumPorts; port++) begin
      note($sformatf("  port %0d: %0d bursts live", port, live_bursts(port)));
      report_live(port);
    end
  end
endtask

// Raise CTRL.RECOVER and wait until no channel reads stopped
task automatic recover_channels(input string what);
  logic [31:0] value;
  reg_write(RegErrAddrLo, 32'h8000_0000);
  reg_write(RegCtrl, 32'h8);
  for (int waited = 0; waited < 100; waited++) begin
    reg_read(RegStatus, value);
    if (value[13:12] == 2'b00) break;
    repeat (20) @(posedge aclk);
  end
  check(value[13:12] == 2'b00, $sformatf("RECOVER restarts the channels (%s)", what));
endtask

// Reads of one ID to closed rows of channel B, one bank after another. Each read becomes ready
// when the one before it has issued, so the queue holds a chain of same-ID reads
task automatic same_id_chain(input int port, input int id, input int first_row, input int count);
  for (int n = 0; n < count; n++) begin
    void'(start_read(port, 6'(id), place_addr(1, n % NumBanks, first_row + n, n)));
  end
endtask

// A word of a same-ID chain dropped on channel B, so the channel stops while the chain waits.
// The older read that the drop passes is the one whose ACT goes out as the channel stops, so the
// rounds sweep the dropped word over the chain, at the 1066 set, whose short RCD makes an ACT
// come about every sixth DFI clock.
task automatic test_rule_drop_order();
  int rounds;
  bit seen;
  boot_set = 3;
  power_on();
  init_dram();
  allow_slverr(1);

  if (!$value$plusargs("rounds=%d", rounds)) rounds = 64;
  for (int round = 0; round < rounds; round++) begin
    int port;
    int id;
    int skip;
    port = round % NumPorts;
    id   = 1 + round % 3;
    skip = 4 + round % 13;
    note($sformatf(
         "drop order round %0d: 16 reads of port %0d, ID %0d, word %0d dropped",
         round,
         port,
         id,
         skip
         ));
    g_chan[1].u_dram.drop_skip  = skip;
    g_chan[1].u_dram.drop_words = 1;
    same_id_chain(port, id, 40 + 16 * (round % 4), 16);
    wait_irq(IrqRdTimeout, 8000, seen);
    check(seen, $sformatf("RD_TIMEOUT raised in round %0d", round));
    recover_channels($sformatf("round %0d", round));
    drain_check($sformatf("same-ID reads of round %0d", round), 20000);
  end
  allow_slverr(0);
  boot_set = 0;
endtask

// Read-data time-outs of channel B one after another, each recovered, under hot-line traffic
task automatic test_rule_second_timeout();
  logic [AddrWidth-1:0] hot[8];
  logic [31:0] value;
  int timeouts;
  bit seen;
  bit idle;
  power_on();
  init_dram();
  allow_slverr(1);

  // Seven hot lines on channel B and one on channel A, which keeps running
  for (int line = 0; line < 8; line++) begin
    hot[line] = place_addr(line < 7, line % 4, 20 + line / 4, line);
  end
  if (!$value$plusargs("timeouts=%d", timeouts)) timeouts = 6;
  for (int timeout = 0; timeout < timeouts; timeout++) begin
    note($sformatf("time-out %0d of channel B", timeout + 1));
    feed_stop = 0;
    fork
      hot_feed(0, hot);
      hot_feed(1, hot);
      hot_feed(2, hot);
      hot_feed(3, hot);
      begin
        repeat (300 + $urandom_range(200)) @(posedge aclk);
        g_chan[1].u_dram.drop_words = 1;
        while (g_chan[1].u_dram.drop_words != 0) @(posedge aclk);
        note("channel B dropped a read word");
        repeat (1500) @(posedge aclk);
        feed_stop = 1;
      end
    join
    wait_irq(IrqRdTimeout, 4000, seen);
    check(seen, $sformatf("RD_TIMEOUT raised for time-out %0d", timeout + 1));
    reg_read(RegStatus, value);
    check(value[13:12] == 2'b10, $sformatf("STATUS.STOPPED %b names channel B", value[13:12]));

    // Every request is answered while the channel is stopped, reads and new writes SLVERR
    drain_report($sformatf("channel B stopped after time-out %0d", timeout + 1), 20000, idle);
    recover_channels($sformatf("after time-out %0d", timeout + 1));
    if (!idle) begin
      drain_report($sformatf("recovery after time-out %0d", timeout + 1), 20000, idle);
      if (!idle) return;
    end
  end

  // Traffic after the last recovery is answered OKAY
  allow_slverr(0);
  feed_stop = 0;
  fork
    hot_feed(0, hot);
    hot_feed(1, hot);
    hot_feed(2, hot);
    hot_feed(3, hot);
    begin
      repeat (2000) @(posedge aclk);
      feed_stop = 1;
    end
  join
  drain_report("traffic after the last recovery", 20000, idle);
endtask

// Tests of this file; returns 0 for a name it does not hold
function automatic bit rule_test_known(string name);
  return name inside {"rule_precharge", "rule_sr_exit", "rule_switch_hold", "rule_phyupd",
                      "rule_debt", "rule_debt_hot", "rule_timeout_en", "rule_drop_order",
                      "rule_second_timeout"};
endfunction

task automatic run_rule_test(input string name);
  case (name)
    "rule_precharge": test_rule_precharge();
    "rule_sr_exit": test_rule_sr_exit();
    "rule_switch_hold": test_rule_switch_hold();
    "rule_phyupd": test_rule_phyupd();
    "rule_debt": test_rule_debt();
    "rule_debt_hot": test_rule_debt_hot();
    "rule_timeout_en": test_rule_timeout_en();
    "rule_drop_order": test_rule_drop_order();
    default: test_rule_second_timeout();
  endcase
endtask
