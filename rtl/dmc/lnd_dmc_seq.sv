// DRAM controller sequencer

module lnd_dmc_seq
  import lnd_dmc_pkg::*;
  import lnd_dmc_seq_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  dmc_cfg_t                                       cfg,
    input  timing_t                                        timing,
    input  set_mrs_t   [NumFreqSets-1:0]                   regs_set_mrs,
    input  seq_op_t                                        regs_seq_op,
    output seq_state_t                                     seq_state,
    output freq_set_t                                      seq_active_set,
    output seq_event_t                                     seq_regs_event,
    // Schedulers, DFI units, maintenance, queues and dispatcher
    output logic       [NumChannels-1:0]                   seq_sched_req_valid,
    output mnt_req_t   [NumChannels-1:0]                   seq_sched_req,
    input  logic       [NumChannels-1:0]                   sched_seq_req_ack,
    output logic       [NumChannels-1:0]                   seq_sched_hold,
    input  logic       [NumChannels-1:0]                   sched_seq_banks_closed,
    input  logic       [NumChannels-1:0]                   maint_sched_req_valid,
    input  logic       [NumChannels-1:0]                   dfi_seq_idle,
    input  logic       [NumChannels-1:0]                   dfi_stopped,
    output logic                                           seq_dfi_recover,
    input  logic       [NumChannels-1:0][             7:0] maint_seq_debt,
    input  logic       [NumChannels-1:0]                   maint_seq_ref_due,
    input  logic       [NumChannels-1:0]                   queue_seq_empty,
    input  logic                                           disp_seq_pending,
    // DFI control
    output logic       [NumChannels-1:0]                   dfi_reset_n,
    output logic       [NumChannels-1:0]                   dfi_init_start,
    output logic       [NumChannels-1:0][DfiFreqWidth-1:0] dfi_frequency,
    input  logic       [NumChannels-1:0]                   dfi_init_complete,
    input  logic       [NumChannels-1:0]                   dfi_phyupd_req,
    output logic       [NumChannels-1:0]                   dfi_phyupd_ack,
    output logic       [NumChannels-1:0]                   dfi_ctrlupd_req,
    input  logic       [NumChannels-1:0]                   dfi_ctrlupd_ack
);

  // Operations software asks for
  typedef enum logic [1:0] {
    OpInit = 2'd0,
    OpSwitch = 2'd1,
    OpSrEnter = 2'd2,
    OpRecover = 2'd3
  } op_kind_t;

  // Clocks the schedulers' pick and issue stages need to see the hold
  localparam logic [2:0] HoldSettle = 3'd4;
  localparam logic [7:0] SrTickLast = 8'd255;
  localparam logic [5:0] CtrlupdTickLast = 6'd63;

  seq_state_t state_q;
  seq_state_t state_d;
  logic hold_q;
  logic hold_d;
  logic [2:0] hold_age_q;
  logic drained_q;

  // Pending operation
  logic op_valid_q;
  op_kind_t op_kind_q;
  freq_set_t op_set_q;
  logic op_valid_d;
  logic op_take;
  op_kind_t op_take_kind;
  logic sr_exit_q;
  logic sr_exit_take;
  logic refuse;
  logic switch_at_once;
  logic op_open;

  // PHY update
  logic pause_q;
  logic pause_start;
  logic pause_end;
  logic pause_leave;
  logic [NumChannels-1:0] ack_q;
  logic any_req;
  logic upd_open;

  // Debt pay-down before an acknowledge
  logic debt_counts;
  logic debt_over;
  logic pay_blocked;
  logic pay_first;
  logic pay_update;
  logic ack_ok;

  // Idle time and intervals
  logic traffic_pending_q;
  logic ref_due_q;
  logic bus_idle_q;
  logic maint_idle_q;
  logic pd_idle_cond;
  logic [15:0] pd_count_q;
  logic pd_zero_q;
  logic pd_hit;
  logic sr_run;
  logic [15:0] sr_count_q;
  logic [7:0] sr_tick_q;
  logic sr_zero_q;
  logic sr_hit;
  logic ctrlupd_run;
  logic [23:0] ctrlupd_count_q;
  logic [23:0] ctrlupd_less_q;
  logic [5:0] ctrlupd_tick_q;
  logic ctrlupd_due_q;

  // Program launch
  logic launch_ok;
  logic launch_valid;
  seq_prog_t launch_prog;
  freq_set_t launch_set;
  seq_state_t launch_state;

  // Step engine
  logic step_busy;
  logic step_safe;
  logic step_window;
  logic step_pay_busy;
  logic step_finish_valid;
  seq_end_t step_finish_code;
  freq_set_t step_active_set;
  logic step_reset_n;
  logic step_init_start;
  logic [DfiFreqWidth-1:0] step_frequency;
  logic [NumChannels-1:0] step_ctrlupd_req;

  seq_event_t event_q;
  seq_event_t event_d;

  assign any_req  = |dfi_phyupd_req;
  assign upd_open = any_req || ack_q != '0;

  // Register the wake and idle inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      traffic_pending_q <= 1'b0;
      ref_due_q <= 1'b0;
      bus_idle_q <= 1'b0;
      maint_idle_q <= 1'b0;
    end else begin
      traffic_pending_q <= disp_seq_pending || !(&queue_seq_empty);
      ref_due_q <= |maint_seq_ref_due;
      bus_idle_q <= &dfi_seq_idle;
      maint_idle_q <= !(|maint_sched_req_valid);
    end
  end

  // Take or refuse software operations
  assign op_open = (state_q == SeqNormal || state_q == SeqPowerDown) && !op_valid_q;

  always_comb begin
    op_take = 1'b0;
    op_take_kind = OpInit;
    sr_exit_take = 1'b0;
    refuse = 1'b0;
    switch_at_once = 1'b0;
    if (regs_seq_op.init_start) begin
      if (op_open || (state_q == SeqReset && !op_valid_q && !step_busy)) begin
        op_take = 1'b1;
        op_take_kind = OpInit;
      end else begin
        refuse = 1'b1;
      end
    end
    if (regs_seq_op.switch_start) begin
      if (state_q != SeqNormal && state_q != SeqPowerDown) begin
        refuse = 1'b1;
      end else if (regs_seq_op.switch_target == step_active_set) begin
        switch_at_once = 1'b1;
      end else if (op_open && !op_take) begin
        op_take = 1'b1;
        op_take_kind = OpSwitch;
      end else begin
        refuse = 1'b1;
      end
    end
    if (regs_seq_op.recover) begin
      if (op_open && !op_take) begin
        op_take = 1'b1;
        op_take_kind = OpRecover;
      end else begin
        refuse = 1'b1;
      end
    end
    if (regs_seq_op.sr_enter) begin
      if (op_open && !op_take) begin
        op_take = 1'b1;
        op_take_kind = OpSrEnter;
      end else begin
        refuse = 1'b1;
      end
    end
    if (regs_seq_op.sr_exit) begin
      if (state_q == SeqSelfRefresh) begin
        sr_exit_take = 1'b1;
      end else begin
        refuse = 1'b1;
      end
    end
  end

  // Choose the next program
  assign launch_ok = !step_busy && !step_finish_valid && !pause_q && ack_q == '0 &&
      (!any_req || pay_first);

  always_comb begin
    launch_valid = 1'b0;
    launch_prog  = ProgCtrlupd;
    launch_set   = op_set_q;
    case (state_q)
      SeqReset: begin
        if (op_valid_q && op_kind_q == OpInit) begin
          launch_valid = 1'b1;
          launch_prog  = ProgInit;
        end
      end
      SeqNormal: begin
        if (op_valid_q) begin
          launch_valid = 1'b1;
          case (op_kind_q)
            OpInit: launch_prog = ProgReinit;
            OpSwitch: launch_prog = ProgSwitch;
            OpSrEnter: launch_prog = ProgSrEntry;
            OpRecover: launch_prog = ProgRecover;
            default: launch_prog = ProgRecover;
          endcase
        end else if (ctrlupd_due_q) begin
          launch_valid = 1'b1;
          launch_prog  = ProgCtrlupd;
        end else if (sr_hit) begin
          launch_valid = 1'b1;
          launch_prog  = ProgSrEntry;
        end else if (pd_hit) begin
          launch_valid = 1'b1;
          launch_prog  = ProgPdEntry;
        end
      end
      SeqPowerDown: begin
        if (op_valid_q || sr_hit || traffic_pending_q || ref_due_q) begin
          launch_valid = 1'b1;
          launch_prog  = ProgPdExit;
        end
      end
      SeqSelfRefresh: begin
        if (sr_exit_q || traffic_pending_q) begin
          launch_valid = 1'b1;
          launch_prog  = ProgSrExit;
        end
      end
      SeqInit, SeqSwitch, SeqPhyUpdate: launch_valid = 1'b0;
      default: launch_valid = 1'b0;
    endcase
    launch_valid = launch_valid && launch_ok;
  end

  always_comb begin
    case (launch_prog)
      ProgInit, ProgReinit: launch_state = SeqInit;
      ProgPdEntry, ProgPdExit: launch_state = SeqPowerDown;
      ProgSrEntry, ProgSrExit: launch_state = SeqSelfRefresh;
      ProgSwitch: launch_state = SeqSwitch;
      ProgCtrlupd, ProgRecover: launch_state = SeqPhyUpdate;
      default: launch_state = SeqPhyUpdate;
    endcase
  end

  // Pending operation and self-refresh exit
  assign op_valid_d = op_take ||
      (op_valid_q && !(launch_valid && launch_prog != ProgPdExit && launch_prog != ProgCtrlupd));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_kind_q  <= OpInit;
      op_set_q   <= '0;
      sr_exit_q  <= 1'b0;
    end else begin
      op_valid_q <= op_valid_d;
      if (op_take) begin
        op_kind_q <= op_take_kind;
        op_set_q  <= regs_seq_op.switch_target;
      end
      if (sr_exit_take) begin
        sr_exit_q <= 1'b1;
      end else if (launch_valid && launch_prog == ProgSrExit) begin
        sr_exit_q <= 1'b0;
      end
    end
  end

  // Debt above the update limit in a state that counts it
  assign debt_counts = state_q == SeqNormal || state_q == SeqPowerDown || state_q == SeqSwitch ||
      state_q == SeqPhyUpdate;

  always_comb begin
    debt_over = 1'b0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      debt_over = debt_over || (signed'(maint_seq_debt[chan]) > DebtUpdateLimit);
    end
  end

  // PHY update: pause the steps at a safe point, acknowledge once the bus is drained and paid
  assign pause_start = !pause_q && any_req && step_safe && !step_finish_valid;
  assign pause_end   = pause_q && !any_req && ack_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= 1'b0;
      ack_q   <= '0;
    end else begin
      if (pause_start) begin
        pause_q <= 1'b1;
      end else if (pause_leave) begin
        pause_q <= 1'b0;
      end
      ack_q <= dfi_phyupd_req & (ack_q | {NumChannels{pause_q && drained_q && ack_ok}});
    end
  end

  // No refresh can go in power-down or in the FC window of a switch. An update that needs a
  // pay-down there lets the program run on, and power-down is left, before it pauses.
  assign pay_blocked = state_q == SeqPowerDown || step_window;
  assign pay_first = any_req && ack_q == '0 && debt_counts && debt_over && pay_blocked;
  assign pay_update = pause_q && any_req && ack_q == '0 && drained_q && debt_counts && !pay_blocked;
  assign ack_ok = !debt_counts || (!debt_over && !step_pay_busy);

  // Leave the pause once the pay-down is idle, or early to let a program run on for it
  assign pause_leave = (pause_end && !step_pay_busy) || (pause_q && pay_first);

  // State
  always_comb begin
    state_d = state_q;
    if (step_finish_valid) begin
      case (step_finish_code)
        EndPowerDown: state_d = SeqPowerDown;
        EndSelfRefresh: state_d = SeqSelfRefresh;
        EndInitFail: state_d = SeqReset;
        EndNormal, EndInit, EndSwitch, EndAbandon: state_d = SeqNormal;
        default: state_d = SeqNormal;
      endcase
    end else if (launch_valid) begin
      state_d = launch_state;
    end else if (pause_start && !step_busy && state_q == SeqNormal) begin
      state_d = SeqPhyUpdate;
    end else if (pause_leave && !step_busy && state_q == SeqPhyUpdate) begin
      state_d = SeqNormal;
    end
  end

  // Hold from the clock after an update request is seen, also when a program ends in that clock
  assign hold_d = (state_d != SeqNormal) || op_valid_d || upd_open || pause_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SeqReset;
      hold_q <= 1'b1;
      hold_age_q <= '0;
      drained_q <= 1'b0;
    end else begin
      state_q <= state_d;
      hold_q  <= hold_d;
      if (!hold_q) begin
        hold_age_q <= '0;
      end else if (hold_age_q != HoldSettle) begin
        hold_age_q <= hold_age_q + 1'b1;
      end
      // Maintenance requests wait while the schedulers are held, so an open one is not waited for
      drained_q <= hold_q && hold_age_q == HoldSettle && (&dfi_seq_idle);
    end
  end

  // Power-down after PD idle clocks
  assign pd_idle_cond = !traffic_pending_q && bus_idle_q && maint_idle_q && !ref_due_q;
  assign pd_hit = pd_zero_q && pd_idle_cond;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_count_q <= '0;
      pd_zero_q  <= 1'b0;
    end else begin
      if (state_q != SeqNormal || op_valid_q || !pd_idle_cond) begin
        pd_count_q <= cfg.pd_idle;
      end else if (pd_count_q != '0) begin
        pd_count_q <= pd_count_q - 1'b1;
      end
      pd_zero_q <= (cfg.pd_idle != '0) && (pd_count_q == '0);
    end
  end

  // Self-refresh after SR x 256 clocks without requests
  assign sr_run = (state_q == SeqNormal || state_q == SeqPowerDown) && !traffic_pending_q;
  assign sr_hit = sr_zero_q && sr_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_count_q <= '0;
      sr_tick_q  <= SrTickLast;
      sr_zero_q  <= 1'b0;
    end else begin
      if (!sr_run) begin
        sr_count_q <= cfg.sr_idle;
        sr_tick_q  <= SrTickLast;
      end else if (sr_count_q != '0) begin
        if (sr_tick_q == '0) begin
          sr_count_q <= sr_count_q - 1'b1;
          sr_tick_q  <= SrTickLast;
        end else begin
          sr_tick_q <= sr_tick_q - 1'b1;
        end
      end
      sr_zero_q <= (cfg.sr_idle != '0) && (sr_count_q == '0) && sr_run;
    end
  end

  // Controller update every CTRLUPD_INTERVAL x 64 clocks once initialized. The count steps
  // once in 64 clocks, so its decrement is taken from a register loaded a clock ahead.
  assign ctrlupd_run = (cfg.ctrlupd_interval != '0) && state_q != SeqReset && state_q != SeqInit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrlupd_count_q <= '0;
      ctrlupd_less_q  <= '0;
      ctrlupd_tick_q  <= CtrlupdTickLast;
      ctrlupd_due_q   <= 1'b0;
    end else begin
      ctrlupd_less_q <= ctrlupd_count_q - 1'b1;
      if (!ctrlupd_run) begin
        ctrlupd_count_q <= '0;
      end else if (ctrlupd_count_q == '0) begin
        ctrlupd_count_q <= cfg.ctrlupd_interval;
        ctrlupd_tick_q  <= CtrlupdTickLast;
      end else if (ctrlupd_tick_q == '0) begin
        ctrlupd_count_q <= ctrlupd_less_q;
        ctrlupd_tick_q  <= CtrlupdTickLast;
      end else begin
        ctrlupd_tick_q <= ctrlupd_tick_q - 1'b1;
      end
      if (cfg.ctrlupd_interval == '0) begin
        ctrlupd_due_q <= 1'b0;
      end else if (ctrlupd_run && ctrlupd_count_q == 24'd1 && ctrlupd_tick_q == '0) begin
        ctrlupd_due_q <= 1'b1;
      end else if (launch_valid && (launch_prog == ProgCtrlupd || launch_prog == ProgRecover)) begin
        ctrlupd_due_q <= 1'b0;
      end
    end
  end

  // Events
  always_comb begin
    event_d = '0;
    event_d.init_done = step_finish_valid && step_finish_code == EndInit;
    event_d.switch_done = (step_finish_valid && step_finish_code == EndSwitch) || switch_at_once;
    event_d.phy_fail = step_finish_valid &&
        (step_finish_code == EndInitFail || step_finish_code == EndAbandon);
    event_d.refused = refuse;
    event_d.sr_entered = step_finish_valid && step_finish_code == EndSelfRefresh;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  // Step engine
  lnd_dmc_seq_step u_step (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .timing                (timing),
      .regs_set_mrs          (regs_set_mrs),
      .launch_valid          (launch_valid),
      .launch_prog           (launch_prog),
      .launch_set            (launch_set),
      .pause                 (pause_q),
      .upd_open              (upd_open),
      .run_on                (pay_first),
      .pay_update            (pay_update),
      .drained               (drained_q),
      .step_busy             (step_busy),
      .step_safe             (step_safe),
      .step_window           (step_window),
      .step_pay_busy         (step_pay_busy),
      .step_finish_valid     (step_finish_valid),
      .step_finish_code      (step_finish_code),
      .step_active_set       (step_active_set),
      .seq_sched_req_valid   (seq_sched_req_valid),
      .seq_sched_req         (seq_sched_req),
      .sched_seq_req_ack     (sched_seq_req_ack),
      .sched_seq_banks_closed(sched_seq_banks_closed),
      .maint_seq_debt        (maint_seq_debt),
      .dfi_stopped           (dfi_stopped),
      .seq_dfi_recover       (seq_dfi_recover),
      .step_reset_n          (step_reset_n),
      .step_init_start       (step_init_start),
      .step_frequency        (step_frequency),
      .dfi_init_complete     (dfi_init_complete),
      .dfi_phyupd_req        (dfi_phyupd_req),
      .step_ctrlupd_req      (step_ctrlupd_req),
      .dfi_ctrlupd_ack       (dfi_ctrlupd_ack)
  );

  // Outputs, the same to both channels
  assign seq_state = state_q;
  assign seq_active_set = step_active_set;
  assign seq_regs_event = event_q;
  assign seq_sched_hold = {NumChannels{hold_q}};
  assign dfi_reset_n = {NumChannels{step_reset_n}};
  // Drop the start in the clock an update request arrives too, because a start raised in that
  // clock would meet the request at the PHY
  assign dfi_init_start = {NumChannels{step_init_start && !any_req}};
  assign dfi_phyupd_ack = ack_q;
  assign dfi_ctrlupd_req = step_ctrlupd_req;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_freq
    assign dfi_frequency[chan] = step_frequency;
  end

endmodule
