// DRAM controller registers

module lnd_dmc_regs
  import lnd_dmc_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Register crossing
    input  logic                                           xing_regs_req_valid,
    input  logic        [ApbAddrWidth+ApbDataWidth:0]      xing_regs_req,
    output logic                                           regs_xing_rsp_valid,
    output logic        [             ApbDataWidth:0]      regs_xing_rsp,
    // Configuration and operations
    output dmc_cfg_t                                       regs_cfg,
    output timing_t                                        regs_timing,
    output set_mrs_t    [            NumFreqSets-1:0]      regs_set_mrs,
    output seq_op_t                                        regs_seq_op,
    output logic                                           regs_maint_mr_cmd_valid,
    output mr_cmd_t                                        regs_maint_mr_cmd,
    // Status and events
    input  seq_state_t                                     seq_state,
    input  freq_set_t                                      seq_active_set,
    input  seq_event_t                                     seq_regs_event,
    input  chan_event_t [            NumChannels-1:0]      sched_regs_event,
    input  logic        [            NumChannels-1:0]      dfi_stopped,
    input  logic        [            NumChannels-1:0]      dfi_regs_timeout_valid,
    input  rd_timeout_t [            NumChannels-1:0]      dfi_regs_timeout,
    input  logic        [            NumChannels-1:0][7:0] maint_seq_debt,
    input  logic        [            NumChannels-1:0]      maint_regs_mr_done,
    input  mr_data_t    [            NumChannels-1:0]      maint_regs_mr_data,
    input  logic        [            NumChannels-1:0]      maint_regs_mr4_valid,
    input  mr_data_t    [            NumChannels-1:0]      maint_regs_mr4,
    output logic                                           regs_irq
);

  // Frequency set registers, in offset order
  localparam int NumSetRegs = 11;
  localparam int SetRegIndexWidth = 4;
  localparam logic [31:0] SetRegMask[NumSetRegs] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h001F_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF
  };

  // Channel counters, in offset order
  localparam int NumCounters = 5;
  localparam int CountRead = 0;
  localparam int CountWrite = 1;
  localparam int CountActivate = 2;
  localparam int CountRowHit = 3;
  localparam int CountRefresh = 4;

  localparam logic [2:0] Mr4LimitReset = 3'd6;

  typedef struct packed {
    logic                    write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] data;
  } reg_req_t;

  typedef logic [ApbDataWidth-1:0] word_t;

  // Stored registers
  logic [31:0] set_word_q[NumFreqSets][NumSetRegs];
  freq_set_t switch_target_q;
  freq_set_t busy_set_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [8:0] window_base_q;
  logic row17_q;
  logic refresh_all_bank_q;
  logic [5:0] wr_high_q;
  logic [5:0] wr_low_q;
  logic [9:0] wr_budget_q;
  logic [9:0] age_limit_q;
  logic [9:0] page_idle_q;
  logic [15:0] pd_idle_q;
  logic [15:0] sr_idle_q;
  logic [23:0] zq_interval_q;
  logic [23:0] mr4_interval_q;
  logic [23:0] ctrlupd_interval_q;
  logic [15:0] init_wait_reset_q;
  logic [15:0] init_wait_cke_q;
  logic [15:0] init_response_q;
  logic [2:0] mr4_limit_q;
  mr_cmd_t mr_cmd_q;
  mr_cmd_t mr_issue_q;
  logic mr_busy_q;
  logic mr_read_q;
  mr_data_t mr_data_q;
  mr_data_t [NumChannels-1:0] mr4_q;
  logic initialized_q;
  logic err_valid_q;
  chan_idx_t err_chan_q;
  rd_timeout_t err_log_q;
  logic [31:0] switch_count_q;
  logic [31:0] sr_count_q;
  logic [31:0] chan_count_q[NumChannels][NumCounters];

  // Outputs held in flops
  timing_t timing_q;
  seq_op_t seq_op_q;
  logic mr_cmd_valid_q;
  logic rsp_valid_q;
  logic [ApbDataWidth:0] rsp_q;
  logic irq_q;

  // Decode of the current request
  reg_req_t req;
  logic req_write;
  logic req_read;
  logic mapped;
  logic refused;
  word_t read_data;
  logic is_set_reg;
  freq_set_t req_set;
  logic [SetRegIndexWidth-1:0] req_set_reg;
  logic set_locked;
  logic is_count_reg;
  chan_idx_t req_count_chan;
  logic [2:0] req_count_index;
  logic in_reset_state;
  logic in_busy_state;

  logic wr_ctrl;
  logic wr_switch;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_config;
  logic wr_marks;
  logic wr_sched_limits;
  logic wr_page_idle;
  logic wr_power_idle;
  logic wr_zq_interval;
  logic wr_mr4_interval;
  logic wr_ctrlupd_interval;
  logic wr_init_wait;
  logic wr_phy_limits;
  logic wr_mr4_limit;
  logic wr_mr_cmd;
  logic wr_err_log;
  logic wr_set;

  logic mr_go;
  logic mr_refused;
  logic mr_accept;
  logic [NumIrqs-1:0] irq_set;
  logic mr4_hot;
  logic any_timeout;
  chan_idx_t timeout_chan;
  logic err_keep;

  assign req = reg_req_t'(xing_regs_req);
  assign req_write = xing_regs_req_valid && req.write;
  assign req_read = xing_regs_req_valid && !req.write;
  assign in_reset_state = (seq_state == SeqReset);
  assign in_busy_state = (seq_state == SeqInit) || (seq_state == SeqSwitch);

  // Set and counter fields of the offset
  assign is_set_reg = (req.addr[11:8] == 4'h1) && (req.addr[5:2] < SetRegIndexWidth'(unsigned'(NumSetRegs)))
      && (req.addr[1:0] == 2'b00);
  assign req_set = req.addr[7:6];
  assign req_set_reg = req.addr[5:2];
  assign set_locked = (!in_reset_state && (req_set == seq_active_set)) ||
      (in_busy_state && (req_set == busy_set_q));
  assign is_count_reg = (req.addr[11:6] == 6'b0000_10) && (req.addr[4:2] < 3'(unsigned'(NumCounters))) &&
      (req.addr[1:0] == 2'b00);
  assign req_count_chan = req.addr[5];
  assign req_count_index = req.addr[4:2];

  // Read data and refusals
  always_comb begin
    mapped = 1'b1;
    refused = 1'b0;
    read_data = '0;
    if (is_set_reg) begin
      read_data = set_word_q[req_set][req_set_reg];
      refused   = req.write && set_locked;
    end else if (is_count_reg) begin
      read_data = chan_count_q[req_count_chan][req_count_index];
    end else begin
      case (req.addr)
        RegId:              read_data = DmcIdValue;
        RegVersion:         read_data = DmcVersionValue;
        RegStatus: begin
          read_data[2:0]   = seq_state;
          read_data[5:4]   = seq_active_set;
          read_data[8]     = initialized_q;
          read_data[9]     = (seq_state == SeqSwitch);
          read_data[13:12] = dfi_stopped;
          read_data[16]    = mr_busy_q;
        end
        RegCtrl:            read_data = '0;
        RegSwitch:          read_data[1:0] = switch_target_q;
        RegIrqStatus:       read_data[NumIrqs-1:0] = irq_status_q;
        RegIrqEnable:       read_data[NumIrqs-1:0] = irq_enable_q;
        RegConfig: begin
          read_data[8:0] = window_base_q;
          read_data[12]  = row17_q;
          read_data[13]  = refresh_all_bank_q;
          refused        = req.write && !in_reset_state;
        end
        RegWrMarks: begin
          read_data[5:0]   = wr_high_q;
          read_data[13:8]  = wr_low_q;
          read_data[25:16] = wr_budget_q;
        end
        RegSchedLimits:     read_data[9:0] = age_limit_q;
        RegPageIdle:        read_data[9:0] = page_idle_q;
        RegPowerIdle:       read_data = {sr_idle_q, pd_idle_q};
        RegZqInterval:      read_data[23:0] = zq_interval_q;
        RegMr4Interval:     read_data[23:0] = mr4_interval_q;
        RegCtrlupdInterval: read_data[23:0] = ctrlupd_interval_q;
        RegInitWait:        read_data = {init_wait_cke_q, init_wait_reset_q};
        RegPhyLimits:       read_data[15:0] = init_response_q;
        RegMr4Limit:        read_data[2:0] = mr4_limit_q;
        RegMrCmd: begin
          read_data[5:0]  = mr_cmd_q.ma;
          read_data[15:8] = mr_cmd_q.op;
          read_data[16]   = mr_cmd_q.write;
          read_data[17]   = mr_cmd_q.channel;
        end
        RegMrData:          read_data[7:0] = mr_data_q;
        RegMr4Status:       read_data[15:0] = {mr4_q[1], mr4_q[0]};
        RegErrAddrLo: begin
          read_data[4:0]  = err_log_q.loc.col;
          read_data[7:5]  = err_log_q.loc.bank;
          read_data[24:8] = err_log_q.loc.row;
          read_data[28]   = err_chan_q;
          read_data[31]   = err_valid_q;
        end
        RegErrAddrHi: begin
          read_data[5:0] = err_log_q.id;
          read_data[9:8] = err_log_q.port;
        end
        RegRefreshDebt:     read_data[15:0] = {maint_seq_debt[1], maint_seq_debt[0]};
        RegSwitchCount:     read_data = switch_count_q;
        RegSrCount:         read_data = sr_count_q;
        default:            mapped = 1'b0;
      endcase
    end
  end

  // Write strobes of accepted writes
  always_comb begin
    wr_ctrl = 1'b0;
    wr_switch = 1'b0;
    wr_irq_status = 1'b0;
    wr_irq_enable = 1'b0;
    wr_config = 1'b0;
    wr_marks = 1'b0;
    wr_sched_limits = 1'b0;
    wr_page_idle = 1'b0;
    wr_power_idle = 1'b0;
    wr_zq_interval = 1'b0;
    wr_mr4_interval = 1'b0;
    wr_ctrlupd_interval = 1'b0;
    wr_init_wait = 1'b0;
    wr_phy_limits = 1'b0;
    wr_mr4_limit = 1'b0;
    wr_mr_cmd = 1'b0;
    wr_err_log = 1'b0;
    wr_set = req_write && is_set_reg && !set_locked;
    if (req_write && !is_set_reg && !is_count_reg && !refused) begin
      case (req.addr)
        RegCtrl: wr_ctrl = 1'b1;
        RegSwitch: wr_switch = 1'b1;
        RegIrqStatus: wr_irq_status = 1'b1;
        RegIrqEnable: wr_irq_enable = 1'b1;
        RegConfig: wr_config = 1'b1;
        RegWrMarks: wr_marks = 1'b1;
        RegSchedLimits: wr_sched_limits = 1'b1;
        RegPageIdle: wr_page_idle = 1'b1;
        RegPowerIdle: wr_power_idle = 1'b1;
        RegZqInterval: wr_zq_interval = 1'b1;
        RegMr4Interval: wr_mr4_interval = 1'b1;
        RegCtrlupdInterval: wr_ctrlupd_interval = 1'b1;
        RegInitWait: wr_init_wait = 1'b1;
        RegPhyLimits: wr_phy_limits = 1'b1;
        RegMr4Limit: wr_mr4_limit = 1'b1;
        RegMrCmd: wr_mr_cmd = 1'b1;
        RegErrAddrLo: wr_err_log = 1'b1;
        default: ;
      endcase
    end
  end

  // Response one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= xing_regs_req_valid;
      if (xing_regs_req_valid) begin
        rsp_q <= {!mapped || refused, (mapped && req_read) ? read_data : word_t'(0)};
      end
    end
  end

  assign regs_xing_rsp_valid = rsp_valid_q;
  assign regs_xing_rsp = rsp_q;

  // Configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_base_q      <= '0;
      row17_q            <= 1'b0;
      refresh_all_bank_q <= 1'b0;
      wr_high_q          <= '0;
      wr_low_q           <= '0;
      wr_budget_q        <= '0;
      age_limit_q        <= '0;
      page_idle_q        <= '0;
      pd_idle_q          <= '0;
      sr_idle_q          <= '0;
      zq_interval_q      <= '0;
      mr4_interval_q     <= '0;
      ctrlupd_interval_q <= '0;
      init_wait_reset_q  <= '0;
      init_wait_cke_q    <= '0;
      init_response_q    <= '0;
      mr4_limit_q        <= Mr4LimitReset;
      irq_enable_q       <= '0;
      switch_target_q    <= '0;
    end else begin
      if (wr_config) begin
        window_base_q      <= req.data[8:0];
        row17_q            <= req.data[12];
        refresh_all_bank_q <= req.data[13];
      end
      if (wr_marks) begin
        wr_high_q   <= req.data[5:0];
        wr_low_q    <= req.data[13:8];
        wr_budget_q <= req.data[25:16];
      end
      if (wr_sched_limits) begin
        age_limit_q <= req.data[9:0];
      end
      if (wr_page_idle) begin
        page_idle_q <= req.data[9:0];
      end
      if (wr_power_idle) begin
        pd_idle_q <= req.data[15:0];
        sr_idle_q <= req.data[31:16];
      end
      if (wr_zq_interval) begin
        zq_interval_q <= req.data[23:0];
      end
      if (wr_mr4_interval) begin
        mr4_interval_q <= req.data[23:0];
      end
      if (wr_ctrlupd_interval) begin
        ctrlupd_interval_q <= req.data[23:0];
      end
      if (wr_init_wait) begin
        init_wait_reset_q <= req.data[15:0];
        init_wait_cke_q   <= req.data[31:16];
      end
      if (wr_phy_limits) begin
        init_response_q <= req.data[15:0];
      end
      if (wr_mr4_limit) begin
        mr4_limit_q <= req.data[2:0];
      end
      if (wr_irq_enable) begin
        irq_enable_q <= req.data[NumIrqs-1:0];
      end
      if (wr_switch) begin
        switch_target_q <= req.data[1:0];
      end
    end
  end

  // Frequency sets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < NumFreqSets; set++) begin
        for (int index = 0; index < NumSetRegs; index++) begin
          set_word_q[set][index] <= '0;
        end
      end
    end else if (wr_set) begin
      set_word_q[req_set][req_set_reg] <= req.data & SetRegMask[req_set_reg];
    end
  end

  for (genvar set = 0; set < NumFreqSets; set++) begin : g_set_mrs
    assign regs_set_mrs[set] = '{
            mr1: set_word_q[set][9][7:0],
            mr2: set_word_q[set][9][15:8],
            mr3: set_word_q[set][9][23:16],
            mr11: set_word_q[set][9][31:24],
            mr12: set_word_q[set][10][7:0],
            mr14: set_word_q[set][10][15:8],
            mr22: set_word_q[set][10][23:16],
            dfi_freq: set_word_q[set][6][20:16]
        };
  end

  // Timing of the active set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= '0;
    end else begin
      timing_q <= '{
          rcd: set_word_q[seq_active_set][0][7:0],
          rp_pb: set_word_q[seq_active_set][0][15:8],
          rp_ab: set_word_q[seq_active_set][0][23:16],
          ras: set_word_q[seq_active_set][0][31:24],
          rc: set_word_q[seq_active_set][1][7:0],
          rrd: set_word_q[seq_active_set][1][15:8],
          faw: set_word_q[seq_active_set][1][23:16],
          ccd: set_word_q[seq_active_set][1][31:24],
          ccdmw: set_word_q[seq_active_set][2][7:0],
          rtw: set_word_q[seq_active_set][2][15:8],
          wtr: set_word_q[seq_active_set][2][23:16],
          rtp: set_word_q[seq_active_set][2][31:24],
          wr_pre: set_word_q[seq_active_set][3][7:0],
          rfc_ab: set_word_q[seq_active_set][3][15:8],
          rfc_pb: set_word_q[seq_active_set][3][23:16],
          pbr2pbr: set_word_q[seq_active_set][3][31:24],
          mrw: set_word_q[seq_active_set][4][7:0],
          mrr: set_word_q[seq_active_set][4][15:8],
          xp: set_word_q[seq_active_set][4][23:16],
          cke: set_word_q[seq_active_set][4][31:24],
          sr: set_word_q[seq_active_set][5][7:0],
          xsr: set_word_q[seq_active_set][5][15:8],
          zqlat: set_word_q[seq_active_set][5][23:16],
          rdlat_max: set_word_q[seq_active_set][5][31:24],
          wl: set_word_q[seq_active_set][6][7:0],
          rl: set_word_q[seq_active_set][6][15:8],
          refi: set_word_q[seq_active_set][7][15:0],
          zqcal: set_word_q[seq_active_set][8][15:0],
          fc: set_word_q[seq_active_set][8][31:16]
      };
    end
  end

  assign regs_timing = timing_q;

  assign regs_cfg = '{
          window_base: window_base_q,
          row17: row17_q,
          refresh_all_bank: refresh_all_bank_q,
          wr_high_mark: wr_high_q,
          wr_low_mark: wr_low_q,
          wr_batch_budget: wr_budget_q,
          age_limit: age_limit_q,
          page_idle: page_idle_q,
          pd_idle: pd_idle_q,
          sr_idle: sr_idle_q,
          zq_interval: zq_interval_q,
          mr4_interval: mr4_interval_q,
          ctrlupd_interval: ctrlupd_interval_q,
          init_wait_reset: init_wait_reset_q,
          init_wait_cke: init_wait_cke_q,
          init_response_limit: init_response_q,
          mr4_rate_limit: {5'd0, mr4_limit_q}
      };

  // Operation pulses; the set in use by a starting switch or initialization is write-locked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_op_q   <= '0;
      busy_set_q <= '0;
    end else begin
      seq_op_q <= '0;
      if (wr_ctrl) begin
        seq_op_q.init_start <= req.data[0];
        seq_op_q.sr_enter   <= req.data[1];
        seq_op_q.sr_exit    <= req.data[2];
        seq_op_q.recover    <= req.data[3];
      end
      seq_op_q.switch_target <= wr_switch ? req.data[1:0] : switch_target_q;
      if (wr_switch) begin
        seq_op_q.switch_start <= req.data[8];
      end
      if (!in_busy_state && ((wr_ctrl && req.data[0]) || (wr_switch && req.data[8]))) begin
        busy_set_q <= wr_switch ? req.data[1:0] : switch_target_q;
      end
    end
  end

  assign regs_seq_op = seq_op_q;

  // Software mode-register commands
  assign mr_go = wr_mr_cmd && req.data[31];
  assign mr_refused = mr_go && (mr_busy_q || (seq_state != SeqNormal));
  assign mr_accept = mr_go && !mr_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr_cmd_q       <= '0;
      mr_issue_q     <= '0;
      mr_cmd_valid_q <= 1'b0;
      mr_busy_q      <= 1'b0;
      mr_read_q      <= 1'b0;
      mr_data_q      <= '0;
    end else begin
      mr_cmd_valid_q <= mr_accept;
      if (wr_mr_cmd) begin
        mr_cmd_q <= '{
            write: req.data[16],
            channel: req.data[17],
            ma: req.data[5:0],
            op: req.data[15:8]
        };
      end
      if (mr_accept) begin
        mr_issue_q <= '{
            write: req.data[16],
            channel: req.data[17],
            ma: req.data[5:0],
            op: req.data[15:8]
        };
        mr_busy_q <= 1'b1;
        mr_read_q <= !req.data[16];
      end else if (|maint_regs_mr_done) begin
        mr_busy_q <= 1'b0;
      end
      if (|maint_regs_mr_done && mr_read_q) begin
        mr_data_q <= maint_regs_mr_done[0] ? maint_regs_mr_data[0] : maint_regs_mr_data[1];
      end
    end
  end

  assign regs_maint_mr_cmd_valid = mr_cmd_valid_q;
  assign regs_maint_mr_cmd = mr_issue_q;

  // Status, MR4 readings and the error log
  assign mr4_hot = (maint_regs_mr4_valid[0] && (maint_regs_mr4[0][2:0] > mr4_limit_q)) ||
      (maint_regs_mr4_valid[1] && (maint_regs_mr4[1][2:0] > mr4_limit_q));
  assign any_timeout = |dfi_regs_timeout_valid;
  assign timeout_chan = !dfi_regs_timeout_valid[0];
  assign err_keep = err_valid_q && !(wr_err_log && req.data[31]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initialized_q <= 1'b0;
      mr4_q         <= '0;
      err_valid_q   <= 1'b0;
      err_chan_q    <= '0;
      err_log_q     <= '0;
    end else begin
      if (seq_regs_event.init_done) begin
        initialized_q <= 1'b1;
      end else if (seq_state == SeqInit) begin
        initialized_q <= 1'b0;
      end
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (maint_regs_mr4_valid[chan]) begin
          mr4_q[chan] <= maint_regs_mr4[chan];
        end
      end
      if (!err_keep && any_timeout) begin
        err_valid_q <= 1'b1;
        err_chan_q  <= timeout_chan;
        err_log_q   <= dfi_regs_timeout[timeout_chan];
      end else if (!err_keep) begin
        err_valid_q <= 1'b0;
      end
    end
  end

  // Interrupt status; a new event wins over a clear in the same cycle
  always_comb begin
    irq_set = '0;
    irq_set[IrqInitDone] = seq_regs_event.init_done;
    irq_set[IrqSwitchDone] = seq_regs_event.switch_done;
    irq_set[IrqPhyFail] = seq_regs_event.phy_fail;
    irq_set[IrqRefused] = seq_regs_event.refused || mr_refused;
    irq_set[IrqRdTimeout] = any_timeout;
    irq_set[IrqMr4Hot] = mr4_hot;
    irq_set[IrqMrDone] = |maint_regs_mr_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(wr_irq_status ? req.data[NumIrqs-1:0] : '0)) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign regs_irq = irq_q;

  // Counters, which wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_count_q <= '0;
      sr_count_q     <= '0;
      for (int chan = 0; chan < NumChannels; chan++) begin
        for (int index = 0; index < NumCounters; index++) begin
          chan_count_q[chan][index] <= '0;
        end
      end
    end else begin
      if (seq_regs_event.switch_done) begin
        switch_count_q <= switch_count_q + 1'b1;
      end
      if (seq_regs_event.sr_entered) begin
        sr_count_q <= sr_count_q + 1'b1;
      end
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (sched_regs_event[chan].read) begin
          chan_count_q[chan][CountRead] <= chan_count_q[chan][CountRead] + 1'b1;
        end
        if (sched_regs_event[chan].write) begin
          chan_count_q[chan][CountWrite] <= chan_count_q[chan][CountWrite] + 1'b1;
        end
        if (sched_regs_event[chan].activate) begin
          chan_count_q[chan][CountActivate] <= chan_count_q[chan][CountActivate] + 1'b1;
        end
        if (sched_regs_event[chan].row_hit) begin
          chan_count_q[chan][CountRowHit] <= chan_count_q[chan][CountRowHit] + 1'b1;
        end
        if (sched_regs_event[chan].refresh) begin
          chan_count_q[chan][CountRefresh] <= chan_count_q[chan][CountRefresh] + 1'b1;
        end
      end
    end
  end

endmodule
