// DRAM channel scheduler

module lnd_dmc_sched
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;
#(
    parameter int ChannelIndex = 0
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  dmc_cfg_t                                               cfg,
    input  timing_t                                                timing,
    input  q_view_t     [ ReadQueueDepth-1:0]                      queue_sched_rd_view,
    input  q_view_t     [WriteQueueDepth-1:0]                      queue_sched_wr_view,
    input  logic        [ ReadQueueDepth-1:0][ ReadQueueDepth-1:0] queue_sched_rd_older,
    input  logic        [WriteQueueDepth-1:0][WriteQueueDepth-1:0] queue_sched_wr_older,
    input  logic        [     ReadIdxWidth:0]                      queue_sched_rd_count,
    input  logic        [    WriteIdxWidth:0]                      queue_sched_wr_count,
    output logic                                                   sched_queue_issue_valid,
    output q_issue_t                                               sched_queue_issue,
    output logic        [       NumBanks-1:0]                      sched_queue_bank_open,
    output row_t        [       NumBanks-1:0]                      sched_queue_bank_row,
    input  logic                                                   maint_sched_req_valid,
    input  mnt_req_t                                               maint_sched_req,
    output logic                                                   sched_maint_req_ack,
    input  logic                                                   seq_sched_req_valid,
    input  mnt_req_t                                               seq_sched_req,
    output logic                                                   sched_seq_req_ack,
    input  logic                                                   seq_sched_hold,
    output logic                                                   sched_seq_banks_closed,
    output logic                                                   sched_maint_ref_done,
    output logic                                                   sched_maint_ref_all_bank,
    output logic        [       NumBanks-1:0]                      sched_maint_bank_pending,
    output logic                                                   sched_maint_busy,
    input  logic                                                   dfi_stopped,
    output logic                                                   sched_dfi_cmd_valid,
    output dfi_cmd_t                                               sched_dfi_cmd,
    output chan_event_t                                            sched_regs_event
);

  localparam timer_t Lag = timer_t'(PickLag);
  localparam logic [TimerWidth:0] WideLag = (TimerWidth + 1)'(PickLag);
  localparam logic [LongTimerWidth-1:0] LongLag = LongTimerWidth'(PickLag);

  timer_loads_t loads_q;
  logic [NumBanks-1:0] bank_open;
  row_t [NumBanks-1:0] bank_row;
  bank_ready_t [NumBanks-1:0] bank_ready;
  logic [NumBanks-1:0] close_due;
  chan_ready_t chan_ready;
  logic [NumBanks-1:0] iss_bank_hit;
  logic [NumBanks-1:0] pick_open;
  logic [NumBanks-1:0] pick_close;
  row_t pick_row;
  entry_cand_t [EntryCount-1:0] rd_cand;
  entry_cand_t [EntryCount-1:0] wr_cand;
  entry_vec_t rd_drop;
  write_form_t [EntryCount-1:0] wr_form;
  entry_vec_t rd_force_cand;
  entry_vec_t wr_force_cand;
  logic rd_work;
  logic wr_work;
  logic [NumBanks-1:0] bank_pending;
  logic busy;
  logic seq_ok;
  logic maint_ok;
  cmd_kind_t maint_kind;
  logic maint_final;
  logic maint_late;
  logic maint_prep;
  logic [NumBanks-1:0] maint_hold_q;
  logic [NumBanks-1:0] close_ok;
  logic dir_write;
  logic force_active;
  logic force_write;
  entry_vec_t force_rd;
  entry_vec_t force_wr;
  logic [NumBanks-1:0] force_bank;
  sched_pick_t pick;
  pick_mask_t pick_mask;
  sched_pick_t iss_q;
  pick_mask_t mask_last_q;
  pick_mask_t mask_prev_q;
  logic cke_low_q;
  entry_vec_t rd_opened_q;
  entry_vec_t wr_opened_q;
  logic iss_read;
  logic iss_col;
  logic iss_opened;
  dfi_cmd_t out_cmd;
  logic unused_inputs;

  // Timer start values of the active set, less the pick lag
  function automatic timer_t lagged(timer_t value);
    return (value > Lag) ? value - Lag : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_q <= '0;
    end else begin
      loads_q.rcd <= lagged(timing.rcd);
      loads_q.rp_pb <= lagged(timing.rp_pb);
      loads_q.rp_ab <= lagged(timing.rp_ab);
      loads_q.ras <= lagged(timing.ras);
      loads_q.rc <= lagged(timing.rc);
      loads_q.rrd <= lagged(timing.rrd);
      loads_q.faw <= lagged(timing.faw);
      loads_q.ccd <= lagged(timing.ccd);
      loads_q.ccd_bl32 <= ({timing.ccd, 1'b0} > WideLag) ? {timing.ccd, 1'b0} - WideLag : '0;
      loads_q.ccdmw <= lagged(timing.ccdmw);
      loads_q.rtw <= lagged(timing.rtw);
      loads_q.wtr <= lagged(timing.wtr);
      loads_q.rtp <= lagged(timing.rtp);
      loads_q.wr_pre <= lagged(timing.wr_pre);
      loads_q.rfc_ab <= lagged(timing.rfc_ab);
      loads_q.rfc_pb <= lagged(timing.rfc_pb);
      loads_q.pbr2pbr <= lagged(timing.pbr2pbr);
      loads_q.mrw <= lagged(timing.mrw);
      loads_q.mrr <= lagged(timing.mrr);
      loads_q.xp <= lagged(timing.xp);
      loads_q.cke <= lagged(timing.cke);
      loads_q.sr <= lagged(timing.sr);
      loads_q.xsr <= lagged(timing.xsr);
      loads_q.zqlat <= lagged(timing.zqlat);
      loads_q.zqcal <= (timing.zqcal > LongLag) ? timing.zqcal - LongLag : '0;
    end
  end

  // Banks
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      iss_bank_hit[bank] = iss_q.valid && (iss_q.cmd.bank == bank_t'(bank)) &&
          (iss_q.cmd.kind inside {CmdAct, CmdPre, CmdRd, CmdWr, CmdMwr, CmdRefPb});
      pick_open[bank] = pick.valid && (pick.cmd.kind == CmdAct) && pick_mask.banks[bank];
      pick_close[bank] = pick.valid && (((pick.cmd.kind == CmdPre) && pick_mask.banks[bank]) ||
          (pick.cmd.kind == CmdPreAll));
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    lnd_dmc_sched_bank u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .loads        (loads_q),
        .cfg_page_idle(cfg.page_idle),
        .pending      (bank_pending[bank]),
        .pick_open    (pick_open[bank]),
        .pick_close   (pick_close[bank]),
        .pick_row     (pick_row),
        .iss_valid    (iss_q.valid),
        .iss_kind     (iss_q.cmd.kind),
        .iss_here     (iss_bank_hit[bank]),
        .bank_open    (bank_open[bank]),
        .bank_row     (bank_row[bank]),
        .ready        (bank_ready[bank]),
        .close_due    (close_due[bank])
    );
  end

  lnd_dmc_sched_chan u_chan (
      .clk      (clk),
      .rst_n    (rst_n),
      .loads    (loads_q),
      .iss_valid(iss_q.valid),
      .iss_kind (iss_q.cmd.kind),
      .iss_bl32 (iss_q.cmd.bl32),
      .ready    (chan_ready)
  );

  // Candidate stage
  lnd_dmc_sched_cand u_cand (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_view      (queue_sched_rd_view),
      .wr_view      (queue_sched_wr_view),
      .bank_open    (bank_open),
      .bank_ready   (bank_ready),
      .chan_ready   (chan_ready),
      .force_active (force_active),
      .force_rd     (force_rd),
      .force_wr     (force_wr),
      .force_bank   (force_bank),
      .rd_cand      (rd_cand),
      .wr_cand      (wr_cand),
      .rd_drop      (rd_drop),
      .wr_form      (wr_form),
      .rd_force_cand(rd_force_cand),
      .wr_force_cand(wr_force_cand),
      .rd_work      (rd_work),
      .wr_work      (wr_work),
      .bank_pending (bank_pending),
      .busy         (busy)
  );

  lnd_dmc_sched_req u_req (
      .clk        (clk),
      .rst_n      (rst_n),
      .seq_valid  (seq_sched_req_valid),
      .seq_req    (seq_sched_req),
      .maint_valid(maint_sched_req_valid),
      .maint_req  (maint_sched_req),
      .bank_open  (bank_open),
      .bank_ready (bank_ready),
      .chan_ready (chan_ready),
      .close_due  (close_due),
      .seq_ok     (seq_ok),
      .maint_ok   (maint_ok),
      .maint_kind (maint_kind),
      .maint_final(maint_final),
      .maint_late (maint_late),
      .close_ok   (close_ok)
  );

  lnd_dmc_sched_dir u_dir (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_wr_high_mark   (cfg.wr_high_mark),
      .cfg_wr_low_mark    (cfg.wr_low_mark),
      .cfg_wr_batch_budget(cfg.wr_batch_budget),
      .wr_count           (queue_sched_wr_count),
      .rd_work            (rd_work),
      .wr_work            (wr_work),
      .rd_force_cand      (rd_force_cand),
      .wr_force_cand      (wr_force_cand),
      .rd_older           (queue_sched_rd_older),
      .wr_older           (queue_sched_wr_older),
      .rd_mask            (mask_last_q.reads | mask_prev_q.reads),
      .wr_mask            (mask_last_q.writes | mask_prev_q.writes),
      .rd_view            (queue_sched_rd_view),
      .wr_view            (queue_sched_wr_view),
      .report_valid       (iss_q.valid && iss_q.report),
      .report             (iss_q.issue),
      .dir_write          (dir_write),
      .force_active       (force_active),
      .force_write        (force_write),
      .force_rd           (force_rd),
      .force_wr           (force_wr),
      .force_bank         (force_bank)
  );

  lnd_dmc_sched_pick u_pick (
      .rd_view     (queue_sched_rd_view),
      .wr_view     (queue_sched_wr_view),
      .rd_older    (queue_sched_rd_older),
      .wr_older    (queue_sched_wr_older),
      .rd_cand     (rd_cand),
      .wr_cand     (wr_cand),
      .rd_drop     (rd_drop),
      .wr_form     (wr_form),
      .mask_last   (mask_last_q),
      .mask_prev   (mask_prev_q),
      .dir_write   (dir_write),
      .force_active(force_active),
      .force_write (force_write),
      .force_rd    (force_rd),
      .force_wr    (force_wr),
      .hold        (seq_sched_hold),
      .stopped     (dfi_stopped),
      .cke_low     (cke_low_q),
      .seq_valid   (seq_sched_req_valid),
      .seq_req     (seq_sched_req),
      .seq_ok      (seq_ok),
      .maint_valid (maint_sched_req_valid),
      .maint_req   (maint_sched_req),
      .maint_ok    (maint_ok),
      .maint_kind  (maint_kind),
      .maint_final (maint_final),
      .maint_late  (maint_late),
      .close_ok    (close_ok),
      .pick        (pick),
      .pick_mask   (pick_mask),
      .maint_hold  (maint_hold_q),
      .maint_prep  (maint_prep),
      .pick_row    (pick_row)
  );

  // Issue stage, the masks of the last two picks and the clock-enable state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_q <= '0;
      mask_last_q <= '0;
      mask_prev_q <= '0;
      cke_low_q <= 1'b1;
    end else begin
      iss_q <= pick;
      mask_last_q <= pick_mask;
      mask_prev_q <= mask_last_q;
      if (pick.valid && (pick.cmd.kind == CmdPde)) begin
        cke_low_q <= 1'b1;
      end else if (pick.valid && (pick.cmd.kind == CmdPdx)) begin
        cke_low_q <= 1'b0;
      end
    end
  end

  // Keep closed what a maintenance command had closed for it, until the command issues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_hold_q <= '0;
    end else if (!maint_sched_req_valid || sched_maint_req_ack) begin
      maint_hold_q <= '0;
    end else if (maint_prep) begin
      maint_hold_q <= maint_hold_q | ((pick.cmd.kind == CmdPreAll) ? '1 : pick_mask.banks);
    end
  end

  // Entries whose row this scheduler opened, for the row-hit count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_opened_q <= '0;
      wr_opened_q <= '0;
    end else if (iss_q.valid && iss_q.entry) begin
      for (int i = 0; i < EntryCount; i++) begin
        if (iss_q.entry_index == entry_idx_t'(i)) begin
          if (iss_q.cmd.kind == CmdAct) begin
            rd_opened_q[i] <= rd_opened_q[i] || !iss_q.entry_write;
            wr_opened_q[i] <= wr_opened_q[i] || iss_q.entry_write;
          end else if (iss_q.report && iss_q.issue.last) begin
            rd_opened_q[i] <= rd_opened_q[i] && iss_q.entry_write;
            wr_opened_q[i] <= wr_opened_q[i] && !iss_q.entry_write;
          end
        end
      end
    end
  end

  // A read picked before the channel stopped is answered instead of issued
  always_comb begin
    out_cmd = iss_q.cmd;
    if (dfi_stopped && (iss_q.cmd.kind == CmdRd)) begin
      out_cmd.kind = CmdDrop;
    end
  end

  assign iss_read = iss_q.valid && (out_cmd.kind == CmdRd);
  assign iss_col = iss_q.valid && (out_cmd.kind inside {CmdRd, CmdWr, CmdMwr});
  assign iss_opened = iss_q.entry_write ? wr_opened_q[iss_q.entry_index] :
      rd_opened_q[iss_q.entry_index];

  // Outputs
  assign sched_dfi_cmd_valid = iss_q.valid;
  assign sched_dfi_cmd = out_cmd;
  assign sched_queue_issue_valid = iss_q.valid && iss_q.report;
  assign sched_queue_issue = iss_q.issue;
  assign sched_queue_bank_open = bank_open;
  assign sched_queue_bank_row = bank_row;
  assign sched_seq_req_ack = iss_q.valid && iss_q.seq_ack;
  assign sched_maint_req_ack = iss_q.valid && iss_q.maint_ack;
  assign sched_seq_banks_closed = (bank_open == '0);
  assign sched_maint_ref_done = iss_q.valid && (iss_q.cmd.kind inside {CmdRefAb, CmdRefPb});
  assign sched_maint_ref_all_bank = (iss_q.cmd.kind == CmdRefAb);
  assign sched_maint_bank_pending = bank_pending;
  assign sched_maint_busy = busy;
  assign sched_regs_event.read = iss_read;
  assign sched_regs_event.write = iss_q.valid && (out_cmd.kind inside {CmdWr, CmdMwr});
  assign sched_regs_event.activate = iss_q.valid && (out_cmd.kind == CmdAct);
  assign sched_regs_event.row_hit = iss_col && !iss_opened;
  assign sched_regs_event.refresh = sched_maint_ref_done;

  // Both channels are built alike, and the rest of the configuration is not needed here
  assign unused_inputs = ^{ChannelIndex[0], queue_sched_rd_count, cfg.window_base, cfg.row17,
                           cfg.refresh_all_bank, cfg.age_limit, cfg.pd_idle, cfg.sr_idle,
                           cfg.zq_interval, cfg.mr4_interval, cfg.ctrlupd_interval,
                           cfg.init_wait_reset, cfg.init_wait_cke, cfg.init_response_limit,
                           cfg.mr4_rate_limit, timing.wl, timing.rl, timing.rdlat_max, timing.refi,
                           timing.fc};

endmodule
