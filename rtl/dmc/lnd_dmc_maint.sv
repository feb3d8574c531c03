// DRAM controller refresh and maintenance

module lnd_dmc_maint
  import lnd_dmc_pkg::*;
#(
    parameter int ChannelIndex = 0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  dmc_cfg_t                  cfg,
    input  timing_t                   timing,
    input  seq_state_t                seq_state,
    // Requests to the scheduler
    output logic                      maint_sched_req_valid,
    output mnt_req_t                  maint_sched_req,
    input  logic                      sched_maint_req_ack,
    input  logic                      sched_maint_ref_done,
    input  logic                      sched_maint_ref_all_bank,
    input  logic       [NumBanks-1:0] sched_maint_bank_pending,
    input  logic                      sched_maint_busy,
    // Mode-register reads
    input  logic                      dfi_maint_mrr_valid,
    input  mr_data_t                  dfi_maint_mrr_data,
    // Software mode-register commands
    input  logic                      regs_maint_mr_cmd_valid,
    input  mr_cmd_t                   regs_maint_mr_cmd,
    output logic                      maint_regs_mr_done,
    output mr_data_t                  maint_regs_mr_data,
    output logic                      maint_regs_mr4_valid,
    output mr_data_t                  maint_regs_mr4,
    // Refresh state
    output logic       [         7:0] maint_seq_debt,
    output logic                      maint_seq_ref_due
);

  localparam int DebtWidth = 8;
  localparam int TickWidth = 13;
  localparam int IntervalWidth = 24;
  localparam int PrescaleWidth = 6;
  localparam logic signed [DebtWidth-1:0] DebtForce = 8'sd48;
  localparam logic signed [DebtWidth-1:0] DebtPullFloor = -8'sd56;
  localparam logic signed [DebtWidth:0] DebtHigh = 9'sd127;
  localparam logic signed [DebtWidth:0] DebtLow = -9'sd128;
  localparam mr_addr_t Mr4Addr = 6'd4;

  // Jobs that take the request port, one at a time
  typedef enum logic [2:0] {
    JobRefresh = 3'd0,
    JobZqStart = 3'd1,
    JobZqLatch = 3'd2,
    JobMr4 = 3'd3,
    JobSoftWrite = 3'd4,
    JobSoftRead = 3'd5
  } job_t;

  logic count_q;
  logic [1:0] rate_shift_q;
  logic [TickWidth-1:0] tick_period_q;
  logic [TickWidth-1:0] tick_left_q;
  logic tick;
  logic signed [DebtWidth-1:0] debt_q;
  logic signed [DebtWidth:0] debt_sum;
  logic [3:0] debt_down;

  logic [PrescaleWidth-1:0] prescale_q;
  logic tick64;
  logic idle_states;
  logic [IntervalWidth-1:0] zq_left_q;
  logic [IntervalWidth-1:0] mr4_left_q;
  logic zq_due_q;
  logic mr4_due_q;
  logic zq_wait_q;
  logic zq_cancel;
  logic [15:0] zq_wait_left_q;
  logic latch_due_q;

  logic soft_pending_q;
  logic soft_write_q;
  mr_addr_t soft_ma_q;
  mr_data_t soft_op_q;
  logic mrr_wait_q;
  logic mrr_soft_q;

  bank_t ref_bank_q;
  logic bank_has_work;
  logic ref_force;
  logic ref_normal;
  logic raise;
  job_t pick_job;
  mnt_req_t pick_req;
  logic req_valid_q;
  mnt_req_t req_q;
  job_t req_job_q;
  logic req_done;
  logic withdraw;

  logic mr_done_q;
  mr_data_t mr_data_q;
  logic mr4_valid_q;
  mr_data_t mr4_q;
  logic ref_due_q;
  logic unused_inputs;

  // Timing fields used elsewhere
  assign unused_inputs = ^{timing, cfg};

  // Count through PHY updates as in the state before them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 1'b0;
    end else if (seq_state != SeqPhyUpdate) begin
      count_q <= (seq_state == SeqNormal) || (seq_state == SeqPowerDown) ||
          (seq_state == SeqSwitch);
    end
  end

  // Refresh interval in clocks per eighth, scaled by the last MR4 rate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_period_q <= '0;
    end else begin
      tick_period_q <= TickWidth'((timing.refi >> 3) >> rate_shift_q);
    end
  end

  assign tick = count_q && (tick_left_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_left_q <= '0;
    end else if (tick) begin
      tick_left_q <= (tick_period_q == '0) ? '0 : tick_period_q - 1'b1;
    end else if (count_q) begin
      tick_left_q <= tick_left_q - 1'b1;
    end
  end

  // Debt: up one per tick, down one per REFpb and eight per REFab
  always_comb begin
    debt_down = '0;
    if (sched_maint_ref_done) begin
      debt_down = sched_maint_ref_all_bank ? 4'd8 : 4'd1;
    end
    debt_sum = (DebtWidth + 1)'(debt_q) + (DebtWidth + 1)'(signed'({1'b0, tick})) -
        (DebtWidth + 1)'(signed'({1'b0, debt_down}));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q <= '0;
    end else if (debt_sum > DebtHigh) begin
      debt_q <= signed'(DebtHigh[DebtWidth-1:0]);
    end else if (debt_sum < DebtLow) begin
      debt_q <= signed'(DebtLow[DebtWidth-1:0]);
    end else begin
      debt_q <= signed'(debt_sum[DebtWidth-1:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_due_q <= 1'b0;
    end else begin
      ref_due_q <= debt_sum > 0;
    end
  end

  assign maint_seq_debt = unsigned'(debt_q);
  assign maint_seq_ref_due = ref_due_q;

  // Interval timers in units of 64 clocks, restarted until initialization is done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  assign tick64 = (prescale_q == '1);
  assign idle_states = (seq_state == SeqReset) || (seq_state == SeqInit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_left_q <= '0;
      zq_due_q  <= 1'b0;
    end else if (idle_states || (cfg.zq_interval == '0)) begin
      zq_left_q <= cfg.zq_interval;
      zq_due_q  <= 1'b0;
    end else begin
      if (tick64) begin
        zq_left_q <= (zq_left_q <= 1) ? cfg.zq_interval : zq_left_q - 1'b1;
      end
      if (tick64 && (zq_left_q <= 1)) begin
        zq_due_q <= 1'b1;
      end else if (req_done && (req_job_q == JobZqStart)) begin
        zq_due_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr4_left_q <= '0;
      mr4_due_q  <= 1'b0;
    end else if (idle_states || (cfg.mr4_interval == '0)) begin
      mr4_left_q <= cfg.mr4_interval;
      mr4_due_q  <= 1'b0;
    end else begin
      if (tick64) begin
        mr4_left_q <= (mr4_left_q <= 1) ? cfg.mr4_interval : mr4_left_q - 1'b1;
      end
      if (tick64 && (mr4_left_q <= 1)) begin
        mr4_due_q <= 1'b1;
      end else if (req_done && (req_job_q == JobMr4)) begin
        mr4_due_q <= 1'b0;
      end
    end
  end

  // ZQCAL LATCH falls due ZQCAL clocks after START was issued. A switch, self-refresh or new
  // initialization runs a calibration of its own, so a started one is dropped before its
  // LATCH would latch a result of the old set point.
  assign zq_cancel = idle_states || (seq_state == SeqSwitch) || (seq_state == SeqSelfRefresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zq_wait_q      <= 1'b0;
      zq_wait_left_q <= '0;
      latch_due_q    <= 1'b0;
    end else if (zq_cancel) begin
      zq_wait_q   <= 1'b0;
      latch_due_q <= 1'b0;
    end else begin
      if (req_done && (req_job_q == JobZqStart)) begin
        zq_wait_q      <= 1'b1;
        zq_wait_left_q <= timing.zqcal;
      end else if (zq_wait_q) begin
        if (zq_wait_left_q <= 1) begin
          zq_wait_q <= 1'b0;
        end
        zq_wait_left_q <= zq_wait_left_q - 1'b1;
      end
      if (zq_wait_q && (zq_wait_left_q <= 1)) begin
        latch_due_q <= 1'b1;
      end else if (req_done && (req_job_q == JobZqLatch)) begin
        latch_due_q <= 1'b0;
      end
    end
  end

  // Software command of this channel, one at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_pending_q <= 1'b0;
      soft_write_q   <= 1'b0;
      soft_ma_q      <= '0;
      soft_op_q      <= '0;
    end else if (regs_maint_mr_cmd_valid && !soft_pending_q &&
                 (regs_maint_mr_cmd.channel == chan_idx_t'(ChannelIndex))) begin
      soft_pending_q <= 1'b1;
      soft_write_q   <= regs_maint_mr_cmd.write;
      soft_ma_q      <= regs_maint_mr_cmd.ma;
      soft_op_q      <= regs_maint_mr_cmd.op;
    end else if (req_done && ((req_job_q == JobSoftWrite) || (req_job_q == JobSoftRead))) begin
      soft_pending_q <= 1'b0;
    end
  end

  // Choose the next job: forced refresh, ZQ latch, software, MR4 poll, ZQ start, refresh
  assign bank_has_work = cfg.refresh_all_bank ? sched_maint_busy :
      sched_maint_bank_pending[ref_bank_q];
  assign ref_force = (debt_q >= DebtForce);
  assign ref_normal = ((debt_q > 0) && !bank_has_work) ||
      (!sched_maint_busy && (debt_q > DebtPullFloor));

  always_comb begin
    raise = 1'b0;
    pick_job = JobRefresh;
    pick_req = '{
        kind: cfg.refresh_all_bank ? CmdRefAb : CmdRefPb,
        bank: ref_bank_q,
        ma: '0,
        op: '0,
        force_issue: ref_force
    };
    if (!req_valid_q && (seq_state == SeqNormal)) begin
      raise = 1'b1;
      if (ref_force) begin
        pick_job = JobRefresh;
      end else if (latch_due_q) begin
        pick_job = JobZqLatch;
        pick_req.kind = CmdZqLatch;
      end else if (soft_pending_q && soft_write_q) begin
        pick_job = JobSoftWrite;
        pick_req.kind = CmdMrw;
        pick_req.ma = soft_ma_q;
        pick_req.op = soft_op_q;
      end else if (soft_pending_q && !mrr_wait_q) begin
        pick_job = JobSoftRead;
        pick_req.kind = CmdMrr;
        pick_req.ma = soft_ma_q;
      end else if (mr4_due_q && !mrr_wait_q) begin
        pick_job = JobMr4;
        pick_req.kind = CmdMrr;
        pick_req.ma = Mr4Addr;
      end else if (zq_due_q && !zq_wait_q && !latch_due_q) begin
        pick_job = JobZqStart;
        pick_req.kind = CmdZqStart;
      end else if (ref_normal) begin
        pick_job = JobRefresh;
      end else begin
        raise = 1'b0;
      end
    end
  end

  // Request held until its acknowledge. A request still waiting when the refresh falls due is
  // forced from then on, so that the refresh behind it is not held up by queue work. A request
  // still waiting when the state leaves Normal is withdrawn, and its job stays due until Normal
  // returns. The scheduler is held in that clock, so the request cannot be picked as it goes.
  assign req_done = req_valid_q && sched_maint_req_ack;
  assign withdraw = req_valid_q && !sched_maint_req_ack && (seq_state != SeqNormal);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_job_q   <= JobRefresh;
    end else if (req_done || withdraw) begin
      req_valid_q <= 1'b0;
    end else if (raise) begin
      req_valid_q <= 1'b1;
      req_q       <= pick_req;
      req_job_q   <= pick_job;
    end else if (req_valid_q && ref_force) begin
      req_q.force_issue <= 1'b1;
    end
  end

  assign maint_sched_req_valid = req_valid_q;
  assign maint_sched_req = req_q;

  // Per-bank refresh walks the banks in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_bank_q <= '0;
    end else if (req_done && (req_q.kind == CmdRefPb)) begin
      ref_bank_q <= ref_bank_q + 1'b1;
    end
  end

  // One MRR of this unit in flight; its value comes back in command order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_wait_q <= 1'b0;
      mrr_soft_q <= 1'b0;
    end else if (req_done && ((req_job_q == JobMr4) || (req_job_q == JobSoftRead))) begin
      mrr_wait_q <= 1'b1;
      mrr_soft_q <= (req_job_q == JobSoftRead);
    end else if (dfi_maint_mrr_valid) begin
      mrr_wait_q <= 1'b0;
    end
  end

  // Answers to the registers, and the refresh rate from MR4 OP[2:0]
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr_done_q    <= 1'b0;
      mr_data_q    <= '0;
      mr4_valid_q  <= 1'b0;
      mr4_q        <= '0;
      rate_shift_q <= '0;
    end else begin
      mr_done_q   <= (req_done && (req_job_q == JobSoftWrite)) ||
          (dfi_maint_mrr_valid && mrr_wait_q && mrr_soft_q);
      mr4_valid_q <= dfi_maint_mrr_valid && mrr_wait_q && !mrr_soft_q;
      if (dfi_maint_mrr_valid && mrr_wait_q && mrr_soft_q) begin
        mr_data_q <= dfi_maint_mrr_data;
      end else if (req_done && (req_job_q == JobSoftWrite)) begin
        mr_data_q <= '0;
      end
      if (dfi_maint_mrr_valid && mrr_wait_q && !mrr_soft_q) begin
        mr4_q <= dfi_maint_mrr_data;
        case (dfi_maint_mrr_data[2:0])
          3'd4: rate_shift_q <= 2'd1;
          3'd5, 3'd6, 3'd7: rate_shift_q <= 2'd2;
          default: rate_shift_q <= 2'd0;
        endcase
      end
    end
  end

  assign maint_regs_mr_done = mr_done_q;
  assign maint_regs_mr_data = mr_data_q;
  assign maint_regs_mr4_valid = mr4_valid_q;
  assign maint_regs_mr4 = mr4_q;

endmodule
