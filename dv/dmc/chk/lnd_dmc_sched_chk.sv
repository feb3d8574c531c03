// Scheduler checker

module lnd_dmc_sched_chk
  import lnd_dmc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input timing_t                        timing,
    input logic                           sched_dfi_cmd_valid,
    input dfi_cmd_t                       sched_dfi_cmd,
    input logic                           sched_queue_issue_valid,
    input q_issue_t                       sched_queue_issue,
    input logic                           sched_seq_req_ack,
    input logic                           sched_maint_req_ack,
    input logic                           seq_sched_req_valid,
    input logic                           maint_sched_req_valid,
    input logic                           seq_sched_hold,
    input logic                           force_active,
    input logic                           force_write,
    input logic     [ ReadQueueDepth-1:0] force_rd,
    input logic     [WriteQueueDepth-1:0] force_wr,
    input logic                           iss_entry,
    input logic                           iss_entry_write
);

  // Rules of the specification's timing table, one bit each
  typedef enum int {
    RuleRcd,
    RuleRpPb,
    RuleRpAb,
    RuleRas,
    RuleRc,
    RuleRrd,
    RuleFaw,
    RuleCcd,
    RuleCcdmw,
    RuleRtw,
    RuleWtr,
    RuleRtp,
    RuleWrPre,
    RuleRfcAb,
    RuleRfcPb,
    RulePbr2pbr,
    RuleMrw,
    RuleMrr,
    RuleXp,
    RuleCke,
    RuleSr,
    RuleXsr,
    RuleZqcal,
    RuleZqlat,
    RuleBankState,
    NumRules
  } rule_e;

  localparam int Never = -(1 << 20);

  int now;
  int act_at[NumBanks];
  int pre_at[NumBanks];
  int rd_at[NumBanks];
  int wr_at[NumBanks];
  int mwr_at[NumBanks];
  int refpb_at[NumBanks];
  int act_window[4];
  int col_at;
  logic col_bl32;
  int rd_any_at;
  int wr_any_at;
  int preall_at;
  int refab_at;
  int refpb_any_at;
  int mrw_at;
  int mrr_at;
  int pdx_at;
  int cke_at;
  int sre_at;
  int srx_at;
  int zqstart_at;
  int zqlatch_at;
  logic open_q[NumBanks];
  logic cke_low_q;
  logic [NumRules-1:0] broken;
  logic dram_cmd;
  logic forced_release;

  function automatic bit too_soon(int last, logic [15:0] need);
    return (now - last) < int'(need);
  endfunction

  // Rules broken by the command of this clock
  always_comb begin
    automatic int bank = int'(sched_dfi_cmd.bank);
    automatic int other_act = Never;
    automatic int last_pre = Never;
    automatic bit all_closed = 1'b1;
    automatic cmd_kind_t kind = sched_dfi_cmd.kind;
    for (int b = 0; b < NumBanks; b++) begin
      all_closed &= !open_q[b];
      last_pre = (pre_at[b] > last_pre) ? pre_at[b] : last_pre;
      if (b != bank) begin
        other_act = (act_at[b] > other_act) ? act_at[b] : other_act;
        other_act = (refpb_at[b] > other_act) ? refpb_at[b] : other_act;
      end
    end
    broken   = '0;
    dram_cmd = sched_dfi_cmd_valid && (kind != CmdDrop);
    if (dram_cmd) begin
      broken[RuleRfcAb] = too_soon(refab_at, 16'(timing.rfc_ab));
      broken[RuleMrw] = too_soon(mrw_at, 16'(timing.mrw));
      broken[RuleMrr] = too_soon(mrr_at, 16'(timing.mrr));
      broken[RuleXp] = too_soon(pdx_at, 16'(timing.xp));
      broken[RuleXsr] = too_soon(srx_at, 16'(timing.xsr));
      broken[RuleZqlat] = too_soon(zqlatch_at, 16'(timing.zqlat));
      case (kind)
        CmdAct: begin
          broken[RuleBankState] = open_q[bank];
          broken[RuleRc] = too_soon(act_at[bank], 16'(timing.rc));
          broken[RuleRpPb] = too_soon(pre_at[bank], 16'(timing.rp_pb));
          broken[RuleRpAb] = too_soon(preall_at, 16'(timing.rp_ab));
          broken[RuleRrd] = too_soon(other_act, 16'(timing.rrd));
          broken[RuleFaw] = too_soon(act_window[3], 16'(timing.faw));
          broken[RuleRfcPb] = too_soon(refpb_at[bank], 16'(timing.rfc_pb));
        end
        CmdRd, CmdWr, CmdMwr: begin
          broken[RuleBankState] = !open_q[bank];
          broken[RuleRcd] = too_soon(act_at[bank], 16'(timing.rcd));
          broken[RuleCcd] = too_soon(col_at, col_bl32 ? {7'd0, timing.ccd, 1'b0} : 16'(timing.ccd));
          if (kind == CmdRd) begin
            broken[RuleWtr] = too_soon(wr_any_at, 16'(timing.wtr));
          end else begin
            broken[RuleRtw] = too_soon(rd_any_at, 16'(timing.rtw));
          end
          if (kind == CmdMwr) begin
            broken[RuleCcdmw] = too_soon(mwr_at[bank], 16'(timing.ccdmw));
          end
        end
        CmdPre, CmdPreAll: begin
          for (int b = 0; b < NumBanks; b++) begin
            if (kind == CmdPreAll || b == bank) begin
              broken[RuleRas] |= too_soon(act_at[b], 16'(timing.ras));
              broken[RuleRtp] |= too_soon(rd_at[b], 16'(timing.rtp));
              broken[RuleWrPre] |= too_soon(wr_at[b], 16'(timing.wr_pre));
            end
          end
        end
        CmdRefPb: begin
          broken[RuleBankState] = open_q[bank];
          broken[RuleRpPb] = too_soon(pre_at[bank], 16'(timing.rp_pb));
          broken[RuleRpAb] = too_soon(preall_at, 16'(timing.rp_ab));
          broken[RulePbr2pbr] = too_soon(refpb_any_at, 16'(timing.pbr2pbr));
        end
        CmdRefAb: begin
          broken[RuleBankState] = !all_closed;
          broken[RuleRpAb] = too_soon(preall_at, 16'(timing.rp_ab));
        end
        CmdMrw, CmdZqStart, CmdSre: begin
          broken[RuleBankState] = !all_closed;
          broken[RuleRpPb] = too_soon(last_pre, 16'(timing.rp_pb));
          broken[RuleRpAb] = too_soon(preall_at, 16'(timing.rp_ab));
        end
        CmdZqLatch: begin
          broken[RuleBankState] = !all_closed;
          broken[RuleRpPb] = too_soon(last_pre, 16'(timing.rp_pb));
          broken[RuleRpAb] = too_soon(preall_at, 16'(timing.rp_ab));
          broken[RuleZqcal] = too_soon(zqstart_at, timing.zqcal);
        end
        CmdMrr: begin
          broken[RuleWtr] = too_soon(wr_any_at, 16'(timing.wtr));
          broken[RuleCcd] = too_soon(col_at, col_bl32 ? {7'd0, timing.ccd, 1'b0} : 16'(timing.ccd));
        end
        CmdSrx: begin
          broken[RuleSr] = too_soon(sre_at, 16'(timing.sr));
        end
        CmdPde: begin
          broken[RuleCke] = too_soon(cke_at, 16'(timing.cke));
        end
        CmdPdx: begin
          broken[RuleCke] = too_soon(cke_at, 16'(timing.cke));
          broken[RuleSr]  = too_soon(sre_at, 16'(timing.sr));
        end
        default: begin
        end
      endcase
    end
  end

  // Command times and bank state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
      for (int b = 0; b < NumBanks; b++) begin
        act_at[b] <= Never;
        pre_at[b] <= Never;
        rd_at[b] <= Never;
        wr_at[b] <= Never;
        mwr_at[b] <= Never;
        refpb_at[b] <= Never;
        open_q[b] <= 1'b0;
      end
      for (int k = 0; k < 4; k++) begin
        act_window[k] <= Never;
      end
      col_at <= Never;
      col_bl32 <= 1'b0;
      rd_any_at <= Never;
      wr_any_at <= Never;
      preall_at <= Never;
      refab_at <= Never;
      refpb_any_at <= Never;
      mrw_at <= Never;
      mrr_at <= Never;
      pdx_at <= Never;
      cke_at <= Never;
      sre_at <= Never;
      srx_at <= Never;
      zqstart_at <= Never;
      zqlatch_at <= Never;
      cke_low_q <= 1'b1;
    end else begin
      automatic int bank = int'(sched_dfi_cmd.bank);
      now <= now + 1;
      if (dram_cmd) begin
        case (sched_dfi_cmd.kind)
          CmdAct: begin
            act_at[bank]  <= now;
            open_q[bank]  <= 1'b1;
            act_window[0] <= now;
            for (int k = 1; k < 4; k++) begin
              act_window[k] <= act_window[k-1];
            end
          end
          CmdRd: begin
            rd_at[bank] <= now;
            rd_any_at <= now;
            col_at <= now;
            col_bl32 <= sched_dfi_cmd.bl32;
          end
          CmdWr, CmdMwr: begin
            wr_at[bank] <= now;
            wr_any_at <= now;
            col_at <= now;
            col_bl32 <= sched_dfi_cmd.bl32;
            if (sched_dfi_cmd.kind == CmdMwr) begin
              mwr_at[bank] <= now;
            end
          end
          CmdPre: begin
            pre_at[bank] <= now;
            open_q[bank] <= 1'b0;
          end
          CmdPreAll: begin
            preall_at <= now;
            for (int b = 0; b < NumBanks; b++) begin
              open_q[b] <= 1'b0;
            end
          end
          CmdRefPb: begin
            refpb_at[bank] <= now;
            refpb_any_at   <= now;
          end
          CmdRefAb: refab_at <= now;
          CmdMrw: mrw_at <= now;
          CmdMrr: begin
            mrr_at <= now;
            rd_any_at <= now;
            col_at <= now;
            col_bl32 <= 1'b0;
          end
          CmdZqStart: zqstart_at <= now;
          CmdZqLatch: zqlatch_at <= now;
          CmdSre: sre_at <= now;
          CmdSrx: srx_at <= now;
          CmdPde: begin
            cke_at <= now;
            cke_low_q <= 1'b1;
          end
          CmdPdx: begin
            cke_at <= now;
            pdx_at <= now;
            cke_low_q <= 1'b0;
          end
          default: begin
          end
        endcase
      end
    end
  end

  function automatic string rule_name(int rule);
    rule_e named = rule_e'(rule);
    return named.name();
  endfunction

  // Every rule of the active set
  for (genvar rule = 0; rule < NumRules; rule++) begin : g_rule
    assert property (@(posedge clk) disable iff (!rst_n) !broken[rule])
    else
      $error(
          "lnd_dmc_sched: %s broken by command kind %0d",
          rule_name(
              rule
          ),
          $sampled(
              sched_dfi_cmd.kind
          )
      );
  end

  // One command a clock, and reports and acknowledges only with it
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      sched_dfi_cmd_valid
  ) && !$isunknown(
      sched_queue_issue_valid
  ))
  else $error("lnd_dmc_sched: command or report valid unknown");
  assert property (@(posedge clk) disable iff (!rst_n) sched_dfi_cmd_valid |-> !$isunknown(
      sched_dfi_cmd
  ))
  else $error("lnd_dmc_sched: command unknown");
  assert property (@(posedge clk) disable iff (!rst_n) sched_queue_issue_valid |->
                   sched_dfi_cmd_valid && (sched_dfi_cmd.kind inside {CmdRd, CmdWr, CmdMwr, CmdDrop}))
  else $error("lnd_dmc_sched: issue report without a column command or drop");
  assert property (@(posedge clk) disable iff (!rst_n) (sched_seq_req_ack || sched_maint_req_ack)
                   |-> sched_dfi_cmd_valid && !(sched_seq_req_ack && sched_maint_req_ack))
  else $error("lnd_dmc_sched: acknowledge without its own command");
  // Only sequencer requests are picked while the sequencer holds the channel
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_dfi_cmd_valid && !sched_seq_req_ack |-> !$past(
      seq_sched_hold
  ))
  else $error("lnd_dmc_sched: command kind %0d picked while held", sched_dfi_cmd.kind);

  assert property (@(posedge clk) disable iff (!rst_n) sched_seq_req_ack |-> seq_sched_req_valid)
  else $error("lnd_dmc_sched: sequencer acknowledged without a request");
  assert property (@(posedge clk) disable iff (!rst_n) sched_maint_req_ack |-> maint_sched_req_valid)
  else $error("lnd_dmc_sched: maintenance acknowledged without a request");

  // Nothing but sequencer requests while CKE is low
  assert property (@(posedge clk) disable iff (!rst_n) dram_cmd && cke_low_q |-> sched_seq_req_ack)
  else $error("lnd_dmc_sched: command kind %0d while CKE is low", $sampled(sched_dfi_cmd.kind));

  // A forced entry keeps its direction until its last command is reported
  assign forced_release = sched_queue_issue_valid && sched_queue_issue.last &&
      (sched_queue_issue.write == force_write) &&
      (force_write ? force_wr[sched_queue_issue.index] : force_rd[sched_queue_issue.index]);

  assert property (@(posedge clk) disable iff (!rst_n) force_active && !forced_release |=>
                   force_active && $stable(
      force_write
  ) && $stable(
      force_rd
  ) && $stable(
      force_wr
  ))
  else $error("lnd_dmc_sched: forced entry dropped before it issued");
  assert property (@(posedge clk) disable iff (!rst_n) force_active && $past(
      force_active, 2
  ) && $past(
      force_active
  ) && $stable(
      force_write
  ) && $past(
      force_write
  ) == force_write && sched_dfi_cmd_valid && iss_entry &&
      (sched_dfi_cmd.kind != CmdDrop) |-> iss_entry_write == force_write)
  else $error("lnd_dmc_sched: queue command against the forced direction");

endmodule
