// Scheduler channel timers

module lnd_dmc_sched_chan
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  timer_loads_t loads,
    input  logic         iss_valid,
    input  cmd_kind_t    iss_kind,
    input  logic         iss_bl32,
    output chan_ready_t  ready
);

  logic is_act;
  logic is_refpb;
  logic is_col;
  logic is_rd;
  logic is_mrr;
  logic is_wr;
  logic any_load;
  timer_t any_value;
  logic [1:0] faw_slot_q;
  logic [FawWindow-1:0] faw_ready;
  logic rrd_ready;
  logic ccd_ready;
  logic ccd_bl32_ready;
  logic rtw_ready;
  logic wtr_ready;
  logic rp_ab_ready;
  logic pbr2pbr_ready;
  logic any_ready;
  logic cke_ready;
  logic sr_ready;
  logic zqcal_ready;
  logic unused_fields;

  // Decode the command in the issue stage
  assign is_act = iss_valid && (iss_kind == CmdAct);
  assign is_refpb = iss_valid && (iss_kind == CmdRefPb);
  assign is_rd = iss_valid && (iss_kind == CmdRd);
  assign is_mrr = iss_valid && (iss_kind == CmdMrr);
  assign is_wr = iss_valid && (iss_kind inside {CmdWr, CmdMwr});
  assign is_col = is_rd || is_wr;

  // MRR moves a BL16 burst on the data bus, so it keeps the column and turnaround rules of a read

  // Commands that hold off every later command share one timer. Nothing issues while it runs,
  // so it never needs to keep the longer of two loads.
  always_comb begin
    any_load  = iss_valid;
    any_value = '0;
    case (iss_kind)
      CmdRefAb: any_value = loads.rfc_ab;
      CmdMrw: any_value = loads.mrw;
      CmdMrr: any_value = loads.mrr;
      CmdPdx: any_value = loads.xp;
      CmdSrx: any_value = loads.xsr;
      CmdZqLatch: any_value = loads.zqlat;
      CmdNop, CmdAct, CmdRd, CmdWr, CmdMwr, CmdPre, CmdPreAll, CmdRefPb, CmdZqStart, CmdSre, CmdPde,
          CmdDrop:
      any_load = 1'b0;
      default: any_load = 1'b0;
    endcase
  end

  // Activate window, one timer per activate of the last four
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_slot_q <= '0;
    end else if (is_act) begin
      faw_slot_q <= faw_slot_q + 1'b1;
    end
  end

  for (genvar slot = 0; slot < FawWindow; slot++) begin : g_faw
    localparam logic [1:0] Slot = slot;

    lnd_dmc_sched_timer #(
        .Width(TimerWidth)
    ) u_faw (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (is_act && (faw_slot_q == Slot)),
        .load_value(loads.faw),
        .ready     (faw_ready[slot])
    );
  end

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rrd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (is_act || is_refpb),
      .load_value(loads.rrd),
      .ready     (rrd_ready)
  );

  // Column spacing, twice CCD after a BL32 command
  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_ccd (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      ((is_col && !iss_bl32) || is_mrr),
      .load_value(loads.ccd),
      .ready     (ccd_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth + 1)
  ) u_ccd_bl32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (is_col && iss_bl32),
      .load_value(loads.ccd_bl32),
      .ready     (ccd_bl32_ready)
  );

  // Turnarounds
  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rtw (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (is_rd || is_mrr),
      .load_value(loads.rtw),
      .ready     (rtw_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_wtr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (is_wr),
      .load_value(loads.wtr),
      .ready     (wtr_ready)
  );

  // Precharge all and refresh
  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_rp_ab (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (iss_valid && (iss_kind == CmdPreAll)),
      .load_value(loads.rp_ab),
      .ready     (rp_ab_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_pbr2pbr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (is_refpb),
      .load_value(loads.pbr2pbr),
      .ready     (pbr2pbr_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_any (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (any_load),
      .load_value(any_value),
      .ready     (any_ready)
  );

  // Power and calibration
  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_cke (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (iss_valid && (iss_kind inside {CmdPde, CmdPdx})),
      .load_value(loads.cke),
      .ready     (cke_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(TimerWidth)
  ) u_sr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (iss_valid && (iss_kind == CmdSre)),
      .load_value(loads.sr),
      .ready     (sr_ready)
  );

  lnd_dmc_sched_timer #(
      .Width(LongTimerWidth)
  ) u_zqcal (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (iss_valid && (iss_kind == CmdZqStart)),
      .load_value(loads.zqcal),
      .ready     (zqcal_ready)
  );

  assign ready.act = rrd_ready && faw_ready[faw_slot_q] && rp_ab_ready;
  assign ready.rd = ccd_ready && ccd_bl32_ready && wtr_ready;
  assign ready.wr = ccd_ready && ccd_bl32_ready && rtw_ready;
  assign ready.mrr = ccd_ready && ccd_bl32_ready && wtr_ready;
  assign ready.refpb = pbr2pbr_ready && rp_ab_ready;
  assign ready.refab = rp_ab_ready;
  assign ready.any = any_ready;
  assign ready.zqlatch = zqcal_ready;
  assign ready.srx = sr_ready;
  assign ready.pde = cke_ready;
  assign ready.pdx = cke_ready && sr_ready;

  // Bank rules are kept elsewhere
  assign unused_fields = ^{loads.rcd, loads.rp_pb, loads.ras, loads.rc, loads.rtp, loads.wr_pre,
                           loads.ccdmw, loads.rfc_pb};

endmodule
