// Held RREADY and long PHY update tests of the DRAM controller testbench

// Shared-line traffic figures
localparam int SharedWindow = 20000;
localparam int SharedPending = 8;
localparam int SharedKeepPct = 75;
localparam int SharedLines = 8;
localparam int SharedHeldReads = 24;

logic [AddrWidth-1:0] shared_pool[SharedLines];

// Random line reads and writes of one port over the shared lines, until feed_stop
task automatic shared_feed(input int port);
  while (!feed_stop) begin
    if (live_bursts(port) < SharedPending) begin
      logic [AddrWidth-1:0] addr;
      logic [  IdWidth-1:0] id;
      addr = shared_pool[$urandom_range(SharedLines-1)];
      id   = 6'($urandom_range(7));
      if ($urandom_range(99) < 30) void'(start_write(port, id, addr, random_line(), '1));
      else void'(start_read(port, id, addr));
    end else begin
      @(posedge aclk);
    end
  end
endtask

// Writes of line 0 of the pool from ports 3, 2 and 1, then reads of it and of other lines
// with the same IDs
function automatic void shared_directed();
  for (int port = NumPorts - 1; port >= 1; port--) begin
    logic [IdWidth-1:0] id;
    id = 6'(2 * port);
    void'(start_write(port, 6'(2 * port + 1), shared_pool[0], random_line(), '1));
    void'(start_read(port, id, shared_pool[0]));
    void'(start_read(port, id, shared_pool[1]));
    void'(start_read(port, id, shared_pool[SharedLines-1]));
  end
endfunction

// Read beats of ports 1 to 3 in one window of shared-line traffic
task automatic shared_window(input bit directed, output longint beats[NumPorts]);
  longint start_beats[NumPorts];
  for (int port = 0; port < NumPorts; port++) begin
    `DMC_MON_GET(port, start_beats[port], read_beats)
  end
  if (directed) shared_directed();
  feed_stop = 0;
  fork
    shared_feed(1);
    shared_feed(2);
    shared_feed(3);
    begin
      repeat (SharedWindow) @(posedge aclk);
      for (int port = 0; port < NumPorts; port++) begin
        `DMC_MON_GET(port, beats[port], read_beats)
        beats[port] -= start_beats[port];
      end
      feed_stop = 1;
    end
  join
endtask

// Read commands that channel B's device has seen
function automatic longint channel_b_reads();
  return g_chan[1].u_dram.rd_words / 4;
endfunction

// Wait until channel B issues no further read for a while
task automatic reads_settle(output longint count);
  longint last;
  int quiet;
  last  = channel_b_reads();
  quiet = 0;
  for (int waited = 0; waited < 20000 && quiet < 1000; waited++) begin
    @(posedge aclk);
    if (channel_b_reads() != last) begin
      last  = channel_b_reads();
      quiet = 0;
    end else begin
      quiet++;
    end
  end
  count = last;
endtask

