// Frequency switch, power and mode-register tests of the DRAM controller testbench

// Background line traffic on every port until feed_stop
task automatic background_traffic(input int write_pct);
  feed_stop = 0;
  fork
    feed_port(0, 1, write_pct, 64'h4_0000);
    feed_port(1, 1, write_pct, 64'h4_0000);
    feed_port(2, 1, write_pct, 64'h4_0000);
    feed_port(3, 1, write_pct, 64'h4_0000);
  join_none
endtask

task automatic stop_traffic(input string what);
  feed_stop = 1;
  drain_check(what, 60000);
endtask

// Start a switch and wait for its end; result 1 done, 2 PHY failure, 0 neither
task automatic switch_to(input int target, input int limit, output int result);
  logic [31:0] status;
  longint start;
  start = aclk_cycle;
  reg_write(RegSwitch, 32'(target));
  reg_write(RegSwitch, 32'(target) | 32'h100);
  result = 0;
  for (int waited = 0; waited < limit; waited += 40) begin
    reg_read(RegIrqStatus, status);
    if (status[IrqSwitchDone] || status[IrqPhyFail] || status[IrqRefused]) begin
      result = status[IrqSwitchDone] ? 1 : status[IrqPhyFail] ? 2 : 3;
      reg_write(RegIrqStatus, status & 32'hE);
      break;
    end
    repeat (32) @(posedge aclk);
  end
  if (result == 1) active_set = target;
  note($sformatf(
       "switch to the %s set %s after %0d aclk cycles",
       SetName[target],
       result == 1 ? "done" : result == 2 ? "failed" : result == 3 ? "refused" : "not finished",
       aclk_cycle - start
       ));
endtask

task automatic check_active(input int set, input string what);
  logic [31:0] status;
  reg_read(RegStatus, status);
  check(int'(status[5:4]) == set && status[2:0] == 3'd2, $sformatf(
        "%s: STATUS %h shows set F%0d active in Normal", what, status, set));
endtask

// Switches between every pair of sets under random traffic (D8)
task automatic test_switch_pairs();
  int result;
  int switches;
  logic [31:0] count;
  power_on();
  init_dram();
  background_traffic(30);
  switches = 0;
  for (int from = 0; from < NumSets; from ++) begin
    for (int to = 0; to < NumSets; to++) begin
      if (from == to) continue;
      if (active_set != from) begin
        switch_to(from, 60000, result);
        switches += result == 1;
      end
      g_chan[0].u_dram.slack_start();
      g_chan[1].u_dram.slack_start();
      switch_to(to, 60000, result);
      switches += result == 1;
      check(result == 1, $sformatf("switch from F%0d to F%0d completes", from, to));
      for (int waited = 0; waited < 4000; waited++) begin
        if (!g_chan[0].u_dram.slack_on && !g_chan[1].u_dram.slack_on) break;
        @(posedge aclk);
      end
      check(
          !g_chan[0].u_dram.slack_on && !g_chan[1].u_dram.slack_on && g_chan[0].u_dram.slack_sum <= 200
            && g_chan[1].u_dram.slack_sum <= 200,
          $sformatf(
          "perf switch F%0d to F%0d: %0d and %0d DFI clocks beyond the rules, target 200",
          from,
          to,
          g_chan[0].u_dram.slack_sum,
          g_chan[1].u_dram.slack_sum
          ));
      check_active(to, $sformatf("after the switch from F%0d", from));
      repeat (500) @(posedge aclk);
    end
  end
  stop_traffic("traffic across switches");
  reg_read(RegSwitchCount, count);
  check(int'(count) == switches, $sformatf("SWITCH_COUNT %0d, %0d switches done", count, switches));
endtask

// A PHY update at each step of a switch (D9)
task automatic test_switch_phyupd();
  int result;
  int waited;
  int target;
  power_on();
  init_dram();
  background_traffic(30);
  target = 1;
  for (int step = 0; step < 14; step++) begin
    int delay;
    delay = step * 25;
    fork
      switch_to(target, 60000, result);
      begin
        repeat (delay) @(posedge core_clk);
        u_phy.phy_update(step % 2, 8, waited);
        note($sformatf(
             "PHY update %0d DFI clocks into the switch acknowledged after %0d", delay, waited));
      end
    join
    check(result != 0, $sformatf("switch with a PHY update %0d DFI clocks in ends", delay));
    if (result == 2 || result == 3) begin
      check_active(active_set, "switch abandoned or refused for the update keeps its old set");
    end else begin
      check_active(target, "switch completed around the update");
    end
    target = active_set == 0 ? 1 + step % 3 : 0;
    repeat (300) @(posedge aclk);
  end

  // An update in Normal and in self-refresh
  u_phy.phy_update(0, 20, waited);
  check(waited > 0, "PHY update in Normal acknowledged");
  stop_traffic("traffic across PHY updates");
endtask

// A PHY that does not answer the switch, then one that answers late (D9)
task automatic test_switch_no_answer();
  int result;
  power_on();
  init_dram();
  background_traffic(30);
  u_phy.no_answer = 1;
  switch_to(2, 60000, result);
  check(result == 2, "switch without PHY answer reports PHY_FAIL");
  check_active(0, "after the abandoned switch");
  u_phy.no_answer = 0;
  u_phy.answer_delay = cfg_init_response + 16;
  switch_to(1, 60000, result);
  check(result == 2, "switch with a late PHY answer reports PHY_FAIL");
  check_active(0, "after the late answer");
  u_phy.answer_delay = 6;
  switch_to(3, 60000, result);
  check(result == 1, "switch after the failures completes");
  check_active(3, "after the good switch");
  stop_traffic("traffic across failed switches");
endtask

// A switch at debt +8 with MR4 at its highest rate (D10)
task automatic test_switch_debt();
  int result;
  logic [31:0] value;
  bit reached;
  cfg_mr4_interval = 2;
  power_on();
  init_dram();
  reg_write(RegMr4Limit, 32'h7);
  g_chan[0].u_dram.mr4_value = 8'h07;
  g_chan[1].u_dram.mr4_value = 8'h07;
  background_traffic(20);
  for (int round = 0; round < 3; round++) begin
    reached = 0;
    for (int waited = 0; waited < 400 && !reached; waited++) begin
      reg_read(RegRefreshDebt, value);
      reached = $signed(value[7:0]) >= 8 || $signed(value[15:8]) >= 8;
      if (!reached) repeat (20) @(posedge aclk);
    end
    note($sformatf(
         "REFRESH_DEBT %0d and %0d at the switch start", $signed(value[7:0]), $signed(value[15:8])
         ));
    check(reached, "refresh debt reached +8 under traffic");
    switch_to(round % 2 == 0 ? 2 : 0, 60000, result);
    check(result == 1, "switch from debt +8 completes");
  end
  stop_traffic("traffic around switches at high debt");
  note($sformatf(
       "largest refresh debt %0d and %0d", g_chan[0].u_dram.debt_max, g_chan[1].u_dram.debt_max));
  cfg_mr4_interval = 0;
endtask

// Refused operations and register writes
task automatic test_switch_refused();
  logic [31:0] value;
  logic slverr;
  int result;
  bit seen;
  power_on();
  reg_write_status(RegConfig, 32'h1, slverr);
  check(!slverr, "CONFIG written in Reset");
  init_dram();
  reg_write_status(RegConfig, 32'h1, slverr);
  check(slverr, "CONFIG write outside Reset answered PSLVERR");
  reg_write_status(set_reg(0, SetRegCore), 32'h0101_0101, slverr);
  check(slverr, "write to the active set answered PSLVERR");
  reg_read(set_reg(0, SetRegCore), value);
  check(value == {sets[0].ras, sets[0].rp_ab, sets[0].rp_pb, sets[0].rcd},
        "active set register unchanged");
  reg_read_status(12'hFF0, value, slverr);
  check(slverr && value == 0, "unmapped offset answered PSLVERR with zero");

  // Switch to the active set completes at once
  switch_to(0, 4000, result);
  check(result == 1, "switch to the active set completes");

  // Second start, target write and self-refresh entry during a switch
  reg_write(RegSwitch, 32'h1);
  reg_write(RegSwitch, 32'h101);
  reg_write_status(set_reg(1, SetRegBank), 32'h0, slverr);
  check(slverr, "write to the target set during the switch answered PSLVERR");
  reg_write(RegSwitch, 32'h102);
  reg_write(RegCtrl, 32'h2);
  wait_irq(IrqRefused, 2000, seen);
  check(seen, "second switch or self-refresh entry during a switch refused");
  wait_irq(IrqSwitchDone, 60000, seen);
  check(seen, "first switch still completes");
  active_set = 1;
  check_active(1, "after the refused requests");
  reg_write_status(set_reg(0, SetRegBank), {sets[0].ccd, sets[0].faw, sets[0].rrd, sets[0].rc},
                   slverr);
  check(!slverr, "write to an inactive set accepted");
  all_ports_traffic(60, line_addr(0, 0), 40'h1_0000, 40, 20, 1);
  drain_check("traffic after refused requests", 40000);
endtask

// Power-down and self-refresh meeting requests and refresh
task automatic test_power();
  logic [31:0] value;
  logic [31:0] count;
  bit reached;
  bit seen_pd;
  cfg_pd_idle = 40;
  power_on();
  init_dram();

  // Power-down between bursts, and across several refresh intervals
  seen_pd = 0;
  for (int round = 0; round < 6; round++) begin
    all_ports_traffic(20, line_addr(0, 0), 40'h1_0000, 40, 20, 1);
    for (int waited = 0; waited < 30 && !seen_pd; waited++) begin
      reg_read(RegStatus, value);
      seen_pd = value[2:0] == 3'd3;
    end
    repeat (round == 3 ? 6000 : 600) @(posedge aclk);
  end
  check(seen_pd, "power-down entered while idle");
  drain_check("traffic around power-down", 40000);

  // Software self-refresh, left by a request
  reg_write(RegCtrl, 32'h2);
  wait_state(4, 4000, reached);
  check(reached, "CTRL.SR_ENTER enters self-refresh");
  repeat (3000) @(posedge aclk);
  all_ports_traffic(20, line_addr(1, 0), 40'h1_0000, 40, 20, 1);
  drain_check("requests waking self-refresh", 40000);

  // Software self-refresh, left by software
  reg_write(RegCtrl, 32'h2);
  wait_state(4, 4000, reached);
  check(reached, "second software self-refresh entry");
  reg_write(RegCtrl, 32'h4);
  wait_state(2, 4000, reached);
  check(reached, "CTRL.SR_EXIT leaves self-refresh");
  reg_read(RegSrCount, count);
  check(count >= 2, $sformatf("SR_COUNT %0d counts the entries", count));
  all_ports_traffic(20, line_addr(2, 0), 40'h1_0000, 40, 20, 1);
  drain_check("traffic after self-refresh", 40000);
  cfg_pd_idle = 0;
endtask

// MR4 changes under traffic, one above the limit
task automatic test_mr4();
  logic [31:0] value;
  bit seen;
  cfg_mr4_interval = 2;
  power_on();
  init_dram();
  background_traffic(30);
  for (int step = 0; step < 4; step++) begin
    logic [7:0] rate;
    rate = step == 0 ? 8'h04 : step == 1 ? 8'h05 : step == 2 ? 8'h07 : 8'h03;
    if (step % 2 == 0) g_chan[0].u_dram.mr4_value = rate;
    else g_chan[1].u_dram.mr4_value = rate;
    repeat (4000) @(posedge aclk);
    reg_read(RegMr4Status, value);
    check(value[8*(step%2)+:8] == rate, $sformatf(
          "MR4_STATUS %h shows rate %0d of channel %0d", value, rate, step % 2));
    if (step == 2) begin
      wait_irq(IrqMr4Hot, 2000, seen);
      check(seen, "MR4 rate above MR4_LIMIT raises MR4_HOT");
    end
  end
  g_chan[0].u_dram.mr4_value = 8'h03;
  stop_traffic("traffic across MR4 changes");
  cfg_mr4_interval = 0;
endtask

// A dropped read word meeting a switch
task automatic test_switch_dropped();
  int result;
  logic [31:0] value;
  bit seen;
  power_on();
  init_dram();
  allow_slverr(1);
  background_traffic(20);
  repeat (300) @(posedge aclk);
  g_chan[1].u_dram.drop_words = 1;
  switch_to(2, 60000, result);
  check(result == 1, "switch with a dropped read word in flight completes");
  stop_traffic("traffic around the dropped word and switch");
  wait_irq(IrqRdTimeout, 4000, seen);
  check(seen, "RD_TIMEOUT raised for the dropped word");
  reg_write(RegCtrl, 32'h8);
  repeat (400) @(posedge aclk);
  reg_read(RegStatus, value);
  check(value[13:12] == 2'b00, "RECOVER restarts the channel after the switch");
  allow_slverr(0);
  all_ports_traffic(60, line_addr(0, 0), 40'h1_0000, 40, 20, 1);
  drain_check("traffic after recovery", 40000);
endtask

// Controller updates at their interval, between bursts of traffic
task automatic test_ctrlupd();
  int updates_before;
  cfg_ctrlupd_interval = 2;
  power_on();
  init_dram();
  updates_before = u_phy.ctrlupd_count;
  for (int round = 0; round < 6; round++) begin
    all_ports_traffic(30, line_addr(0, 0), 40'h1_0000, 40, 20, 1);
    repeat (400) @(posedge aclk);
  end
  drain_check("traffic between controller updates", 40000);
  note($sformatf("%0d controller updates answered", u_phy.ctrlupd_count - updates_before));
  check(u_phy.ctrlupd_count - updates_before >= 3,
        "controller updates requested while the bus idles");
  cfg_ctrlupd_interval = 0;
endtask

// Software MRW and MRR on each channel while MR4 polls run
task automatic test_mr_cmd();
  logic [31:0] value;
  longint polls;
  bit seen;
  cfg_mr4_interval = 2;
  power_on();
  init_dram();

  // Let the MR4 polls run with no command given
  polls = g_chan[0].u_dram.mrr_count + g_chan[1].u_dram.mrr_count;
  repeat (4000) @(posedge aclk);
  check(g_chan[0].u_dram.mrr_count + g_chan[1].u_dram.mrr_count > polls,
        "MR4 polls ran before any MR command");
  reg_read(RegIrqStatus, value);
  check(!value[IrqMrDone], "MR4 polls alone leave IRQ_STATUS.MR_DONE clear");

  // Write MR23 and read it back, twice on each channel
  for (int round = 0; round < 4; round++) begin
    logic [7:0] op;
    bit channel;
    channel = round[0];
    op = 8'h3C + 8'(round * 17);
    for (int write = 1; write >= 0; write--) begin
      note($sformatf("MR%s MR23 on channel %0d", write ? "W" : "R", channel));
      reg_write(RegMrCmd, {1'b1, 13'b0, channel, 1'(write), op, 2'b0, 6'd23});
      seen = 0;
      for (int waited = 0; waited < 4000 && !seen; waited += 40) begin
        reg_read(RegStatus, value);
        seen = !value[16];
      end
      check(seen, $sformatf("MR_BUSY clears after the command of round %0d", round));
      wait_irq(IrqMrDone, 400, seen);
      check(seen, $sformatf("MR_DONE raised for the command of round %0d", round));
      if (!write) begin
        reg_read(RegMrData, value);
        check(value[7:0] == op, $sformatf(
              "MR_DATA %h reads back MR23 %h on channel %0d", value[7:0], op, channel));
      end
    end
  end

  // No further MR_DONE without a command
  repeat (4000) @(posedge aclk);
  reg_read(RegIrqStatus, value);
  check(!value[IrqMrDone], "no MR_DONE after the last command");
  cfg_mr4_interval = 0;
endtask
