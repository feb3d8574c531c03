// Sequencer unit testbench

module tb_dmc_seq;
  import lnd_dmc_pkg::*;

  parameter int SoakCycles = 40000;

  localparam int Never = -1;
  localparam longint NeverAt = -1;
  localparam longint WaitLimit = 200000;
  localparam int OverheadTarget = 200;

  // One command the sequencer sent to a scheduler
  typedef struct {
    longint raise;
    longint ack;
    cmd_kind_t kind;
    int ma;
    int op;
    int debt_raise;
    int debt_ack;
  } cmd_rec_t;

  // One command the specification's step list expects
  typedef struct {
    cmd_kind_t kind;
    int ma;
    int op;
  } cmd_exp_t;

  typedef cmd_exp_t exp_list_t[$];

  logic clk;
  logic rst_n;
  dmc_cfg_t cfg;
  timing_t timing;
  set_mrs_t [NumFreqSets-1:0] set_mrs;
  seq_op_t op;
  seq_state_t seq_state;
  freq_set_t seq_active_set;
  seq_event_t seq_event;
  logic [NumChannels-1:0] req_valid;
  mnt_req_t [NumChannels-1:0] req;
  logic [NumChannels-1:0] req_ack;
  logic [NumChannels-1:0] hold;
  logic [NumChannels-1:0] banks_closed;
  logic [NumChannels-1:0] maint_valid;
  logic [NumChannels-1:0] dfi_idle;
  logic [NumChannels-1:0] dfi_stopped;
  logic dfi_recover;
  logic [NumChannels-1:0][7:0] debt_bus;
  logic [NumChannels-1:0] ref_due;
  logic [NumChannels-1:0] queue_empty;
  logic disp_pending;
  logic [NumChannels-1:0] dfi_reset_n;
  logic [NumChannels-1:0] dfi_init_start;
  logic [NumChannels-1:0][DfiFreqWidth-1:0] dfi_frequency;
  logic [NumChannels-1:0] dfi_init_complete;
  logic [NumChannels-1:0] dfi_phyupd_req;
  logic [NumChannels-1:0] dfi_phyupd_ack;
  logic [NumChannels-1:0] dfi_ctrlupd_req;
  logic [NumChannels-1:0] dfi_ctrlupd_ack;

  lnd_dmc_seq u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .timing                (timing),
      .regs_set_mrs          (set_mrs),
      .regs_seq_op           (op),
      .seq_state             (seq_state),
      .seq_active_set        (seq_active_set),
      .seq_regs_event        (seq_event),
      .seq_sched_req_valid   (req_valid),
      .seq_sched_req         (req),
      .sched_seq_req_ack     (req_ack),
      .seq_sched_hold        (hold),
      .sched_seq_banks_closed(banks_closed),
      .maint_sched_req_valid (maint_valid),
      .dfi_seq_idle          (dfi_idle),
      .dfi_stopped           (dfi_stopped),
      .seq_dfi_recover       (dfi_recover),
      .maint_seq_debt        (debt_bus),
      .maint_seq_ref_due     (ref_due),
      .queue_seq_empty       (queue_empty),
      .disp_seq_pending      (disp_pending),
      .dfi_reset_n           (dfi_reset_n),
      .dfi_init_start        (dfi_init_start),
      .dfi_frequency         (dfi_frequency),
      .dfi_init_complete     (dfi_init_complete),
      .dfi_phyupd_req        (dfi_phyupd_req),
      .dfi_phyupd_ack        (dfi_phyupd_ack),
      .dfi_ctrlupd_req       (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack       (dfi_ctrlupd_ack)
  );

  int passed;
  int failed;
  longint cycle;

  // Set point and active set the testbench expects
  int fsp_model;
  int active_model;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Frequency sets: timing, mode registers and DFI clock of each
  timing_t set_timing[NumFreqSets];
  int set_half_period[NumFreqSets];
  int half_period;

  function automatic void program_sets();
    for (int set = 0; set < NumFreqSets; set++) begin
      timing_t t;
      t = '0;
      t.rcd = 8'd10;
      t.rp_pb = 8'd10;
      t.rp_ab = 8'd12;
      t.ras = 8'd22;
      t.rc = 8'd32;
      t.rrd = 8'd4;
      t.faw = 8'd16;
      t.ccd = 8'd2;
      t.ccdmw = 8'd8;
      t.rtw = 8'd8;
      t.wtr = 8'd6;
      t.rtp = 8'd2;
      t.wr_pre = 8'd12;
      t.rfc_ab = 8'd60;
      t.rfc_pb = 8'd30;
      t.pbr2pbr = 8'd23;
      t.mrw = 8'd4;
      t.mrr = 8'd4;
      t.xp = 8'(3 + set);
      t.cke = 8'd3;
      t.sr = 8'd8;
      t.xsr = 8'(20 + 5 * set);
      t.zqlat = 8'(8 + set);
      t.wl = 8'd4;
      t.rl = 8'd8;
      t.rdlat_max = 8'd10;
      t.refi = 16'd2080;
      t.zqcal = 16'(90 + 13 * set);
      t.fc = 16'(70 + 11 * set);
      set_timing[set] = t;
      set_mrs[set].mr1 = 8'(8'h10 + set);
      set_mrs[set].mr2 = 8'(8'h20 + set);
      set_mrs[set].mr3 = 8'(8'h30 + set);
      set_mrs[set].mr11 = 8'(8'h40 + set);
      set_mrs[set].mr12 = 8'(8'h50 + set);
      set_mrs[set].mr14 = 8'(8'h60 + set);
      set_mrs[set].mr22 = 8'(8'h70 + set);
      set_mrs[set].dfi_freq = 5'(8 + 3 * set);
    end
    set_half_period[0] = 938;
    set_half_period[1] = 1250;
    set_half_period[2] = 1876;
    set_half_period[3] = 2500;
  endfunction

  function automatic int set_of_code(int code);
    for (int set = 0; set < NumFreqSets; set++) begin
      if (int'(set_mrs[set].dfi_freq) == code) return set;
    end
    return Never;
  endfunction

  // Core clock; the PHY model sets its half period, which is never zero
  // verilator lint_off ZERODLY
  initial begin
    half_period = 938;
    clk = 1'b0;
    forever begin
      #(half_period) clk = 1'b1;
      #(half_period) clk = 1'b0;
    end
  end
  // verilator lint_on ZERODLY

  always @(posedge clk) cycle <= cycle + 1;

  // Registers stand-in: timing of the active set, one clock late
  always @(posedge clk) timing <= set_timing[seq_active_set];

  // Events the sequencer reports
  int count_init_done;
  int count_switch_done;
  int count_phy_fail;
  int count_refused;
  int count_sr_entered;
  int count_recover;
  longint last_switch_done;
  longint last_phy_fail;
  longint last_refused;

  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_event.init_done) count_init_done++;
      if (seq_event.switch_done) begin
        count_switch_done++;
        last_switch_done = cycle;
      end
      if (seq_event.phy_fail) begin
        count_phy_fail++;
        last_phy_fail = cycle;
      end
      if (seq_event.refused) begin
        count_refused++;
        last_refused = cycle;
      end
      if (seq_event.sr_entered) count_sr_entered++;
      if (dfi_recover) count_recover++;
    end
  end

  // Traffic stand-in: queues and the dispatcher
  int traffic_percent;
  int queue_count;
  bit arrive_q;

  // Scheduler stand-ins: acknowledge after a random delay and record the command stream
  int ack_min;
  int ack_max;
  int wait_left[NumChannels];
  bit seen[NumChannels];
  longint seen_at[NumChannels];
  int seen_debt[NumChannels];
  cmd_rec_t log_cmds[NumChannels][$];
  bit cke_high[NumChannels];
  int maint_wait[NumChannels];
  int busy_left[NumChannels];
  bit pick_q[NumChannels];
  int queue_cmds;
  int queue_cmds_held;
  int hold_age;
  int debt[NumChannels];
  int debt_period;
  int debt_tick;
  int debt_min_seen;
  int debt_max_seen;
  int debt_peak;
  bit maint_on;
  bit maint_raise_mrr[NumChannels];

  // A request is picked when its wait has passed and acknowledged in the next clock, as the
  // scheduler's issue stage does
  logic [NumChannels-1:0] picked;
  assign req_ack = picked;

  function automatic bit debt_counts(seq_state_t state);
    return state == SeqNormal || state == SeqPowerDown || state == SeqSwitch ||
        state == SeqPhyUpdate;
  endfunction

  always @(posedge clk or negedge rst_n) begin : sched_standin
    if (!rst_n) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        wait_left[chan] = between(ack_min, ack_max);
        seen[chan] = 0;
        picked[chan] <= 1'b0;
        cke_high[chan] = 0;
        maint_wait[chan] = 0;
        busy_left[chan] = 0;
        pick_q[chan] = 0;
        maint_valid[chan] <= 1'b0;
        banks_closed[chan] <= 1'b1;
        dfi_idle[chan] <= 1'b1;
      end
      hold_age = 0;
    end else begin
      hold_age = hold[0] ? hold_age + 1 : 0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        // Sequencer requests first
        if (req_valid[chan] || req_ack[chan]) begin
          if (!seen[chan]) begin
            seen[chan] = 1;
            seen_at[chan] = cycle;
            seen_debt[chan] = debt[chan];
          end
          if (req_ack[chan]) begin
            cmd_rec_t rec;
            check(req_valid[chan], "acknowledge without a request");
            rec.raise = seen_at[chan];
            rec.ack = cycle;
            rec.kind = req[chan].kind;
            rec.ma = int'(req[chan].ma);
            rec.op = int'(req[chan].op);
            rec.debt_raise = seen_debt[chan];
            rec.debt_ack = debt[chan];
            log_cmds[chan].push_back(rec);
            seen[chan] = 0;
            picked[chan] <= 1'b0;
            wait_left[chan] <= between(ack_min, ack_max);
            check(!(dfi_phyupd_ack != '0), "command issued while dfi_phyupd_ack is high");
            check(!(dfi_init_start != '0), "command issued while dfi_init_start is high");
            check(cke_high[chan] || req[chan].kind == CmdPdx, $sformatf(
                  "command %0d while CKE is low", req[chan].kind));
            case (req[chan].kind)
              CmdPde: cke_high[chan] = 0;
              CmdPdx: cke_high[chan] = 1;
              CmdPreAll: banks_closed[chan] <= 1'b1;
              CmdRefAb: begin
                check(banks_closed[chan], $sformatf("REF all banks with a bank open on ch%0d", chan
                      ));
                debt[chan] -= 8;
              end
              default: ;
            endcase
          end else if (wait_left[chan] == 0) begin
            picked[chan] <= 1'b1;
          end else begin
            wait_left[chan] <= wait_left[chan] - 1;
          end
        end

        // Maintenance requests served only while not held, and only raised in Normal
        if (maint_valid[chan]) begin
          if (!req_valid[chan] && cke_high[chan] && !hold[chan]) begin
            if (maint_wait[chan] == 0) begin
              maint_valid[chan] <= 1'b0;
              if (!maint_raise_mrr[chan]) debt[chan] -= 1;
              else busy_left[chan] = between(6, 14);
            end else begin
              maint_wait[chan]--;
            end
          end
        end else if (maint_on && seq_state == SeqNormal && (debt[chan] > 0 || chance(
                1
            )) && chance(
                20
            )) begin
          maint_valid[chan] <= 1'b1;
          maint_raise_mrr[chan] = !(debt[chan] > 0);
          maint_wait[chan] = between(0, 12);
        end

        // Queue work: picked while not held, issued a clock later
        if (pick_q[chan] && cke_high[chan]) begin
          queue_cmds++;
          if (hold_age > 2) queue_cmds_held++;
          busy_left[chan] = between(4, 18);
          banks_closed[chan] <= 1'b0;
          if (chan == 0 && queue_count > 0) queue_count--;
        end
        pick_q[chan] = !hold[chan] && queue_count > 0 && cke_high[chan] && chance(60);
        if (busy_left[chan] > 0) busy_left[chan]--;
        dfi_idle[chan] <= busy_left[chan] == 0;
      end
    end
  end

  // Debt stand-in, in eighths of tREFI
  always @(posedge clk) begin
    if (rst_n) begin
      if (debt_counts(seq_state)) begin
        debt_tick++;
        if (debt_tick >= debt_period) begin
          debt_tick = 0;
          for (int chan = 0; chan < NumChannels; chan++) debt[chan]++;
        end
      end
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (debt[chan] < debt_min_seen) debt_min_seen = debt[chan];
        if (debt[chan] > debt_max_seen) debt_max_seen = debt[chan];
        if (debt[chan] > debt_peak) debt_peak = debt[chan];
      end
    end
  end

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_debt
    assign debt_bus[chan] = 8'(debt[chan]);
    assign ref_due[chan]  = debt[chan] > 0;
  end

  // Requests arriving at the dispatcher and the queues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count = 0;
      arrive_q <= 1'b0;
    end else begin
      if (arrive_q) queue_count++;
      arrive_q <= chance(traffic_percent);
    end
  end

  assign disp_pending = arrive_q;
  assign queue_empty  = {NumChannels{queue_count == 0}};

  // PHY model: initialization handshake and clock change
  bit phy_answer;
  int answer_delay;
  int relock_time;
  longint hs_rise;
  longint hs_drop;
  longint hs_done;
  longint hs_fall;
  int hs_answers;

  initial begin
    dfi_init_complete = '1;
    forever begin
      int code;
      bit abandoned;
      @(posedge clk);
      if (dfi_init_start[0] !== 1'b1) continue;
      hs_rise = cycle;
      hs_drop = NeverAt;
      hs_done = NeverAt;
      if (!phy_answer || dfi_phyupd_req != '0) begin
        while (dfi_init_start[0] === 1'b1) @(posedge clk);
        hs_fall = cycle;
        continue;
      end
      code = int'(dfi_frequency[0]);
      abandoned = 0;
      for (int waited = 0; waited < answer_delay; waited++) begin
        @(posedge clk);
        if (dfi_init_start[0] !== 1'b1 || dfi_phyupd_req != '0) begin
          abandoned = 1;
          break;
        end
      end
      if (abandoned) begin
        while (dfi_init_start[0] === 1'b1) @(posedge clk);
        hs_fall = cycle;
        continue;
      end
      dfi_init_complete <= '0;
      hs_drop = cycle + 1;
      repeat (3) @(posedge clk);
      @(negedge clk);
      check(set_of_code(code) != Never, $sformatf("dfi_frequency %0d names no set", code));
      if (set_of_code(code) != Never) half_period = set_half_period[set_of_code(code)];
      repeat (relock_time) @(posedge clk);
      dfi_init_complete <= '1;
      hs_done = cycle + 1;
      hs_answers++;
      @(posedge clk);
      while (dfi_init_start[0] === 1'b1) @(posedge clk);
      hs_fall = cycle;
    end
  end

  // PHY model: update requests. With a channel's debt above +23 the acknowledge also waits for
  // the pay-down, and it then rises with the debt at most +24.
  int upd_bound;
  int upd_wait_max;
  int upd_count;
  int upd_paid;
  longint upd_ack_at;
  longint upd_fall_at[NumChannels];

  task automatic phy_update(input int chan, input int hold_clocks, input int extra = 0);
    int waited;
    int pay_bound;
    bit pay;
    timing_t t;
    t = set_timing[active_model];
    dfi_phyupd_req[chan] <= 1'b1;
    upd_count++;
    upd_bound = int'(t.rl) + int'(t.rdlat_max) + 8 +
        (t.fc > 16'(t.rfc_ab) ? int'(t.fc) : int'(t.rfc_ab)) + extra;
    pay_bound = int'(t.ras) + int'(t.rp_ab) + 9 * (int'(t.rfc_ab) + 8) + 2 * int'(t.fc) +
        2 * int'(t.mrw) + int'(t.xp) + int'(t.cke);
    pay = 0;
    waited = 0;
    do begin
      if (debt_counts(seq_state) && (debt[0] > 23 || debt[1] > 23)) pay = 1;
      @(posedge clk);
      waited++;
    end while (!dfi_phyupd_ack[chan] && waited < upd_bound + pay_bound + 50);
    upd_ack_at = cycle;
    check(dfi_phyupd_ack[chan], $sformatf(
          "no dfi_phyupd_ack on channel %0d in %0d clocks", chan, waited));
    check(waited <= upd_bound + (pay ? pay_bound : 0), $sformatf(
          "dfi_phyupd_ack after %0d clocks, bound %0d", waited, upd_bound + (pay ? pay_bound : 0)));
    if (debt_counts(seq_state)) begin
      check(debt[0] <= 24 && debt[1] <= 24, $sformatf(
            "dfi_phyupd_ack on channel %0d at debt %0d and %0d", chan, debt[0], debt[1]));
    end
    if (pay) upd_paid++;
    if (waited > upd_wait_max) upd_wait_max = waited;
    repeat (hold_clocks) @(posedge clk);
    dfi_phyupd_req[chan] <= 1'b0;
    upd_fall_at[chan] = cycle;
    @(posedge clk);
    @(posedge clk);
    check(!dfi_phyupd_ack[chan], "dfi_phyupd_ack held after the request fell");
  endtask

  // PHY model: controller update answers
  bit ctrlupd_answer;
  int ctrlupd_count;
  int ctrlupd_idle_bad;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_ctrlupd
    initial begin
      dfi_ctrlupd_ack[chan] = 1'b0;
      forever begin
        @(posedge clk);
        if (dfi_ctrlupd_req[chan] !== 1'b1) continue;
        if (!(hold[chan] && dfi_idle == '1)) ctrlupd_idle_bad++;
        if (!ctrlupd_answer) begin
          while (dfi_ctrlupd_req[chan] === 1'b1) @(posedge clk);
          continue;
        end
        repeat (between(1, 5)) @(posedge clk);
        dfi_ctrlupd_ack[chan] <= 1'b1;
        repeat (between(1, 6)) @(posedge clk);
        check(dfi_ctrlupd_req[chan], "dfi_ctrlupd_req dropped before the acknowledge fell");
        dfi_ctrlupd_ack[chan] <= 1'b0;
        ctrlupd_count++;
        repeat (3) @(posedge clk);
        check(!dfi_ctrlupd_req[chan], "dfi_ctrlupd_req held after the acknowledge fell");
        while (dfi_ctrlupd_req[chan] === 1'b1) @(posedge clk);
      end
    end
  end

  // Register pulses
  task automatic pulse(input seq_op_t value);
    @(negedge clk);
    op = value;
    @(negedge clk);
    op = '0;
  endtask

  task automatic op_init(input int boot);
    seq_op_t value;
    value = '0;
    value.init_start = 1'b1;
    value.switch_target = freq_set_t'(boot);
    pulse(value);
  endtask

  task automatic op_switch(input int target);
    seq_op_t value;
    value = '0;
    value.switch_start = 1'b1;
    value.switch_target = freq_set_t'(target);
    pulse(value);
  endtask

  task automatic op_sr_enter();
    seq_op_t value;
    value = '0;
    value.sr_enter = 1'b1;
    pulse(value);
  endtask

  task automatic op_sr_exit();
    seq_op_t value;
    value = '0;
    value.sr_exit = 1'b1;
    pulse(value);
  endtask

  task automatic op_recover();
    seq_op_t value;
    value = '0;
    value.recover = 1'b1;
    pulse(value);
  endtask

  task automatic wait_state(input seq_state_t state, input string what);
    longint waited;
    waited = 0;
    while (seq_state != state && waited < WaitLimit) begin
      @(posedge clk);
      waited++;
    end
    check(seq_state == state, $sformatf("%s: state %0d, expected %0d", what, seq_state, state));
  endtask

  task automatic wait_clocks(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Expected command lists, written from the specification's steps
  function automatic cmd_exp_t cmd(cmd_kind_t kind);
    cmd_exp_t item;
    item.kind = kind;
    item.ma   = 0;
    item.op   = 0;
    return item;
  endfunction

  function automatic cmd_exp_t mrw(int ma, int value);
    cmd_exp_t item;
    item.kind = CmdMrw;
    item.ma   = ma;
    item.op   = value;
    return item;
  endfunction

  function automatic int mr13(int fsp_op, int fsp_wr, int vrcg);
    return (fsp_op << 7) | (fsp_wr << 6) | (vrcg << 3);
  endfunction

  function automatic void add_set_mrs(ref exp_list_t list, input int set);
    list.push_back(mrw(1, int'(set_mrs[set].mr1)));
    list.push_back(mrw(2, int'(set_mrs[set].mr2)));
    list.push_back(mrw(3, int'(set_mrs[set].mr3)));
    list.push_back(mrw(11, int'(set_mrs[set].mr11)));
    list.push_back(mrw(12, int'(set_mrs[set].mr12)));
    list.push_back(mrw(14, int'(set_mrs[set].mr14)));
    list.push_back(mrw(22, int'(set_mrs[set].mr22)));
  endfunction

  function automatic exp_list_t expect_init(int boot);
    exp_list_t list;
    list.push_back(cmd(CmdPdx));
    list.push_back(mrw(13, mr13(0, 0, 0)));
    add_set_mrs(list, boot);
    list.push_back(cmd(CmdZqStart));
    list.push_back(cmd(CmdZqLatch));
    return list;
  endfunction

  function automatic exp_list_t expect_switch(int target, int fsp);
    exp_list_t list;
    list.push_back(cmd(CmdPreAll));
    list.push_back(mrw(13, mr13(fsp, 1 - fsp, 1)));
    add_set_mrs(list, target);
    list.push_back(mrw(13, mr13(1 - fsp, 1 - fsp, 1)));
    list.push_back(mrw(13, mr13(1 - fsp, 1 - fsp, 0)));
    list.push_back(cmd(CmdZqStart));
    list.push_back(cmd(CmdZqLatch));
    return list;
  endfunction

  function automatic exp_list_t expect_abandon(int target, int fsp);
    exp_list_t list;
    list.push_back(cmd(CmdPreAll));
    list.push_back(mrw(13, mr13(fsp, 1 - fsp, 1)));
    add_set_mrs(list, target);
    list.push_back(mrw(13, mr13(1 - fsp, 1 - fsp, 1)));
    list.push_back(mrw(13, mr13(fsp, fsp, 1)));
    list.push_back(mrw(13, mr13(fsp, fsp, 0)));
    return list;
  endfunction

  // Compare a channel's commands from an index with a list, REF all banks left out
  function automatic void check_cmds(string what, int chan, int from, exp_list_t list);
    int index;
    int got;
    bit same;
    index = 0;
    got   = 0;
    same  = 1;
    for (int pos = from; pos < log_cmds[chan].size(); pos++) begin
      cmd_rec_t rec;
      rec = log_cmds[chan][pos];
      if (rec.kind == CmdRefAb) continue;
      got++;
      if (index >= list.size()) begin
        same = 0;
        $display("  %s ch%0d: extra command %0d ma %0d op 0x%02x", what, chan, rec.kind, rec.ma,
                 rec.op);
      end else if (rec.kind != list[index].kind || rec.ma != list[index].ma ||
                   rec.op != list[index].op) begin
        same = 0;
        $display("  %s ch%0d: command %0d is %0d ma %0d op 0x%02x, expected %0d ma %0d op 0x%02x",
                 what, chan, index, rec.kind, rec.ma, rec.op, list[index].kind, list[index].ma,
                 list[index].op);
      end
      index++;
    end
    check(same && got == list.size(), $sformatf(
          "%s ch%0d: %0d commands, expected %0d", what, chan, got, list.size()));
  endfunction

  // Find the n-th command of a kind (and MA) from an index
  function automatic int find_cmd(int chan, int from, cmd_kind_t kind, int ma, int nth);
    int seen_count;
    seen_count = 0;
    for (int pos = from; pos < log_cmds[chan].size(); pos++) begin
      if (log_cmds[chan][pos].kind == kind && (ma < 0 || log_cmds[chan][pos].ma == ma)) begin
        if (seen_count == nth) return pos;
        seen_count++;
      end
    end
    return Never;
  endfunction

  // Position of the MR13 write with an operand, from an index
  function automatic int find_mr13(int chan, int from, int value);
    for (int pos = from; pos < log_cmds[chan].size(); pos++) begin
      if (log_cmds[chan][pos].kind == CmdMrw && log_cmds[chan][pos].ma == 13 &&
          log_cmds[chan][pos].op == value)
        return pos;
    end
    return Never;
  endfunction

  function automatic longint ack_of(int chan, int pos);
    return pos == Never ? NeverAt : log_cmds[chan][pos].ack;
  endfunction

  // Clocks with a request waiting for its acknowledge, and requests raised
  longint req_cycles;
  longint req_raises;
  int withdrawals;
  logic [NumChannels-1:0] req_valid_prev;

  always @(posedge clk) begin
    if (req_valid != '0) req_cycles++;
    if ((req_valid & ~req_valid_prev) != '0) req_raises++;
    for (int chan = 0; chan < NumChannels; chan++) begin
      if (rst_n && req_valid_prev[chan] && !req_valid[chan]) withdrawals++;
    end
    req_valid_prev <= req_valid & ~req_ack;
  end

  // Last clock with a request, data or maintenance in flight, and the last with a request
  longint last_busy;
  longint last_request;

  always @(posedge clk) begin
    if (disp_pending || queue_empty != '1 || dfi_idle != '1 || maint_valid != '0) begin
      last_busy = cycle;
    end
    if (disp_pending || queue_empty != '1) begin
      last_request = cycle;
    end
  end

  // Switch bookkeeping
  int overhead_max;
  int overhead_min;
  int overhead_runs;
  longint hold_fall;
  logic hold_prev;

  always @(posedge clk) begin
    if (hold_prev && !hold[0]) hold_fall = cycle;
    hold_prev <= hold[0];
  end

  // Run a switch and check its commands against the step list
  task automatic run_switch(input int target, input bit measure, input string what,
                            input bit from_pd = 0);
    int from[NumChannels];
    int source;
    longint start;
    longint done;
    longint drained;
    longint sched_wait;
    longint cycles_from;
    longint raises_from;
    int overhead;
    int dones;
    int fails;
    bit expect_abandon_path;
    longint moved_ack;
    exp_list_t list;
    source = active_model;
    for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
    dones = count_switch_done;
    fails = count_phy_fail;
    drained = NeverAt;
    cycles_from = req_cycles;
    raises_from = req_raises;
    op_switch(target);
    start = cycle;
    while (count_switch_done == dones && count_phy_fail == fails && cycle - start < WaitLimit) begin
      @(posedge clk);
      if (drained == NeverAt && dfi_idle == '1 && hold[0]) drained = cycle;
    end
    done = cycle;
    wait_state(SeqNormal, what);
    expect_abandon_path = count_phy_fail != fails;
    check(count_switch_done != dones || expect_abandon_path, {what, ": no switch_done"});

    if (expect_abandon_path) begin
      list = expect_abandon(target, fsp_model);
    end else begin
      list = expect_switch(target, fsp_model);
    end
    if (from_pd) list.push_front(cmd(CmdPdx));

    // On an abandon a channel whose FSP-OP write was withdrawn for the update never sends it,
    // and the old set point is written FC after the last channel's FSP-OP write
    moved_ack = NeverAt;
    for (int chan = 0; chan < NumChannels; chan++) begin
      int pos;
      pos = find_mr13(chan, from[chan], mr13(1 - fsp_model, 1 - fsp_model, 1));
      if (pos != Never && ack_of(chan, pos) > moved_ack) moved_ack = ack_of(chan, pos);
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      int pos_wr;
      int pos_op;
      int pos_last;
      int pos_start;
      int pos_latch;
      exp_list_t chan_list;
      chan_list = list;
      if (expect_abandon_path && find_mr13(
              chan, from[chan], mr13(1 - fsp_model, 1 - fsp_model, 1)
          ) == Never) begin
        for (int index = 0; index < chan_list.size(); index++) begin
          if (chan_list[index].kind == CmdMrw && chan_list[index].ma == 13 &&
              chan_list[index].op == mr13(
                  1 - fsp_model, 1 - fsp_model, 1
              )) begin
            chan_list.delete(index);
            break;
          end
        end
      end
      check_cmds(what, chan, from[chan], chan_list);
      if (expect_abandon_path) begin
        int pos_old;
        int pos_low;
        pos_old = find_mr13(chan, from[chan], mr13(fsp_model, fsp_model, 1));
        pos_low = pos_old == Never ? Never :
            find_mr13(chan, pos_old, mr13(fsp_model, fsp_model, 0));
        check(moved_ack != NeverAt, {what, ": abandoned without an FSP-OP write"});
        if (pos_old != Never && pos_low != Never && moved_ack != NeverAt) begin
          check(ack_of(chan, pos_old) - moved_ack >= longint'(set_timing[source].fc), {
                what, ": old FSP-OP before FC"});
          check(ack_of(chan, pos_low) - ack_of(chan, pos_old) >= longint'(set_timing[source].fc), {
                what, ": VRCG low before FC"});
        end
      end
      pos_wr   = find_cmd(chan, from[chan], CmdMrw, 13, 0);
      pos_op   = find_cmd(chan, from[chan], CmdMrw, 13, 1);
      pos_last = find_cmd(chan, from[chan], CmdMrw, 13, 2);
      if (pos_wr == Never || pos_op == Never || pos_last == Never) continue;

      // Refresh: only with debt above zero, and paid before the blocked steps
      for (int pos = from[chan]; pos < log_cmds[chan].size(); pos++) begin
        if (log_cmds[chan][pos].kind != CmdRefAb) continue;
        check(log_cmds[chan][pos].debt_ack > 0, $sformatf(
              "%s ch%0d: REF all banks at debt %0d", what, chan, log_cmds[chan][pos].debt_ack));
        check(pos < pos_wr || pos > pos_op || log_cmds[chan][pos].debt_raise > 23, $sformatf(
              "%s ch%0d: REF all banks inside the mode-register writes", what, chan));
      end
      check(log_cmds[chan][pos_wr].debt_raise <= 1, $sformatf(
            "%s ch%0d: debt %0d left at MR13 FSP-WR", what, chan, log_cmds[chan][pos_wr].debt_raise
            ));

      if (!expect_abandon_path) begin
        check(log_cmds[chan][pos_last].debt_raise <= 1, $sformatf(
              "%s ch%0d: debt %0d after the clock change",
              what,
              chan,
              log_cmds[chan][pos_last].debt_raise
              ));
        check(hs_rise > log_cmds[chan][pos_op].ack, {what, ": dfi_init_start before MR13 FSP-OP"});
        check(
            hs_done != NeverAt && log_cmds[chan][pos_op+1].ack - hs_done >=
                  longint'(set_timing[target].fc),
            $sformatf(
            "%s: command %0d clocks after the clock change, FC %0d",
            what,
            log_cmds[chan][pos_op+1].ack - hs_done,
            set_timing[target].fc
            ));
        pos_start = find_cmd(chan, pos_last, CmdZqStart, -1, 0);
        pos_latch = find_cmd(chan, pos_last, CmdZqLatch, -1, 0);
        if (pos_start != Never && pos_latch != Never) begin
          check(ack_of(chan, pos_latch) - ack_of(chan, pos_start
                ) >= longint'(set_timing[target].zqcal), {what, ": ZQCAL LATCH before ZQCAL"});
          check(hold_fall - ack_of(chan, pos_latch) >= longint'(set_timing[target].zqlat), {
                what, ": traffic resumed before ZQLAT"});
        end
      end
    end

    if (expect_abandon_path) begin
      check(seq_active_set == freq_set_t'(source), {what, ": active set moved on abandon"});
    end else begin
      check(seq_active_set == freq_set_t'(target), {what, ": target set not active"});
      check(dfi_frequency[0] == set_mrs[target].dfi_freq, {what, ": dfi_frequency"});
      fsp_model = 1 - fsp_model;
      active_model = target;
    end

    // Overhead beyond the drain, the scheduler's command spacing, the DRAM waits and the PHY
    if (measure && !expect_abandon_path) begin
      // The first clock of each request is the sequencer's own
      sched_wait = (req_cycles - cycles_from) - (req_raises - raises_from);
      overhead = int'(done - start - (drained - start) - sched_wait - (hs_done - hs_rise) -
                      longint'(set_timing[target].fc) - longint'(set_timing[target].zqcal) -
                      longint'(set_timing[target].zqlat));
      $display(
          "tb_dmc_seq: %s: %0d DFI clocks: drain %0d, scheduler %0d, PHY %0d, FC %0d, ZQCAL %0d, ZQLAT %0d, overhead %0d",
          what, done - start, drained - start, sched_wait, hs_done - hs_rise,
          set_timing[target].fc, set_timing[target].zqcal, set_timing[target].zqlat, overhead);
      check(overhead <= OverheadTarget, $sformatf(
            "%s: overhead %0d over %0d", what, overhead, OverheadTarget));
      if (overhead > overhead_max) overhead_max = overhead;
      if (overhead < overhead_min) overhead_min = overhead;
      overhead_runs++;
    end
  endtask

  // REF all banks of a channel acknowledged from an index up to a clock
  function automatic int refs_until(int chan, int from, longint last_ack);
    int count;
    count = 0;
    for (int pos = from; pos < log_cmds[chan].size(); pos++) begin
      if (log_cmds[chan][pos].kind == CmdRefAb && log_cmds[chan][pos].ack <= last_ack) count++;
    end
    return count;
  endfunction

  // Reset and initialize
  task automatic apply_reset();
    rst_n = 1'b0;
    op = '0;
    dfi_phyupd_req = '0;
    dfi_stopped = '0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      debt[chan] = 0;
      log_cmds[chan].delete();
    end
    debt_tick = 0;
    fsp_model = 0;
    active_model = 0;
    wait_clocks(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_clocks(3);
  endtask

  task automatic run_init(input int boot, input bit expect_ok, input string what,
                          input bit reinit = 0);
    exp_list_t list;
    bit reset_seen_low;
    int from[NumChannels];
    int dones;
    int fails;
    longint reset_rise;
    longint start;
    for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
    dones = count_init_done;
    fails = count_phy_fail;
    reset_rise = NeverAt;
    reset_seen_low = 0;
    op_init(boot);
    start = cycle;
    while (count_init_done == dones && count_phy_fail == fails && cycle - start < WaitLimit) begin
      @(posedge clk);
      if (!dfi_reset_n[0]) reset_seen_low = 1;
      if (reset_rise == NeverAt && reset_seen_low && dfi_reset_n[0]) reset_rise = cycle;
      if (seq_state == SeqInit) check(hold == '1, {what, ": schedulers not held"});
    end
    if (!expect_ok) begin
      check(count_phy_fail != fails, {what, ": PHY_FAIL not raised"});
      wait_state(SeqReset, what);
      check(dfi_reset_n == '0, {what, ": RESET_n raised after a failed handshake"});
      check(log_cmds[0].size() == from[0], {what, ": commands after a failed handshake"});
      return;
    end
    check(count_init_done != dones, {what, ": INIT_DONE not raised"});
    wait_state(SeqNormal, what);
    check(seq_active_set == freq_set_t'(boot), {what, ": boot set not active"});
    check(dfi_frequency[0] == set_mrs[boot].dfi_freq, {what, ": dfi_frequency of the boot set"});
    for (int chan = 0; chan < NumChannels; chan++) begin
      int pos_pdx;
      int pos_mr13;
      int pos_start;
      int pos_latch;
      list = expect_init(boot);
      if (reinit) begin
        list.push_front(cmd(CmdPde));
        list.push_front(cmd(CmdPreAll));
      end
      check_cmds(what, chan, from[chan], list);
      pos_pdx   = find_cmd(chan, from[chan], CmdPdx, -1, 0);
      pos_mr13  = find_cmd(chan, from[chan], CmdMrw, 13, 0);
      pos_start = find_cmd(chan, from[chan], CmdZqStart, -1, 0);
      pos_latch = find_cmd(chan, from[chan], CmdZqLatch, -1, 0);
      if (pos_pdx == Never || pos_mr13 == Never || pos_start == Never || pos_latch == Never)
        continue;
      check(reset_rise - hs_done >= longint'(cfg.init_wait_reset) * 64, $sformatf(
            "%s: RESET_n high %0d clocks after the handshake", what, reset_rise - hs_done));
      check(ack_of(chan, pos_pdx) - reset_rise >= longint'(cfg.init_wait_cke) * 64, {
            what, ": CKE raised early"});
      check(ack_of(chan, pos_mr13) - ack_of(chan, pos_pdx) >= longint'(set_timing[boot].xsr), {
            what, ": MRW before XSR"});
      check(ack_of(chan, pos_latch) - ack_of(chan, pos_start) >= longint'(set_timing[boot].zqcal), {
            what, ": ZQCAL LATCH before ZQCAL"});
    end
    fsp_model = 0;
    active_model = boot;
  endtask

  task automatic set_defaults();
    cfg = '0;
    cfg.init_wait_reset = 16'd2;
    cfg.init_wait_cke = 16'd1;
    cfg.init_response_limit = 16'd40;
    ack_min = 0;
    ack_max = 4;
    traffic_percent = 0;
    maint_on = 0;
    debt_period = 37;
    phy_answer = 1;
    answer_delay = 6;
    relock_time = 12;
    ctrlupd_answer = 1;
  endtask

  // Set the debt of both channels
  task automatic set_debt(input int value0, input int value1);
    @(negedge clk);
    debt[0] = value0;
    debt[1] = value1;
  endtask

  // PHY update raised at one point of a switch, and whether it was seen after FSP-OP moved on a
  // channel and before the PHY dropped dfi_init_complete
  int upd_point;
  int upd_chan;
  int abandons_seen;
  bit fsp_moved;
  bit upd_ahead;

  always @(posedge clk) begin
    if (rst_n && seq_state == SeqSwitch) begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (req_ack[chan] && req[chan].kind == CmdMrw && int'(req[chan].ma) == 13 &&
            int'(req[chan].op) == mr13(
                1 - fsp_model, 1 - fsp_model, 1
            ))
          fsp_moved = 1;
      end
      if (dfi_init_complete != '1) fsp_moved = 0;
      if (fsp_moved && dfi_phyupd_req != '0) upd_ahead = 1;
    end
  end

  task automatic switch_with_update(input int target, input int point, input string what);
    int from0;
    int fails;
    from0 = log_cmds[0].size();
    fails = count_phy_fail;
    fsp_moved = 0;
    upd_ahead = 0;
    fork
      run_switch(target, 0, what);
      begin
        if (point < 0) begin
          // During the drain
          @(posedge clk);
          wait (seq_state == SeqSwitch);
          wait_clocks(-point);
        end else if (point == 100) begin
          // After dfi_init_start rises, before the PHY answers
          wait (dfi_init_start[0] === 1'b1);
          @(posedge clk);
        end else if (point == 102) begin
          // In the clock channel 0's FSP-OP write is acknowledged
          do
          @(posedge clk);
          while (!(req_ack[0] && req[0].kind == CmdMrw && int'(req[0].ma) == 13 &&
                   int'(req[0].op) == mr13(
              1 - fsp_model, 1 - fsp_model, 1
          )));
        end else if (point == 101) begin
          // During the FC wait after the clock change
          wait (dfi_init_start[0] === 1'b1);
          wait (dfi_init_start[0] === 1'b0);
          wait_clocks(5);
        end else begin
          // After the point-th command of channel 0
          wait (log_cmds[0].size() > from0 + point);
        end
        phy_update(upd_chan, between(1, 12));
      end
    join
    if (point == 100) check(upd_ahead, {what, ": update not seen during the handshake"});
    if (upd_ahead) begin
      check(count_phy_fail != fails, {what, ": switch not abandoned"});
    end else begin
      check(count_phy_fail == fails, {what, ": switch abandoned"});
    end
    if (upd_ahead) abandons_seen++;
  endtask

  // Stimulus
  initial begin
    int boot;
    int sets_visited;
    passed = 0;
    failed = 0;
    cycle = 0;
    count_init_done = 0;
    count_switch_done = 0;
    count_phy_fail = 0;
    count_refused = 0;
    count_sr_entered = 0;
    count_recover = 0;
    hs_answers = 0;
    upd_count = 0;
    upd_wait_max = 0;
    ctrlupd_count = 0;
    ctrlupd_idle_bad = 0;
    queue_cmds = 0;
    queue_cmds_held = 0;
    overhead_max = 0;
    overhead_min = 1000000;
    overhead_runs = 0;
    debt_min_seen = 0;
    debt_max_seen = 0;
    debt_peak = 0;
    upd_paid = 0;
    hold_fall = NeverAt;
    dfi_phyupd_req = '0;
    program_sets();
    set_defaults();
    apply_reset();

    // Reset state
    $display("tb_dmc_seq: reset state");
    check(seq_state == SeqReset, "state after reset");
    check(hold == '1 && dfi_reset_n == '0 && dfi_init_start == '0, "outputs after reset");

    // Operations refused before initialization
    $display("tb_dmc_seq: refusals in Reset");
    begin
      int refused;
      refused = count_refused;
      op_switch(1);
      op_sr_enter();
      op_recover();
      op_sr_exit();
      wait_clocks(3);
      check(count_refused == refused + 4, "switch, SR entry, recovery and SR exit not refused");
      check(log_cmds[0].size() == 0, "commands in Reset");
    end

    // Initialization whose PHY does not answer, then a good one
    $display("tb_dmc_seq: initialization, PHY silent");
    phy_answer = 0;
    run_init(1, 0, "init silent PHY");
    phy_answer = 1;
    boot = between(0, NumFreqSets - 1);
    $display("tb_dmc_seq: initialization, boot set %0d", boot);
    run_init(boot, 1, "init");
    half_period = set_half_period[boot];

    // Switches between every pair of sets, with no traffic, timed
    $display("tb_dmc_seq: switches between every pair of sets");
    ack_min = 0;
    ack_max = 0;
    debt_period = 100000;
    for (int from_set = 0; from_set < NumFreqSets; from_set++) begin
      for (int to_set = 0; to_set < NumFreqSets; to_set++) begin
        if (from_set == to_set) continue;
        if (active_model != from_set) run_switch(from_set, 0, $sformatf("switch to %0d", from_set));
        run_switch(to_set, 1, $sformatf("switch %0d to %0d", from_set, to_set));
      end
    end
    $display("tb_dmc_seq: the same with scheduler delays, traffic and debt");
    ack_min = 0;
    ack_max = 5;
    debt_period = 37;
    traffic_percent = 20;
    maint_on = 1;
    for (int from_set = 0; from_set < NumFreqSets; from_set++) begin
      for (int to_set = 0; to_set < NumFreqSets; to_set++) begin
        if (from_set == to_set) continue;
        if (active_model != from_set) run_switch(from_set, 0, $sformatf("switch to %0d", from_set));
        set_debt(between(-30, 40), between(-30, 40));
        run_switch(to_set, 1, $sformatf("switch %0d to %0d, debt", from_set, to_set));
      end
    end
    traffic_percent = 0;

    // Debt at +8 with a slow PHY: paid before, and again after the clock change
    $display("tb_dmc_seq: switch at debt +8 and a refresh due after the clock change");
    debt_period = 6;
    relock_time = 40;
    set_debt(8, 8);
    run_switch((active_model + 1) % NumFreqSets, 0, "switch at debt +8");
    check(debt_max_seen <= 64 && debt_min_seen >= -64, $sformatf(
          "debt left the range: %0d to %0d", debt_min_seen, debt_max_seen));
    debt_period = 37;
    relock_time = 12;

    // Switch to the active set completes at once
    $display("tb_dmc_seq: switch to the active set");
    begin
      int dones;
      int size0;
      dones = count_switch_done;
      size0 = log_cmds[0].size();
      op_switch(active_model);
      wait_clocks(3);
      check(count_switch_done == dones + 1, "switch to the active set not done at once");
      check(log_cmds[0].size() == size0, "commands for a switch to the active set");
    end

    // Abandon: the PHY does not answer
    $display("tb_dmc_seq: abandoned switch, PHY silent");
    phy_answer = 0;
    begin
      int target;
      int fails;
      target = (active_model + 2) % NumFreqSets;
      fails  = count_phy_fail;
      run_switch(target, 0, "switch, PHY silent");
      check(count_phy_fail == fails + 1, "PHY_FAIL not raised on an abandoned switch");
      check(
          hs_fall - hs_rise >= longint'(cfg.init_response_limit) &&
                hs_fall - hs_rise <= longint'(cfg.init_response_limit) + 3,
          $sformatf(
          "dfi_init_start held %0d clocks, limit %0d", hs_fall - hs_rise, cfg.init_response_limit));
    end
    phy_answer = 1;
    run_switch((active_model + 1) % NumFreqSets, 0, "switch after an abandon");

    // PHY update at every step of a switch
    $display("tb_dmc_seq: PHY update at every step of a switch");
    maint_on = 1;
    traffic_percent = 10;
    abandons_seen = 0;
    for (int point = -6; point <= 16; point++) begin
      int target;
      int use_point;
      target = (active_model + 1 + (point & 1)) % NumFreqSets;
      upd_chan = point & 1;
      use_point = point;
      if (point == 13) use_point = 100;
      if (point == 14) use_point = 101;
      if (point >= 15) use_point = 102;
      switch_with_update(target, use_point, $sformatf(
                         "switch with a PHY update at point %0d", use_point));
    end
    traffic_percent = 0;
    check(abandons_seen >= 3, $sformatf(
          "%0d switches met an update after FSP-OP moved, expected 3 or more", abandons_seen));

    // PHY update in Normal, with traffic
    $display("tb_dmc_seq: PHY updates in Normal");
    traffic_percent = 30;
    for (int round = 0; round < 20; round++) begin
      upd_chan = round & 1;
      wait_clocks(between(1, 40));
      phy_update(upd_chan, between(1, 20));
      check(seq_state == SeqNormal || seq_state == SeqPhyUpdate, "state after a PHY update");
    end
    traffic_percent = 0;
    check(queue_cmds_held == 0, $sformatf("%0d queue commands issued while held", queue_cmds_held));

    // PHY updates that begin with the debt above +23, with an eighth every 8 clocks
    $display("tb_dmc_seq: PHY updates that need a pay-down");
    begin
      int from[NumChannels];
      int refs[NumChannels];
      int target;
      int pos;
      maint_on = 0;
      debt_period = 8;

      // The longest update at +48 and +47 with banks open
      traffic_percent = 30;
      wait_clocks(60);
      for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
      set_debt(48, 47);
      debt_peak = 0;
      phy_update(0, 32 * debt_period);
      for (int chan = 0; chan < NumChannels; chan++)
      refs[chan] = refs_until(chan, from[chan], upd_ack_at);
      $display(
          "tb_dmc_seq: update of %0d clocks at +48 and +47: %0d and %0d REF all banks, debt peak %0d",
          32 * debt_period, refs[0], refs[1], debt_peak);
      check(refs[0] >= 3 && refs[1] >= 3,
            "longest update at +48: debt not paid before the acknowledge");
      check(debt_peak <= 64, $sformatf("longest update at +48: debt %0d", debt_peak));
      traffic_percent = 0;
      set_debt(0, 0);

      // A request while the other channel's update runs waits for its end and a pay-down
      wait_clocks(20);
      for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
      set_debt(20, 18);
      debt_peak = 0;
      fork
        phy_update(0, 200);
        begin
          wait (dfi_phyupd_ack[0] === 1'b1);
          wait_clocks(60);
          phy_update(1, 20, 200);
        end
      join
      check(upd_ack_at > upd_fall_at[0], "second update acknowledged during the first at debt +27");
      check(refs_until(0, from[0], upd_ack_at) >= 1 && refs_until(0, from[0], upd_fall_at[0]) == 0,
            "second update: debt not paid between the updates");
      check(debt_peak <= 64, $sformatf("two updates: debt %0d", debt_peak));
      set_debt(0, 0);

      // A request in power-down with the debt at +30 leaves power-down first
      debt_period = 100000;
      set_debt(-10, -10);
      cfg.pd_idle = 16'd20;
      for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
      wait_state(SeqPowerDown, "PD entry before an update at +30");
      wait (log_cmds[0].size() > from[0] && log_cmds[1].size() > from[1]);
      wait_clocks(10);
      for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
      set_debt(30, 10);
      phy_update(1, 10);
      pos = find_cmd(0, from[0], CmdRefAb, -1, 0);
      check(find_cmd(0, from[0], CmdPdx, -1, 0) == from[0] && pos != Never && ack_of(0, pos
            ) <= upd_ack_at && refs_until(1, from[1], upd_ack_at) == 0,
            "update in power-down at +30: not PDX and REF all banks of channel 0 first");
      cfg.pd_idle = 16'd0;
      set_debt(0, 0);

      // A request in the FC window of a switch at +40 lets the abandon path run on
      debt_period = 37;
      target = (active_model + 1) % NumFreqSets;
      for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
      fork
        run_switch(target, 0, "switch with an update at +40 after FSP-OP moved");
        begin
          do
          @(posedge clk);
          while (!(req_ack[0] && req[0].kind == CmdMrw && int'(req[0].ma) == 13 &&
                   int'(req[0].op) == mr13(
              1 - fsp_model, 1 - fsp_model, 1
          )));
          set_debt(40, 40);
          phy_update(0, 10);
        end
      join
      for (int chan = 0; chan < NumChannels; chan++) begin
        pos = find_mr13(chan, from[chan], mr13(fsp_model, fsp_model, 1));
        check(pos != Never && ack_of(chan, pos) < upd_ack_at && refs_until(chan, pos, upd_ack_at
              ) >= 1, $sformatf(
              "update at +40 after FSP-OP moved: ch%0d not back on the old point and paid", chan));
      end
      set_debt(0, 0);

      // A controller update at +40 pays first
      for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
      set_debt(40, 10);
      cfg.ctrlupd_interval = 24'd1;
      wait (dfi_ctrlupd_req[0] === 1'b1);
      cfg.ctrlupd_interval = 24'd0;
      check(debt[0] <= 24 && refs_until(0, from[0], cycle) >= 1 && refs_until(1, from[1], cycle
            ) == 0, $sformatf("controller update at +40 raised at debt %0d", debt[0]));
      wait_state(SeqNormal, "after a controller update at +40");
      set_debt(0, 0);
      maint_on = 1;
    end

    // Refusals while operations run
    $display("tb_dmc_seq: refusals while operations run");
    begin
      int refused;
      int target;
      refused = count_refused;
      target  = (active_model + 1) % NumFreqSets;
      fork
        run_switch(target, 0, "switch with refused operations");
        begin
          wait (seq_state == SeqSwitch);
          op_switch((target + 1) % NumFreqSets);
          op_sr_enter();
          op_init(0);
          op_recover();
          op_sr_exit();
        end
      join
      check(count_refused == refused + 5, $sformatf(
            "%0d refusals during a switch, expected 5", count_refused - refused));
    end

    // Self-refresh by software
    $display("tb_dmc_seq: self-refresh by software");
    begin
      int from[NumChannels];
      exp_list_t list;
      int entered;
      int refused;
      for (int chan = 0; chan < NumChannels; chan++) from[chan] = log_cmds[chan].size();
      entered  = count_sr_entered;
      maint_on = 0;
      op_sr_enter();
      wait_state(SeqSelfRefresh, "SR entry");
      wait_clocks(60);
      check(count_sr_entered == entered + 1, "SR entry not reported");
      refused = count_refused;
      op_switch((active_model + 1) % NumFreqSets);
      op_sr_enter();
      wait_clocks(2);
      check(count_refused == refused + 2, "switch and SR entry in self-refresh not refused");
      upd_chan = 1;
      phy_update(upd_chan, 5);
      check(seq_state == SeqSelfRefresh, "PHY update left self-refresh");
      op_sr_exit();
      wait_state(SeqNormal, "SR exit");
      list.push_back(cmd(CmdPreAll));
      list.push_back(cmd(CmdSre));
      list.push_back(cmd(CmdPde));
      list.push_back(cmd(CmdPdx));
      list.push_back(cmd(CmdSrx));
      list.push_back(cmd(CmdZqStart));
      list.push_back(cmd(CmdZqLatch));
      for (int chan = 0; chan < NumChannels; chan++) begin
        int pos_pdx;
        int pos_srx;
        int pos_start;
        int pos_latch;
        check_cmds("self-refresh", chan, from[chan], list);
        pos_pdx   = find_cmd(chan, from[chan], CmdPdx, -1, 0);
        pos_srx   = find_cmd(chan, from[chan], CmdSrx, -1, 0);
        pos_start = find_cmd(chan, from[chan], CmdZqStart, -1, 0);
        pos_latch = find_cmd(chan, from[chan], CmdZqLatch, -1, 0);
        if (pos_pdx == Never || pos_srx == Never || pos_start == Never || pos_latch == Never)
          continue;
        check(ack_of(chan, pos_srx) - ack_of(chan, pos_pdx
              ) >= longint'(set_timing[active_model].xp), "SRX before XP");
        check(ack_of(chan, pos_start) - ack_of(chan, pos_srx
              ) >= longint'(set_timing[active_model].xsr), "ZQCAL START before XSR");
        check(ack_of(chan, pos_latch) - ack_of(chan, pos_start
              ) >= longint'(set_timing[active_model].zqcal), "ZQCAL LATCH before ZQCAL");
      end
      refused = count_refused;
      op_sr_exit();
      wait_clocks(2);
      check(count_refused == refused + 1, "SR exit outside self-refresh not refused");
    end

    // Power-down on idle time, woken by a request and by refresh
    $display("tb_dmc_seq: power-down");
    begin
      int from0;
      int from1;
      longint idle_from;
      debt_period = 100000;
      set_debt(-10, -10);
      cfg.pd_idle = 16'd30;
      maint_on = 0;
      @(negedge clk);
      queue_count = 1;
      wait_clocks(3);
      from0 = log_cmds[0].size();
      wait_state(SeqPowerDown, "PD entry");
      wait (log_cmds[0].size() > from0);
      idle_from = last_busy;
      wait_clocks(10);
      check(log_cmds[0].size() == from0 + 1 && log_cmds[0][from0].kind == CmdPde,
            "power-down entry is not one PDE");
      check(log_cmds[0][from0].raise - idle_from >= 30, $sformatf(
            "power-down entered %0d clocks after the last activity",
            log_cmds[0][from0].raise - idle_from
            ));
      upd_chan = 0;
      phy_update(upd_chan, 4);
      check(seq_state == SeqPowerDown, "PHY update left power-down");
      @(negedge clk);
      queue_count = 1;
      wait_state(SeqNormal, "PD exit on a request");
      check(log_cmds[0][log_cmds[0].size()-1].kind == CmdPdx, "power-down exit is not PDX");
      wait_state(SeqPowerDown, "PD entry again");
      set_debt(-2, 3);
      wait_state(SeqNormal, "PD exit on refresh due");
      set_debt(-10, -10);
      from0 = log_cmds[0].size();
      from1 = log_cmds[1].size();
      wait_state(SeqPowerDown, "PD entry before a switch");
      wait (log_cmds[0].size() > from0 && log_cmds[1].size() > from1);
      wait_clocks(2);
      run_switch((active_model + 1) % NumFreqSets, 0, "switch from power-down", 1);
      wait_state(SeqPowerDown, "PD entry before SR entry");
      op_sr_enter();
      wait_state(SeqSelfRefresh, "SR entry from power-down");
      wait_clocks(30);
      @(negedge clk);
      queue_count = 2;
      wait_state(SeqNormal, "SR exit on a request");
      cfg.pd_idle = 16'd0;
      debt_period = 37;
    end

    // Self-refresh on idle time, counted from a request that comes after the setting
    $display("tb_dmc_seq: self-refresh on idle time");
    begin
      int entered;
      longint idle_clocks;
      entered = count_sr_entered;
      debt_period = 100000;
      set_debt(-10, -10);
      cfg.pd_idle = 16'd20;
      cfg.sr_idle = 16'd2;
      wait_clocks(2);
      @(negedge clk);
      queue_count = 1;
      wait_state(SeqSelfRefresh, "SR entry on idle");
      check(count_sr_entered == entered + 1 || seq_state == SeqSelfRefresh, "SR entry on idle");
      idle_clocks = cycle - last_request;
      check(
          idle_clocks >= 2 * 256 && idle_clocks <= 3 * 256, $sformatf(
          "self-refresh entered %0d clocks after the last request, POWER_IDLE.SR is 2", idle_clocks
          ));
      $display("tb_dmc_seq: self-refresh entered %0d clocks after the last request", idle_clocks);
      cfg.sr_idle = 16'd0;
      cfg.pd_idle = 16'd0;
      op_sr_exit();
      wait_state(SeqNormal, "SR exit");
      debt_period = 37;
    end

    // Self-refresh idle time, counted from the last request
    $display("tb_dmc_seq: self-refresh idle time");
    begin
      longint quiet_from;
      cfg.sr_idle = 16'd2;
      queue_count = 1;
      while (queue_count != 0) @(posedge clk);
      quiet_from = cycle;
      wait_state(SeqSelfRefresh, "SR entry after the idle time");
      check(cycle - quiet_from >= 2 * 256, $sformatf(
            "SR entry %0d clocks after the last request", cycle - quiet_from));
      cfg.sr_idle = 16'd0;
      op_sr_exit();
      wait_state(SeqNormal, "SR exit after the idle time");
    end

    // Periodic controller updates, then one the PHY does not answer
    $display("tb_dmc_seq: controller updates");
    begin
      int count;
      count = ctrlupd_count;
      traffic_percent = 20;
      cfg.ctrlupd_interval = 24'd3;
      wait_clocks(1200);
      check(ctrlupd_count - count >= 2 * NumChannels, $sformatf(
            "%0d controller updates", ctrlupd_count - count));
      ctrlupd_answer = 0;
      wait_clocks(600);
      ctrlupd_answer = 1;
      cfg.ctrlupd_interval = 24'd0;
      traffic_percent = 0;
      wait_state(SeqNormal, "after controller updates");
      check(ctrlupd_idle_bad == 0, "dfi_ctrlupd_req while the bus was busy");
    end

    // Channel recovery
    $display("tb_dmc_seq: channel recovery");
    begin
      int count;
      int recovered;
      count = ctrlupd_count;
      recovered = count_recover;
      dfi_stopped = 2'b10;
      op_recover();
      wait (seq_state == SeqPhyUpdate);
      wait_state(SeqNormal, "recovery");
      check(count_recover == recovered + 1, "no recovery pulse");
      check(ctrlupd_count - count == NumChannels, "no controller update in recovery");
      dfi_stopped = '0;
    end

    // Reinitialization from Normal
    $display("tb_dmc_seq: reinitialization");
    boot = (active_model + 1) % NumFreqSets;
    run_init(boot, 1, "reinit", 1);

    // PHY updates at random points of initialization
    $display("tb_dmc_seq: PHY updates during initialization");
    for (int round = 0; round < 6; round++) begin
      apply_reset();
      half_period = set_half_period[0];
      fork
        run_init(round % NumFreqSets, 1, "init with a PHY update");
        begin
          wait_clocks(between(3, 300));
          phy_update(round & 1, between(1, 10));
        end
      join
      half_period = set_half_period[round%NumFreqSets];
    end

    // Random operations, updates and traffic
    $display("tb_dmc_seq: random operations for %0d clocks", SoakCycles);
    begin
      longint soak_end;
      int switches;
      switches = count_switch_done;
      soak_end = cycle + longint'(SoakCycles);
      traffic_percent = 15;
      maint_on = 1;
      cfg.pd_idle = 16'd40;
      fork
        while (cycle < soak_end) begin
          wait_clocks(between(50, 400));
          case (between(
              0, 9
          ))
            0, 1, 2, 3: op_switch(between(0, NumFreqSets - 1));
            4: op_sr_enter();
            5: op_sr_exit();
            6: op_recover();
            7: phy_answer = chance(70);
            default: ;
          endcase
        end
        while (cycle < soak_end) begin
          wait_clocks(between(100, 900));
          phy_update(between(0, 1), between(1, 16));
        end
      join
      phy_answer = 1;
      traffic_percent = 0;
      cfg.pd_idle = 16'd0;
      op_sr_exit();
      wait_state(SeqNormal, "after random operations");
      check(count_switch_done > switches + 10, $sformatf(
            "only %0d switches in the random run", count_switch_done - switches));
      check(debt_max_seen <= 64 && debt_min_seen >= -64, $sformatf(
            "debt left the range: %0d to %0d", debt_min_seen, debt_max_seen));
      check(queue_cmds_held == 0, $sformatf("%0d queue commands issued while held", queue_cmds_held
            ));
    end

    // Summary
    sets_visited = overhead_runs;
    $display("tb_dmc_seq: %0d timed switches, overhead %0d to %0d DFI clocks (target %0d)",
             sets_visited, overhead_min, overhead_max, OverheadTarget);
    $display(
        "tb_dmc_seq: %0d init done, %0d switches done, %0d PHY failures, %0d refusals, %0d SR entries",
        count_init_done, count_switch_done, count_phy_fail, count_refused, count_sr_entered);
    $display(
        "tb_dmc_seq: %0d PHY handshakes answered, %0d PHY updates (%0d paid down first, longest acknowledge %0d), %0d controller updates",
        hs_answers, upd_count, upd_paid, upd_wait_max, ctrlupd_count);
    $display(
        "tb_dmc_seq: %0d requests withdrawn for an update, %0d switches abandoned for an update seen after FSP-OP moved",
        withdrawals, abandons_seen);
    $display("tb_dmc_seq: %0d queue commands, debt %0d to %0d", queue_cmds, debt_min_seen,
             debt_max_seen);
    $display("tb_dmc_seq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmc_seq: FAIL");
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
      @(posedge clk);
      watchdog_cycles++;
      if (watchdog_cycles >= watchdog_limit) begin
        failed++;
        $error("tb_dmc_seq: no end after %0d cycles", watchdog_limit);
        $display("tb_dmc_seq: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

  final $display("tb_dmc_seq: ran %0d cycles", watchdog_cycles);

endmodule
