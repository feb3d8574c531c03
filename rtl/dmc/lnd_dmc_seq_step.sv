// Sequencer step engine

module lnd_dmc_seq_step
  import lnd_dmc_pkg::*;
  import lnd_dmc_seq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  dmc_cfg_t                          cfg,
    input  timing_t                           timing,
    input  set_mrs_t  [ NumFreqSets-1:0]      regs_set_mrs,
    // Program launch and control from the state unit
    input  logic                              launch_valid,
    input  seq_prog_t                         launch_prog,
    input  freq_set_t                         launch_set,
    input  logic                              pause,
    input  logic                              upd_open,
    input  logic                              run_on,
    input  logic                              pay_update,
    input  logic                              drained,
    output logic                              step_busy,
    output logic                              step_safe,
    output logic                              step_window,
    output logic                              step_pay_busy,
    output logic                              step_finish_valid,
    output seq_end_t                          step_finish_code,
    output freq_set_t                         step_active_set,
    // Scheduler requests
    output logic      [ NumChannels-1:0]      seq_sched_req_valid,
    output mnt_req_t  [ NumChannels-1:0]      seq_sched_req,
    input  logic      [ NumChannels-1:0]      sched_seq_req_ack,
    input  logic      [ NumChannels-1:0]      sched_seq_banks_closed,
    input  logic      [ NumChannels-1:0][7:0] maint_seq_debt,
    input  logic      [ NumChannels-1:0]      dfi_stopped,
    output logic                              seq_dfi_recover,
    // DFI initialization and controller update
    output logic                              step_reset_n,
    output logic                              step_init_start,
    output logic      [DfiFreqWidth-1:0]      step_frequency,
    input  logic      [ NumChannels-1:0]      dfi_init_complete,
    input  logic      [ NumChannels-1:0]      dfi_phyupd_req,
    output logic      [ NumChannels-1:0]      step_ctrlupd_req,
    input  logic      [ NumChannels-1:0]      dfi_ctrlupd_ack
);

  // Clocks the set registers need to follow a set change
  localparam logic [15:0] SetSettle = 16'd2;
  localparam logic [5:0] TickLast = 6'd63;

  localparam logic [1:0] PhaseStart = 2'd0;
  localparam logic [1:0] PhaseWait = 2'd1;
  localparam logic [1:0] PhaseLast = 2'd2;

  localparam mr_addr_t Mr13Addr = 6'd13;
  localparam int OpFspOp = 7;
  localparam int OpFspWr = 6;
  localparam int OpVrcg = 3;

  // Step table
  function automatic step_t step_at(pc_t pc);
    step_t step;
    step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndNormal)};
    case (pc)
      // Reinitialization from Normal
      7'd0: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd1: step = '{kind: StepCmd, cmd: CmdPreAll, arg: 4'(MrNone)};
      7'd2: step = '{kind: StepCmd, cmd: CmdPde, arg: 4'(MrNone)};
      7'd3: step = '{kind: StepResetLow, cmd: CmdNop, arg: '0};
      // Initialization
      7'd4: step = '{kind: StepHandshake, cmd: CmdNop, arg: '0};
      7'd5: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitReset)};
      7'd6: step = '{kind: StepResetHigh, cmd: CmdNop, arg: '0};
      7'd7: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitCke)};
      7'd8: step = '{kind: StepCmd, cmd: CmdPdx, arg: 4'(MrNone)};
      7'd9: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitXsr)};
      7'd10: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(Mr13Hold)};
      7'd11: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet1)};
      7'd12: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet2)};
      7'd13: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet3)};
      7'd14: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet11)};
      7'd15: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet12)};
      7'd16: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet14)};
      7'd17: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet22)};
      7'd18: step = '{kind: StepCmd, cmd: CmdZqStart, arg: 4'(MrNone)};
      7'd19: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitZqcal)};
      7'd20: step = '{kind: StepCmd, cmd: CmdZqLatch, arg: 4'(MrNone)};
      7'd21: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitZqlat)};
      7'd22: step = '{kind: StepRecover, cmd: CmdNop, arg: RecoverIfStopped};
      7'd23: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndInit)};
      // Power-down entry and exit
      7'd24: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd25: step = '{kind: StepCmd, cmd: CmdPde, arg: 4'(MrNone)};
      7'd26: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndPowerDown)};
      7'd27: step = '{kind: StepCmd, cmd: CmdPdx, arg: 4'(MrNone)};
      7'd28: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndNormal)};
      // Self-refresh entry
      7'd29: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd30: step = '{kind: StepCmd, cmd: CmdPreAll, arg: 4'(MrNone)};
      7'd31: step = '{kind: StepCmd, cmd: CmdSre, arg: 4'(MrNone)};
      7'd32: step = '{kind: StepCmd, cmd: CmdPde, arg: 4'(MrNone)};
      7'd33: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndSelfRefresh)};
      // Self-refresh exit
      7'd34: step = '{kind: StepCmd, cmd: CmdPdx, arg: 4'(MrNone)};
      7'd35: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitXp)};
      7'd36: step = '{kind: StepCmd, cmd: CmdSrx, arg: 4'(MrNone)};
      7'd37: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitXsr)};
      7'd38: step = '{kind: StepCmd, cmd: CmdZqStart, arg: 4'(MrNone)};
      7'd39: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitZqcal)};
      7'd40: step = '{kind: StepCmd, cmd: CmdZqLatch, arg: 4'(MrNone)};
      7'd41: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitZqlat)};
      7'd42: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndNormal)};
      // Frequency switch
      7'd43: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd44: step = '{kind: StepCmd, cmd: CmdPreAll, arg: 4'(MrNone)};
      7'd45: step = '{kind: StepRefPay, cmd: CmdRefAb, arg: PayToZero};
      7'd46: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(Mr13WrNext)};
      7'd47: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet1)};
      7'd48: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet2)};
      7'd49: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet3)};
      7'd50: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet11)};
      7'd51: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet12)};
      7'd52: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet14)};
      7'd53: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(MrSet22)};
      7'd54: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(Mr13OpNext)};
      7'd55: step = '{kind: StepHandshake, cmd: CmdNop, arg: '0};
      7'd56: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitSettle)};
      7'd57: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitFc)};
      7'd58: step = '{kind: StepRefPay, cmd: CmdRefAb, arg: PayToZero};
      7'd59: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(Mr13Hold)};
      7'd60: step = '{kind: StepCmd, cmd: CmdZqStart, arg: 4'(MrNone)};
      7'd61: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitZqcal)};
      7'd62: step = '{kind: StepCmd, cmd: CmdZqLatch, arg: 4'(MrNone)};
      7'd63: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitZqlat)};
      7'd64: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndSwitch)};
      // Abandoned switch, back to the old set point
      7'd66: step = '{kind: StepFcWait, cmd: CmdNop, arg: '0};
      7'd67: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(Mr13HoldVrcg)};
      7'd68: step = '{kind: StepWait, cmd: CmdNop, arg: 4'(WaitFc)};
      7'd69: step = '{kind: StepCmd, cmd: CmdMrw, arg: 4'(Mr13Hold)};
      7'd70: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndAbandon)};
      // Controller update and channel recovery
      7'd71: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd72: step = '{kind: StepRefPay, cmd: CmdRefAb, arg: PayToUpdate};
      7'd73: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd74: step = '{kind: StepCtrlupd, cmd: CmdNop, arg: '0};
      7'd75: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndNormal)};
      7'd76: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd77: step = '{kind: StepRefPay, cmd: CmdRefAb, arg: PayToUpdate};
      7'd78: step = '{kind: StepDrain, cmd: CmdNop, arg: '0};
      7'd79: step = '{kind: StepCtrlupd, cmd: CmdNop, arg: '0};
      7'd80: step = '{kind: StepRecover, cmd: CmdNop, arg: RecoverAlways};
      7'd81: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndNormal)};
      default: step = '{kind: StepEnd, cmd: CmdNop, arg: 4'(EndNormal)};
    endcase
    return step;
  endfunction

  function automatic pc_t prog_start(seq_prog_t prog);
    pc_t pc;
    case (prog)
      ProgInit: pc = PcInit;
      ProgReinit: pc = PcReinit;
      ProgPdEntry: pc = PcPdEntry;
      ProgPdExit: pc = PcPdExit;
      ProgSrEntry: pc = PcSrEntry;
      ProgSrExit: pc = PcSrExit;
      ProgSwitch: pc = PcSwitch;
      ProgCtrlupd: pc = PcCtrlupd;
      ProgRecover: pc = PcRecover;
      default: pc = PcCtrlupd;
    endcase
    return pc;
  endfunction

  // Engine state
  logic busy_q;
  pc_t pc_q;
  step_t step_q;
  logic [1:0] phase_q;
  freq_set_t set_q;
  logic prog_switch_q;
  logic finish_valid_q;
  seq_end_t finish_code_q;

  // Timers
  logic [15:0] timer_q;
  logic [5:0] tick_q;
  logic timer_scaled_q;
  logic [15:0] fc_timer_q;

  // Device and PHY state
  logic fsp_q;
  freq_set_t active_set_q;
  logic reset_n_q;
  logic init_start_q;
  logic [DfiFreqWidth-1:0] frequency_q;
  logic [NumChannels-1:0] dropped_q;
  logic [NumChannels-1:0] ctrl_req_q;
  logic [NumChannels-1:0] ctrl_seen_q;
  logic recover_q;
  logic fsp_ahead_q;
  logic ahead_upd_q;
  logic window_q;

  // Requests, and the channels that still owe the command
  logic [NumChannels-1:0] req_valid_q;
  logic [NumChannels-1:0] req_left_q;
  mnt_req_t req_q;
  logic [NumChannels-1:0] req_valid;
  logic [NumChannels-1:0] step_ack;

  // Debt pay-down
  logic pay_step;
  logic pay_go;
  logic signed [7:0] pay_limit;
  logic [NumChannels-1:0] pay_req_valid;
  mnt_req_t pay_req;
  logic [NumChannels-1:0] pay_left;
  logic pay_idle;
  logic pay_done;

  // Step decisions
  logic may_act;
  logic step_next;
  logic step_jump;
  pc_t jump_pc;
  logic phase_en;
  logic [1:0] phase_d;
  logic finish;
  seq_end_t finish_code;
  logic req_raise;
  mnt_req_t req_d;
  logic timer_load;
  logic [15:0] timer_value;
  logic timer_scaled;
  logic fc_load;
  logic fc_passed;
  logic hs_raise;
  logic hs_fail;
  logic hs_commit;
  logic ctrl_raise;
  logic all_acked;
  logic all_dropped;
  logic all_risen;
  logic any_req;
  logic fsp_moved;
  pc_t next_pc;
  mr_sel_t mr_sel;
  wait_sel_t wait_sel;
  set_mrs_t mrs;
  logic unused_cfg;
  logic unused_timing;

  assign any_req = |dfi_phyupd_req;
  assign may_act = !pause && (!upd_open || run_on);
  assign all_acked = &(~req_left_q | step_ack);
  assign all_dropped = &(dropped_q | ~dfi_init_complete);
  assign all_risen = &dfi_init_complete;
  assign mr_sel = mr_sel_t'(step_q.arg);
  assign wait_sel = wait_sel_t'(step_q.arg);
  assign mrs = regs_set_mrs[set_q];
  assign next_pc = pc_q + 1'b1;
  assign fsp_moved = busy_q && step_q.kind == StepCmd && step_q.cmd == CmdMrw &&
      mr_sel == Mr13OpNext && (req_left_q & step_ack) != '0;

  // Operand of the step's command
  always_comb begin
    req_d = '0;
    req_d.kind = step_q.cmd;
    if (step_q.cmd == CmdMrw) begin
      req_d.ma = Mr13Addr;
      case (mr_sel)
        Mr13Hold: begin
          req_d.op[OpFspOp] = fsp_q;
          req_d.op[OpFspWr] = fsp_q;
        end
        Mr13WrNext: begin
          req_d.op[OpFspOp] = fsp_q;
          req_d.op[OpFspWr] = !fsp_q;
          req_d.op[OpVrcg]  = 1'b1;
        end
        Mr13OpNext: begin
          req_d.op[OpFspOp] = !fsp_q;
          req_d.op[OpFspWr] = !fsp_q;
          req_d.op[OpVrcg]  = 1'b1;
        end
        Mr13HoldVrcg: begin
          req_d.op[OpFspOp] = fsp_q;
          req_d.op[OpFspWr] = fsp_q;
          req_d.op[OpVrcg]  = 1'b1;
        end
        MrSet1: begin
          req_d.ma = 6'd1;
          req_d.op = mrs.mr1;
        end
        MrSet2: begin
          req_d.ma = 6'd2;
          req_d.op = mrs.mr2;
        end
        MrSet3: begin
          req_d.ma = 6'd3;
          req_d.op = mrs.mr3;
        end
        MrSet11: begin
          req_d.ma = 6'd11;
          req_d.op = mrs.mr11;
        end
        MrSet12: begin
          req_d.ma = 6'd12;
          req_d.op = mrs.mr12;
        end
        MrSet14: begin
          req_d.ma = 6'd14;
          req_d.op = mrs.mr14;
        end
        MrSet22: begin
          req_d.ma = 6'd22;
          req_d.op = mrs.mr22;
        end
        MrNone:  req_d.ma = Mr13Addr;
        default: req_d.ma = Mr13Addr;
      endcase
    end
  end

  // Length of the step's wait
  always_comb begin
    timer_scaled = 1'b0;
    case (wait_sel)
      WaitXp: timer_value = {8'd0, timing.xp};
      WaitXsr: timer_value = {8'd0, timing.xsr};
      WaitZqcal: timer_value = timing.zqcal;
      WaitZqlat: timer_value = {8'd0, timing.zqlat};
      WaitFc: timer_value = timing.fc;
      WaitReset: begin
        timer_value  = cfg.init_wait_reset;
        timer_scaled = 1'b1;
      end
      WaitCke: begin
        timer_value  = cfg.init_wait_cke;
        timer_scaled = 1'b1;
      end
      WaitSettle: timer_value = SetSettle;
      default: timer_value = SetSettle;
    endcase
    if (step_q.kind != StepWait) begin
      timer_value  = cfg.init_response_limit;
      timer_scaled = 1'b0;
    end
  end

  // Step decisions
  always_comb begin
    step_next = 1'b0;
    step_jump = 1'b0;
    jump_pc = PcAbandon;
    phase_en = 1'b0;
    phase_d = phase_q;
    finish = 1'b0;
    finish_code = seq_end_t'(step_q.arg);
    req_raise = 1'b0;
    timer_load = 1'b0;
    hs_raise = 1'b0;
    hs_fail = 1'b0;
    hs_commit = 1'b0;
    ctrl_raise = 1'b0;
    if (busy_q && !pause) begin
      case (step_q.kind)
        StepDrain: step_next = drained;

        StepCmd: begin
          if (phase_q == PhaseStart) begin
            if (may_act) begin
              req_raise = 1'b1;
              phase_en  = 1'b1;
              phase_d   = PhaseWait;
            end
          end else if (phase_q == PhaseWait) begin
            if (all_acked) begin
              if (step_q.cmd == CmdPreAll) begin
                phase_en = 1'b1;
                phase_d  = PhaseLast;
              end else begin
                step_next = 1'b1;
              end
            end
          end else begin
            step_next = &sched_seq_banks_closed;
          end
        end

        StepRefPay: step_next = may_act && pay_done;

        StepWait: begin
          if (phase_q == PhaseStart) begin
            timer_load = 1'b1;
            phase_en   = 1'b1;
            phase_d    = PhaseWait;
          end else begin
            step_next = (timer_q == '0);
          end
        end

        StepFcWait: step_next = (fc_timer_q == '0);

        StepHandshake: begin
          if (phase_q == PhaseStart) begin
            // An update seen after FSP-OP moved abandons the switch, because the clock change
            // could then end outside tFC of the MR13 write
            if (prog_switch_q && ahead_upd_q) begin
              step_jump = 1'b1;
            end else if (may_act && !any_req) begin
              hs_raise = 1'b1;
              timer_load = 1'b1;
              phase_en = 1'b1;
              phase_d = PhaseWait;
            end
          end else if (phase_q == PhaseWait) begin
            if (all_dropped) begin
              phase_en = 1'b1;
              phase_d  = PhaseLast;
            end else if (any_req || timer_q == '0) begin
              // An update request before the PHY answers abandons a switch. An
              // initialization starts its handshake again once the update is over.
              hs_fail = 1'b1;
              if (prog_switch_q) begin
                step_jump = 1'b1;
              end else if (any_req) begin
                phase_en = 1'b1;
                phase_d  = PhaseStart;
              end else begin
                finish = 1'b1;
                finish_code = EndInitFail;
              end
            end
          end else if (all_risen) begin
            hs_commit = 1'b1;
            step_next = 1'b1;
          end
        end

        StepResetLow, StepResetHigh, StepRecover: step_next = 1'b1;

        StepCtrlupd: begin
          if (phase_q == PhaseStart) begin
            if (may_act) begin
              ctrl_raise = 1'b1;
              timer_load = 1'b1;
              phase_en = 1'b1;
              phase_d = PhaseWait;
            end
          end else begin
            step_next = (ctrl_req_q == '0);
          end
        end

        StepEnd: finish = may_act;
        default: finish = may_act;
      endcase
    end
  end

  // Program counter and step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      pc_q <= '0;
      step_q <= '{kind: StepEnd, cmd: CmdNop, arg: '0};
      phase_q <= PhaseStart;
      set_q <= '0;
      prog_switch_q <= 1'b0;
    end else begin
      if (launch_valid) begin
        busy_q <= 1'b1;
        pc_q <= prog_start(launch_prog);
        step_q <= step_at(prog_start(launch_prog));
        phase_q <= PhaseStart;
        set_q <= launch_set;
        prog_switch_q <= (launch_prog == ProgSwitch);
      end else if (finish) begin
        busy_q  <= 1'b0;
        phase_q <= PhaseStart;
      end else if (step_jump) begin
        pc_q <= jump_pc;
        step_q <= step_at(jump_pc);
        phase_q <= PhaseStart;
      end else if (step_next) begin
        pc_q <= next_pc;
        step_q <= step_at(next_pc);
        phase_q <= PhaseStart;
      end else if (phase_en) begin
        phase_q <= phase_d;
      end
    end
  end

  // Program end report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_valid_q <= 1'b0;
      finish_code_q  <= EndNormal;
    end else begin
      finish_valid_q <= finish;
      if (finish) begin
        finish_code_q <= finish_code;
      end
    end
  end

  // Wait timer, in DFI clocks or in units of 64
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
      tick_q <= '0;
      timer_scaled_q <= 1'b0;
    end else if (timer_load) begin
      timer_q <= timer_value;
      tick_q <= timer_scaled ? TickLast : '0;
      timer_scaled_q <= timer_scaled;
    end else if (timer_q != '0) begin
      if (!timer_scaled_q || tick_q == '0) begin
        timer_q <= timer_q - 1'b1;
        tick_q  <= timer_scaled_q ? TickLast : '0;
      end else begin
        tick_q <= tick_q - 1'b1;
      end
    end
  end

  // FC time from the last channel's MR13 that moves FSP-OP
  assign fc_load = fsp_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_timer_q <= '0;
    end else if (fc_load) begin
      fc_timer_q <= timing.fc;
    end else if (fc_timer_q != '0) begin
      fc_timer_q <= fc_timer_q - 1'b1;
    end
  end

  // Pay the debt down for a pay-down step, or for a PHY update before its acknowledge
  assign pay_step = busy_q && may_act && step_q.kind == StepRefPay;
  assign pay_go = pay_step || pay_update;
  assign pay_limit = (pay_step && step_q.arg == PayToZero) ? 8'sd0 : DebtUpdateLimit;

  lnd_dmc_seq_pay u_pay (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pay_go                (pay_go),
      .pay_limit             (pay_limit),
      .maint_seq_debt        (maint_seq_debt),
      .sched_seq_banks_closed(sched_seq_banks_closed),
      .pay_ack               (sched_seq_req_ack & pay_left),
      .pay_req_valid         (pay_req_valid),
      .pay_req               (pay_req),
      .pay_left              (pay_left),
      .pay_idle              (pay_idle),
      .pay_done              (pay_done)
  );

  // Acknowledges of the pay-down's requests are its own
  assign step_ack = sched_seq_req_ack & ~pay_left;

  // From the MR13 write that moves FSP-OP until the FC wait after it, no other command can go
  assign fc_passed = busy_q && !pause && step_q.kind == StepWait && wait_sel == WaitFc &&
      phase_q != PhaseStart && timer_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= 1'b0;
    end else if (launch_valid || fc_passed) begin
      window_q <= 1'b0;
    end else if (fsp_moved) begin
      window_q <= 1'b1;
    end
  end

  // Requests to both schedulers, held until each acknowledges. An update request withdraws
  // them from the next clock, and they return with the same payload when the update ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= '0;
      req_left_q <= '0;
      req_q <= '0;
    end else begin
      if (req_raise) begin
        req_valid_q <= '1;
        req_left_q <= '1;
        req_q <= req_d;
      end else begin
        req_valid_q <= req_left_q & ~step_ack & {NumChannels{may_act}};
        req_left_q  <= req_left_q & ~step_ack;
      end
    end
  end

  // A scheduler that picked the request in the clock it was withdrawn acknowledges it a clock
  // later, so the request shows valid with that acknowledge
  assign req_valid = req_valid_q | (req_left_q & step_ack);

  // FSP-OP moved on a channel and the clock change not yet started, and an update seen then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsp_ahead_q <= 1'b0;
      ahead_upd_q <= 1'b0;
    end else if (launch_valid || hs_raise || step_jump) begin
      fsp_ahead_q <= 1'b0;
      ahead_upd_q <= 1'b0;
    end else begin
      if (fsp_moved) begin
        fsp_ahead_q <= 1'b1;
      end
      if ((fsp_ahead_q || fsp_moved) && upd_open) begin
        ahead_upd_q <= 1'b1;
      end
    end
  end

  // RESET_n
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_n_q <= 1'b0;
    end else if (busy_q && !pause && step_q.kind == StepResetLow) begin
      reset_n_q <= 1'b0;
    end else if (busy_q && !pause && step_q.kind == StepResetHigh) begin
      reset_n_q <= 1'b1;
    end
  end

  // Initialization handshake, set point and active set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
      frequency_q <= '0;
      dropped_q <= '0;
      fsp_q <= 1'b0;
      active_set_q <= '0;
    end else begin
      if (hs_raise) begin
        init_start_q <= 1'b1;
        frequency_q <= mrs.dfi_freq;
        dropped_q <= '0;
      end else if (hs_fail || hs_commit || upd_open) begin
        init_start_q <= 1'b0;
      end
      if (init_start_q) begin
        dropped_q <= dropped_q | ~dfi_init_complete;
      end
      // Initialization writes FSP-OP 0; a switch moves to the other point
      if (hs_raise && !prog_switch_q) begin
        fsp_q <= 1'b0;
      end else if (hs_commit && prog_switch_q) begin
        fsp_q <= !fsp_q;
      end
      if (hs_commit) begin
        active_set_q <= set_q;
      end
    end
  end

  // Controller update handshake, dropped without an acknowledge after the response limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_req_q  <= '0;
      ctrl_seen_q <= '0;
    end else if (ctrl_raise) begin
      ctrl_req_q  <= '1;
      ctrl_seen_q <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (ctrl_req_q[chan]) begin
          if (dfi_ctrlupd_ack[chan]) begin
            ctrl_seen_q[chan] <= 1'b1;
          end else if (ctrl_seen_q[chan] || timer_q == '0) begin
            ctrl_req_q[chan] <= 1'b0;
          end
        end
      end
    end
  end

  // Recovery pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_q <= 1'b0;
    end else begin
      recover_q <= busy_q && !pause && step_q.kind == StepRecover &&
          (step_q.arg == RecoverAlways || (|dfi_stopped));
    end
  end

  assign step_busy = busy_q;
  assign step_safe = !run_on && pay_left == '0 && (!busy_q || (req_valid == '0 && !init_start_q &&
      ctrl_req_q == '0 && !(step_q.kind == StepHandshake && phase_q != PhaseStart)));
  assign step_window = window_q;
  assign step_pay_busy = !pay_idle;
  assign step_finish_valid = finish_valid_q;
  assign step_finish_code = finish_code_q;
  assign step_active_set = active_set_q;
  assign step_reset_n = reset_n_q;
  assign step_init_start = init_start_q;
  assign step_frequency = frequency_q;
  assign step_ctrlupd_req = ctrl_req_q;
  assign seq_dfi_recover = recover_q;
  assign seq_sched_req_valid = req_valid | pay_req_valid;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_req
    assign seq_sched_req[chan] = pay_left[chan] ? pay_req : req_q;
  end

  // Fields the sequencer does not read
  assign unused_cfg = ^{cfg.window_base, cfg.row17, cfg.refresh_all_bank, cfg.wr_high_mark,
                        cfg.wr_low_mark, cfg.wr_batch_budget, cfg.age_limit, cfg.page_idle,
                        cfg.pd_idle, cfg.sr_idle, cfg.zq_interval, cfg.mr4_interval,
                        cfg.ctrlupd_interval, cfg.mr4_rate_limit};
  assign unused_timing = ^{timing.rcd, timing.rp_pb, timing.rp_ab, timing.ras, timing.rc,
                           timing.rrd, timing.faw, timing.ccd, timing.ccdmw, timing.rtw,
                           timing.wtr, timing.rtp, timing.wr_pre, timing.rfc_ab, timing.rfc_pb,
                           timing.pbr2pbr, timing.mrw, timing.mrr, timing.cke, timing.sr,
                           timing.wl, timing.rl, timing.rdlat_max, timing.refi};

endmodule