// Port 0 holds RREADY low with a read of a line that ports 1 to 3 then write and read
task automatic test_rready_shared_line();
  longint free_beats[NumPorts];
  longint held_beats[NumPorts];
  logic [1:0] resp;
  longint reads_before;
  longint reads_full;
  longint reads_after;
  int held_ticket;
  bit idle;
  power_on();
  init_dram();

  // Pick line L (pool line 0) and three other lines on channel B, four on channel A
  for (int line = 0; line < SharedLines; line++) begin
    int bank;
    int row;
    bank = $urandom_range(NumBanks - 1);
    row = $urandom_range(100, 4000);
    shared_pool[line] = place_addr(line < SharedLines / 2, bank, row, $urandom_range(31));
  end
  note($sformatf("shared line L %h, pool of %0d lines", shared_pool[0], SharedLines));

  // Ports 1 to 3 alone
  shared_window(0, free_beats);
  note($sformatf(
       "without a hold, ports 1 to 3 read %0d, %0d and %0d beats in %0d aclk cycles",
       free_beats[1],
       free_beats[2],
       free_beats[3],
       SharedWindow
       ));
  drain_report("shared lines without a hold", 40000, idle);

  // Write L before port 0 reads it
  write_wait(1, 6'h3F, shared_pool[0], random_line(), '1, resp);
  check(resp == RespOkay, "line L written");

  // Fill port 0's return buffer of channel B with RREADY held low
  set_rready(0, 0);
  `DMC_BFM(0, cfg_stall_limit = 4 * SharedWindow)
  `DMC_BFM(0, cfg_age_limit = 4 * SharedWindow)
  reads_before = channel_b_reads();
  for (int n = 0; n < SharedHeldReads; n++) begin
    logic [AddrWidth-1:0] addr;
    addr = place_addr(1, $urandom_range(NumBanks - 1), $urandom_range(5000, 60000),
                      $urandom_range(31));
    void'(start_read(0, 6'($urandom_range(15)), addr));
  end
  reads_settle(reads_full);
  note($sformatf(
       "port 0 holds RREADY low, channel B issued %0d of its %0d reads",
       reads_full - reads_before,
       SharedHeldReads
       ));
  check(reads_full - reads_before < SharedHeldReads,
        "port 0's reads stop issuing once its return buffer of channel B is full");

  // Queue port 0's read of L behind them, and one of another pool line
  held_ticket = start_read(0, 6'($urandom_range(15)), shared_pool[0]);
  void'(start_read(0, 6'($urandom_range(15)), shared_pool[1]));
  repeat (1000) @(posedge aclk);
  reads_after = channel_b_reads();
  check(reads_after == reads_full, "port 0's read of L waits while its return buffer is full");

  // Ports 1 to 3 share L while port 0 holds
  shared_window(1, held_beats);
  note($sformatf(
       "with port 0 held, ports 1 to 3 read %0d, %0d and %0d beats in %0d aclk cycles",
       held_beats[1],
       held_beats[2],
       held_beats[3],
       SharedWindow
       ));
  for (int port = 1; port < NumPorts; port++) begin
    check(held_beats[port] * 100 >= free_beats[port] * SharedKeepPct, $sformatf(
          "port %0d keeps %0d of its %0d read beats while port 0 holds RREADY low (%0d%% needed)",
          port,
          held_beats[port],
          free_beats[port],
          SharedKeepPct
          ));
  end

  // Release port 0 and check every read
  set_rready(0, 100);
  drain_report("shared lines after port 0 takes R again", 60000, idle);
  check(worst_resp(0, held_ticket) == RespOkay, "port 0's read of L answered OKAY");
  check(model.errors == 0, "every read of every port returns the reference model's data");
  `DMC_BFM(0, cfg_stall_limit = 20000)
  `DMC_BFM(0, cfg_age_limit = 50000)
endtask

// Long PHY update figures
localparam int UpdateEighths = 32;
localparam int UpdateForcedDebt = 48;
localparam int UpdateLowestStart = 44;
localparam int UpdateRounds = 3;
localparam int UpdatePaydownRefs = 9;

// Debt of a device model in eighths, with the eighth in progress
function automatic real device_eighths(int channel);
  real refi;
  refi = real'(sets[active_set].refi);
  if (channel == 0)
    return real'(g_chan[0].u_dram.debt) + real'(g_chan[0].u_dram.refresh_acc) / refi;
  return real'(g_chan[1].u_dram.debt) + real'(g_chan[1].u_dram.refresh_acc) / refi;
endfunction

function automatic int device_debt(int channel);
  return channel == 0 ? g_chan[0].u_dram.debt : g_chan[1].u_dram.debt;
endfunction

// Commands of a channel other than the PRE all banks and REF all banks of a debt pay-down
function automatic longint other_commands(int channel);
  if (channel == 0) begin
    return g_chan[0].u_dram.commands - g_chan[0].u_dram.kind_count[g_chan[0].u_dram.KindPreAll] -
        g_chan[0].u_dram.kind_count[g_chan[0].u_dram.KindRefAb];
  end
  return g_chan[1].u_dram.commands - g_chan[1].u_dram.kind_count[g_chan[1].u_dram.KindPreAll] -
      g_chan[1].u_dram.kind_count[g_chan[1].u_dram.KindRefAb];
endfunction

// One PHY update held a given number of DFI clocks after its acknowledge, with the debt watched
task automatic long_update(input int round, input int channel, input int hold, output int waited,
                           output real worst);
  longint others[NumChannels];
  longint start;
  real debt_a;
  real debt_b;
  bit open;
  bit paydown_only;
  bit settled;
  bit acked;
  bit over;
  open = 1;
  settled = 0;
  acked = 0;
  over = 0;
  worst = -64.0;
  start = dfi_clock;
  fork
    begin
      u_phy.phy_update(channel, hold, waited);
      open = 0;
    end

    // Sample between edges, once the models have taken each clock's command
    while (open) begin
      @(negedge core_clk);
      for (int side = 0; side < NumChannels; side++) begin
        if (device_eighths(side) > worst) worst = device_eighths(side);
        if (!over && device_debt(side) > 64) begin
          over   = 1;
          debt_a = device_eighths(side);
          note($sformatf(
               "round %0d: channel %0d owes %0.1f eighths %0d DFI clocks after the request",
               round,
               side,
               debt_a,
               dfi_clock - start
               ));
        end
      end

      // Count commands from the end of the request's grace to the acknowledge
      if (!settled && u_phy.update_seen >= 0 &&
          u_phy.cycle - u_phy.update_seen >= u_phy.update_grace) begin
        settled = 1;
        for (int side = 0; side < NumChannels; side++) others[side] = other_commands(side);
      end
      if (!acked && dfi_phyupd_ack[channel]) begin
        acked  = 1;
        debt_a = device_eighths(0);
        debt_b = device_eighths(1);
        note($sformatf(
             "round %0d: acknowledge %0d DFI clocks after the request, debt %0.1f and %0.1f",
             round,
             dfi_clock - start,
             debt_a,
             debt_b
             ));
        check(device_debt(0) <= 24 + 1 && device_debt(1) <= 24 + 1, $sformatf(
              "round %0d: acknowledge with the debt of both channels at most +24", round));
        paydown_only = settled && other_commands(0) == others[0] && other_commands(1) == others[1];
        check(paydown_only, $sformatf(
              "round %0d: only PRE all and REF all before the acknowledge", round));
      end
    end
  join
