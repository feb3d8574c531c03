// Scheduler bank state and bank timers

module lnd_dmc_sched_bank
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  timer_loads_t                     loads,
    input  logic         [PageIdleWidth-1:0] cfg_page_idle,
    input  logic                             pending,
    input  logic                             pick_open,
    input  logic                             pick_close,
    input  row_t                             pick_row,
    input  logic                             iss_valid,
    input  cmd_kind_t                        iss_kind,
    input  logic                             iss_here,
    output logic                             bank_open,
    output row_t                             bank_row,
    output bank_ready_t                      ready,
    output logic                             close_due
);

  logic open_q;
  row_t row_q;
  logic open_d;
  logic [PageIdleWidth-1:0] idle_q;
  logic [PageIdleWidth-1:0] idle_d;
  logic close_due_q;
  logic act_here;
  logic pre_here;
  logic rd_here;
  logic wr_here;
  logic mwr_here;
  logic ref_here;
  logic rcd_ready;
  logic rp_ready;
  logic ras_ready;
  logic rc_ready;
  logic rtp_ready;
  logic wr_pre_ready;
  logic ccdmw_ready;
  logic rfc_ready;
  logic unused_fields;

  // Decode the command in the issue stage
  assign act_here = iss_valid && iss_here && (iss_kind == CmdAct);
  assign pre_here = iss_valid && iss_here && (iss_kind == CmdPre);
  assign rd_here  = iss_valid && iss_here && (iss_kind == CmdRd);
  assign wr_here  = iss_valid && iss_here && (iss_kind inside {CmdWr, CmdMwr});
  assign mwr_here = iss_valid && iss_here && (iss_kind == CmdMwr);
  assign ref_here = iss_valid && iss_here && (iss_kind == CmdRefPb);

  // Open row, updated when the command is picked
  assign open_d   = pick_open || (open_q && !pick_close);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      row_q  <= '0;
    end else begin
      open_q <= open_d;
      if (pick_open) begin
        row_q <= pick_row;
      end
    end
  end

  // Count idle clocks of an open bank with nothing queued for it. The count follows the
  // registered state, a clock late, so that the pick stays off this path; a stale close is
  // held off by the bank mask of the pick that changed the state.
  always_comb begin
    if (pending || !open_q || iss_here) begin
      idle_d = cfg_page_idle;
    end else if (idle_q != '0) begin
      idle_d = idle_q - 1'b1;
    end else begin
      idle_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
      close_due_q <= 1'b0;
    end else begin
      idle_q <= idle_d;
      close_due_q <= open_q && !pending && (cfg_page_idle != '0) && (idle_d == '0);
    end
  end

  // Rules of this bank
  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rcd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (act_here),
      .load_value(loads.rcd),
      .ready     (rcd_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rp (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (pre_here),
      .load_value(loads.rp_pb),
      .ready     (rp_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_ras (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (act_here),
      .load_value(loads.ras),
      .ready     (ras_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rc (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (act_here),
      .load_value(loads.rc),
      .ready     (rc_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rtp (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (rd_here),
      .load_value(loads.rtp),
      .ready     (rtp_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_wr_pre (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (wr_here),
      .load_value(loads.wr_pre),
      .ready     (wr_pre_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_ccdmw (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (mwr_here),
      .load_value(loads.ccdmw),
      .ready     (ccdmw_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rfc (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (ref_here),
      .load_value(loads.rfc_pb),
      .ready     (rfc_ready)
  );

  assign ready.act = rp_ready && rc_ready && rfc_ready;
  assign ready.col = rcd_ready;
  assign ready.mwr = ccdmw_ready;
  assign ready.pre = ras_ready && rtp_ready && wr_pre_ready;
  assign ready.refresh = rp_ready && rfc_ready;
  assign bank_open = open_q;
  assign bank_row = row_q;
  assign close_due = close_due_q;

  // Channel rules are kept elsewhere
  assign unused_fields = ^{loads.rp_ab, loads.rrd, loads.faw, loads.ccd, loads.ccd_bl32, loads.rtw,
                           loads.wtr, loads.rfc_ab, loads.pbr2pbr, loads.mrw, loads.mrr, loads.xp,
                           loads.cke, loads.sr, loads.xsr, loads.zqlat, loads.zqcal};

endmodule
