// DFI PHY clock, initialization and update model

module lnd_dmc_phy_clock
  import lnd_dmc_pkg::*;
(
    output logic                                                   core_clk,
    output logic [FreqSetWidth-1:0]                                clock_set,
    input  logic [ NumChannels-1:0]                                dfi_init_start,
    input  logic [ NumChannels-1:0][DfiFreqWidth-1:0]              dfi_frequency,
    output logic [ NumChannels-1:0]                                dfi_init_complete,
    output logic [ NumChannels-1:0]                                dfi_phyupd_req,
    input  logic [ NumChannels-1:0]                                dfi_phyupd_ack,
    input  logic [ NumChannels-1:0]                                dfi_ctrlupd_req,
    output logic [ NumChannels-1:0]                                dfi_ctrlupd_ack,
    input  logic [ NumChannels-1:0][   NumPhases-1:0]              dfi_cs,
    input  logic [ NumChannels-1:0][   NumPhases-1:0][CaWidth-1:0] dfi_address,
    input  logic [ NumChannels-1:0]                                dfi_rddata_en,
    input  logic [ NumChannels-1:0]                                dfi_wrdata_en
);

  localparam int NumCodes = 2 ** DfiFreqWidth;

  // Frequency codes, written by the testbench
  int half_period_of_code[NumCodes];
  int set_of_code[NumCodes];
  timing_t set_timing[NumFreqSets];

  // Knobs
  bit no_answer = 0;
  bit active = 1;
  int update_grace = 3;
  int answer_delay = 6;
  int relock_time = 12;
  int ctrlupd_delay = 3;
  int ctrlupd_hold = 4;

  // Most REF all banks of a channel's debt pay-down before an update acknowledge
  int paydown_limit = 9;

  // State and counts
  int half_period = 938;
  longint cycle = 0;
  int errors = 0;
  longint checks = 0;
  int init_answers = 0;
  int init_ignored = 0;
  int phyupd_count = 0;
  int ctrlupd_count = 0;
  int ack_wait_max = 0;
  bit switching = 0;
  bit clock_changed = 0;
  longint last_init_rise = -1;

  // Update state: the clock the open request was first seen, and whether it abandons a switch
  longint update_seen = -1;
  bit update_abandons = 0;
  int update_late_commands = 0;

  // Debt pay-down of the open update: whether each channel precharged, and its REF all banks
  logic [NumChannels-1:0] paydown_pre = '0;
  int paydown_refs[NumChannels];
  int paydown_commands = 0;
  int paydown_refs_max = 0;

  // End of the waits that each channel's issued commands impose, when the testbench keeps them
  bit busy_known = 0;
  longint busy_until[NumChannels];
  bit set_point_ahead = 0;

  // Report a violation; a self-test that provokes them prints instead
  bit expect_errors = 0;

  function automatic void fail(string what);
    errors++;
    if (expect_errors) $display("phy: flagged: %s (DFI clock %0d)", what, cycle);
    else $error("phy: %s (DFI clock %0d)", what, cycle);
  endfunction

  // Map a DFI frequency code to a set and its clock
  function automatic void map_code(int code, int set, int period);
    half_period_of_code[code] = period / 2;
    set_of_code[code] = set;
  endfunction

  // Start on a given set's clock
  function automatic void start_at(int code);
    if (half_period_of_code[code] == 0) begin
      fail($sformatf("start on code %0d, which names no clock", code));
      return;
    end
    half_period = half_period_of_code[code];
    clock_set   = FreqSetWidth'(set_of_code[code]);
  endfunction

  initial begin
    core_clk = 1'b0;
    clock_set = '0;
    dfi_init_complete = '1;
    dfi_phyupd_req = '0;
    dfi_ctrlupd_ack = '0;
    #1;
    forever begin
      #(half_period) core_clk = 1'b1;
      #(half_period) core_clk = 1'b0;
    end
  end

  always @(posedge core_clk) cycle <= cycle + 1;

  // Initialization and frequency change handshake
  initial begin
    int code;
    int waited;
    bit abandoned;
    forever begin
      @(posedge core_clk);
      if (!active) continue;
      checks++;
      if (dfi_init_start[0] !== dfi_init_start[1]) begin
        fail("dfi_init_start differs between channels");
      end
      if (dfi_init_start[0] !== 1'b1) begin
        last_init_rise = -1;
        continue;
      end
      if (last_init_rise >= 0) continue;
      last_init_rise = cycle;
      if (dfi_phyupd_req != 0 || dfi_phyupd_ack != 0) begin
        fail("dfi_init_start raised while a PHY update is open");
      end
      if (no_answer || dfi_phyupd_req != 0) begin
        init_ignored++;
        continue;
      end
      code = int'(dfi_frequency[0]);
      if (dfi_frequency[0] !== dfi_frequency[1]) fail("dfi_frequency differs between channels");
      if (half_period_of_code[code] == 0) begin
        fail($sformatf("dfi_frequency %0d names no clock", code));
        continue;
      end

      // Answer after a delay unless the controller gives up or an update opens
      abandoned = 0;
      for (waited = 0; waited < answer_delay; waited++) begin
        @(posedge core_clk);
        if (dfi_init_start[0] !== 1'b1 || dfi_phyupd_req != 0) begin
          abandoned = 1;
          break;
        end
      end
      if (abandoned) begin
        init_ignored++;
        continue;
      end
      switching = 1;
      dfi_init_complete <= '0;
      repeat (3) @(posedge core_clk);

      // Change the clock between edges
      @(negedge core_clk);
      half_period = half_period_of_code[code];
      clock_set = FreqSetWidth'(set_of_code[code]);
      clock_changed = 1;
      for (waited = 0; waited < relock_time; waited++) begin
        @(posedge core_clk);
        checks++;
        if (dfi_init_start[0] !== 1'b1)
          fail("dfi_init_start dropped before dfi_init_complete rose");
      end
      dfi_init_complete <= '1;
      init_answers++;
      @(posedge core_clk);
      while (dfi_init_start[0] === 1'b1) @(posedge core_clk);
      switching = 0;
      last_init_rise = -1;
    end
  end

  // Longest wait for the update acknowledge in the active set: the drain plus the waits of the
  // commands in progress. An update that abandons a switch also waits out the abandonment, and
  // without the commands' waits the longest command is taken.
  function automatic int ack_bound(longint seen);
    timing_t t;
    longint  in_progress;
    t = set_timing[clock_set];
    if (update_abandons || !busy_known) begin
      in_progress = int'(t.rfc_ab) > int'(t.fc) ? int'(t.rfc_ab) : int'(t.fc);
    end else begin
      in_progress = 0;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (busy_until[channel] - seen > in_progress) in_progress = busy_until[channel] - seen;
      end
    end
    return int'(t.rl) + int'(t.rdlat_max) + 8 + int'(in_progress);
  endfunction

  // Time that a debt pay-down adds to the acknowledge bound: RAS + RP_AB for the precharge and
  // RFC_AB + 8 for each REF all banks of the channel that needs most. The channels pay at once.
  function automatic int paydown_time(int refs);
    timing_t t;
    t = set_timing[clock_set];
    return int'(t.ras) + int'(t.rp_ab) + refs * (int'(t.rfc_ab) + 8);
  endfunction

  // Pay-down time of the commands seen in the open update
  function automatic int paydown_seen();
    int refs;
    refs = paydown_refs[0] > paydown_refs[1] ? paydown_refs[0] : paydown_refs[1];
    if (paydown_pre == '0 && refs == 0) return 0;
    return paydown_time(refs);
  endfunction

  // A PRE all banks or REF all banks command in phase 0 of a channel
  function automatic bit paydown_command(int channel, output bit refresh);
    refresh = dfi_address[channel][0] == 6'b101000;
    return dfi_cs[channel] == 4'b0001 && (refresh || dfi_address[channel][0] == 6'b110000);
  endfunction

  // PHY update on one channel: request, wait for the acknowledge, hold, release
  task automatic phy_update(input int channel, input int hold, output int waited);
    int bound;
    int longest;
    longint seen;

    // A PHY asks for an update only while its clock runs, never inside its own clock change
    @(posedge core_clk);
    while (switching) @(posedge core_clk);
    dfi_phyupd_req[channel] <= 1'b1;
    phyupd_count++;

    // Count from the clock the request is seen, and take the bound once the commands already
    // under way have gone out. Wait as long as the longest pay-down allows.
    waited  = 0;
    bound   = 0;
    longest = 0;
    do begin
      @(posedge core_clk);
      waited++;
      if (waited == 1) seen = cycle;
      if (waited == update_grace + 1) begin
        bound   = ack_bound(seen);
        longest = bound + paydown_time(paydown_limit);
      end
    end while (!dfi_phyupd_ack[channel] && (waited <= update_grace + 1 || waited <= longest + 1));

    // Check the acknowledge against the pay-down that went, with the loop's own clock of slack
    checks++;
    if (dfi_phyupd_ack[channel] && waited > update_grace + 2 && waited > bound + paydown_seen() + 2)
    begin
      fail($sformatf(
           "dfi_phyupd_ack on channel %0d %0d DFI clocks after the request, beyond %0d",
           channel,
           waited - 1,
           bound + paydown_seen()
           ));
    end
    if (!dfi_phyupd_ack[channel]) begin
      fail($sformatf(
           "no dfi_phyupd_ack on channel %0d within %0d DFI clocks of the request", channel, longest
           ));
      while (!dfi_phyupd_ack[channel] && waited < 100000) begin
        @(posedge core_clk);
        waited++;
      end
    end
    if (waited > ack_wait_max) ack_wait_max = waited;
    repeat (hold) @(posedge core_clk);
    dfi_phyupd_req[channel] <= 1'b0;
    repeat (32) begin
      @(posedge core_clk);
      if (!dfi_phyupd_ack[channel]) break;
    end
    checks++;
    if (dfi_phyupd_ack[channel]) fail("dfi_phyupd_ack held after the request fell");
  endtask

  // Only deselects from dfi_init_start until the new clock runs
  always @(posedge core_clk) begin
    if (active && dfi_cs != '0 && (dfi_init_start != '0 || dfi_init_complete != '1)) begin
      fail($sformatf(
           "command on channel %0d while dfi_init_start is %b and dfi_init_complete %b",
           dfi_cs[0] != '0 ? 0 : 1,
           dfi_init_start,
           dfi_init_complete
           ));
    end
  end

  // No command starts once an update request is seen, except those already under way. An
  // update that abandons a switch, or comes after the set point moved and before the clock
  // change began, lets the sequencer restore the old set point first.
  always @(posedge core_clk) begin
    logic [NumChannels-1:0][NumPhases-1:0] commands_left;
    bit paying;
    bit refresh;
    if (!active) begin
      update_seen = -1;
    end else if (dfi_phyupd_req == '0 && dfi_phyupd_ack == '0) begin
      update_seen = -1;
    end else begin
      if (update_seen < 0) begin
        update_seen = cycle;
        update_abandons = (dfi_init_start != '0 && dfi_init_complete == '1) || set_point_ahead;
        paydown_pre = '0;
        paydown_refs = '{default: 0};
      end
      checks++;

      // Before the acknowledge, the precharge and refreshes of a debt pay-down may go
      paying = dfi_phyupd_ack == '0 && cycle - update_seen >= update_grace;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (paying && paydown_command(channel, refresh)) begin
          commands_left[channel] = '0;
          paydown_commands++;
          if (refresh) paydown_refs[channel]++;
          else paydown_pre[channel] = 1'b1;
          if (paydown_refs[channel] > paydown_refs_max) paydown_refs_max = paydown_refs[channel];
          if (refresh && paydown_refs[channel] == paydown_limit + 1) begin
            fail($sformatf(
                 "more than %0d REF all banks on channel %0d before dfi_phyupd_ack",
                 paydown_limit,
                 channel
                 ));
          end
        end else begin
          commands_left[channel] = dfi_cs[channel];
        end
      end
      if (!update_abandons && commands_left != '0 && cycle - update_seen >= update_grace) begin
        update_late_commands++;
        fail($sformatf(
             "command on channel %0d %0d DFI clocks after dfi_phyupd_req was seen",
             commands_left[0] != '0 ? 0 : 1,
             cycle - update_seen
             ));
      end
    end
  end

  // Nothing may move on the DFI while an update is acknowledged
  always @(posedge core_clk) begin
    if (active && dfi_phyupd_ack != '0 && !$isunknown(dfi_phyupd_ack)) begin
      checks++;
      if (dfi_cs != '0) fail("command while dfi_phyupd_ack is high");
      if (dfi_rddata_en != '0 || dfi_wrdata_en != '0)
        fail("data moves while dfi_phyupd_ack is high");
    end
  end

  // Controller update: acknowledge, hold, release, and see the request fall
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_ctrlupd
    initial begin
      forever begin
        @(posedge core_clk);
        if (!active || dfi_ctrlupd_req[channel] !== 1'b1) continue;
        repeat (ctrlupd_delay) @(posedge core_clk);
        dfi_ctrlupd_ack[channel] <= 1'b1;
        repeat (ctrlupd_hold) @(posedge core_clk);
        dfi_ctrlupd_ack[channel] <= 1'b0;
        ctrlupd_count++;
        repeat (16) begin
          @(posedge core_clk);
          if (dfi_ctrlupd_req[channel] !== 1'b1) break;
        end
        checks++;
        if (dfi_ctrlupd_req[channel] === 1'b1) begin
          fail($sformatf("dfi_ctrlupd_req of channel %0d held after the acknowledge", channel));
          while (dfi_ctrlupd_req[channel] === 1'b1) @(posedge core_clk);
        end
      end
    end
  end

  function automatic void report();
    $display(
        "phy: %0d checks, %0d errors, %0d clock changes, %0d init requests not answered, %0d PHY updates (longest acknowledge %0d, %0d commands after a request, %0d of a pay-down, at most %0d REF all banks), %0d controller updates",
        checks, errors, init_answers, init_ignored, phyupd_count, ack_wait_max,
        update_late_commands, paydown_commands, paydown_refs_max, ctrlupd_count);
  endfunction

endmodule