endtask

// PHY updates of the longest length at the highest MR4 rate, each requested at the debt at which
// refreshes go ahead of traffic
task automatic test_phyupd_long();
  timing_t t;
  logic [31:0] value;
  int hold;
  int bound;
  bit reached;
  cfg_mr4_interval = 1;
  cfg_zq_interval  = 0;
  power_on();
  init_dram();
  reg_write(RegMr4Limit, 32'h7);
  g_chan[0].u_dram.mr4_value = 8'h07;
  g_chan[1].u_dram.mr4_value = 8'h07;

  // Hold in DFI clocks, where an eighth of the interval at rate 7 is REFI / 32, and the
  // acknowledge bound with the longest pay-down
  t = sets[active_set];
  hold = int'(t.refi) * UpdateEighths / 32;
  bound = int'(t.rl) + int'(t.rdlat_max) + 8 + int'(t.rfc_ab) + int'(t.ras) + int'(t.rp_ab) +
      UpdatePaydownRefs * (int'(t.rfc_ab) + 8);

  feed_stop = 0;
  fork
    conflict_port(0, 30);
    conflict_port(1, 30);
    conflict_port(2, 30);
    conflict_port(3, 30);
    begin
      reached = 0;
      for (int waited = 0; waited < 100 && !reached; waited++) begin
        reg_read(RegMr4Status, value);
        reached = value == 32'h0707;
        if (!reached) repeat (50) @(posedge aclk);
      end
      check(reached, "the controller reads MR4 rate 7 on both channels");

      for (int round = 0; round < UpdateRounds; round++) begin
        int  channel;
        int  waited;
        real start_debt;
        real debt_a;
        real debt_b;
        real worst;

        // Wait until the higher debt is where refreshes are forced, then a little more
        reached = 0;
        for (int clock = 0; clock < 40000 && !reached; clock++) begin
          int higher;
          @(posedge core_clk);
          higher  = device_debt(0) > device_debt(1) ? device_debt(0) : device_debt(1);
          reached = higher >= UpdateForcedDebt - 1 && higher <= UpdateForcedDebt;
        end
        repeat ($urandom_range(127)) @(posedge core_clk);
        start_debt = device_eighths(0) > device_eighths(1) ? device_eighths(0) : device_eighths(1);
        check(reached && start_debt >= real'(UpdateLowestStart), $sformatf(
              "round %0d: a channel owes %0.1f eighths under row conflicts", round, start_debt));

        // Hold the request for the whole update
        channel = $urandom_range(1);
        debt_a  = device_eighths(0);
        debt_b  = device_eighths(1);
        note($sformatf(
             "round %0d: PHY update on channel %0d at debt %0.1f and %0.1f, held %0d DFI clocks",
             round,
             channel,
             debt_a,
             debt_b,
             hold
             ));
        long_update(round, channel, hold, waited, worst);
        note($sformatf("round %0d: largest debt during the update %0.1f eighths", round, worst));
        check(waited <= bound + 1, $sformatf(
              "round %0d: acknowledge within the bound with the longest pay-down (%0d DFI clocks)",
              round,
              bound
              ));
        check(worst < 66.0, $sformatf(
              "round %0d: refresh debt at the pins stays within +64 and the counter's phase", round
              ));
      end
      feed_stop = 1;
    end
  join
  drain_check("row conflicts around long PHY updates", 60000);
  note($sformatf(
       "largest refresh debt %0d and %0d", g_chan[0].u_dram.debt_max, g_chan[1].u_dram.debt_max));
  cfg_mr4_interval = 0;
  cfg_zq_interval  = 200;
endtask

// Tests of this file; returns 0 for a name it does not hold
function automatic bit hold_test_known(string name);
  return name inside {"rready_shared_line", "phyupd_long"};
endfunction

task automatic run_hold_test(input string name);
  case (name)
    "rready_shared_line": test_rready_shared_line();
    default: test_phyupd_long();
  endcase
endtask
