// DRAM controller maintenance unit checker

module lnd_dmc_maint_chk
  import lnd_dmc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input seq_state_t                seq_state,
    input logic                      cfg_refresh_all_bank,
    input logic                      maint_sched_req_valid,
    input mnt_req_t                  maint_sched_req,
    input logic                      sched_maint_req_ack,
    input logic       [NumBanks-1:0] sched_maint_bank_pending,
    input logic                      sched_maint_busy,
    input logic       [         7:0] maint_seq_debt
);

  logic signed [7:0] debt;
  logic is_refresh;
  bank_t next_bank_q;
  logic signed [7:0] debt_q;
  logic [NumBanks-1:0] bank_pending_q;
  logic busy_q;
  seq_state_t state_q;

  assign debt = signed'(maint_seq_debt);
  assign is_refresh = (maint_sched_req.kind == CmdRefPb) || (maint_sched_req.kind == CmdRefAb);

  // Banks in order for per-bank refresh
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_bank_q <= '0;
    end else if (maint_sched_req_valid && sched_maint_req_ack &&
                 maint_sched_req.kind == CmdRefPb) begin
      next_bank_q <= next_bank_q + 1'b1;
    end
  end

  // Inputs of the clock before, which the raise decision saw
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q         <= '0;
      bank_pending_q <= '0;
      busy_q         <= 1'b0;
      state_q        <= SeqReset;
    end else begin
      debt_q         <= debt;
      bank_pending_q <= sched_maint_bank_pending;
      busy_q         <= sched_maint_busy;
      state_q        <= seq_state;
    end
  end

  // Debt inside eight intervals either way
  assert property (@(posedge clk) disable iff (!rst_n) debt >= -8'sd64 && debt <= 8'sd64)
  else $error("lnd_dmc_maint: refresh debt %0d outside -64..+64", debt);

  // Requests held with a stable payload until acknowledged, except that a waiting request becomes
  // forced once the debt reaches +48 and is withdrawn once the state leaves Normal
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_sched_req_valid && !sched_maint_req_ack && seq_state == SeqNormal |=>
      maint_sched_req_valid && $stable(
      {maint_sched_req.kind, maint_sched_req.bank, maint_sched_req.ma, maint_sched_req.op}
  ) && (maint_sched_req.force_issue || !$past(
      maint_sched_req.force_issue
  )))
  else $error("lnd_dmc_maint: request dropped or changed before its acknowledge");
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_sched_req_valid && !sched_maint_req_ack && seq_state == SeqNormal &&
      debt >= 8'sd48 |=> maint_sched_req.force_issue)
  else $error("lnd_dmc_maint: waiting request not forced at debt +48");
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_sched_req_valid && !sched_maint_req_ack && seq_state != SeqNormal |=>
      !maint_sched_req_valid)
  else $error("lnd_dmc_maint: request kept outside Normal");
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_maint_req_ack |-> maint_sched_req_valid)
  else $error("lnd_dmc_maint: acknowledge without a request");

  // Requests raised only in Normal
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) |-> state_q == SeqNormal)
  else $error("lnd_dmc_maint: request raised outside Normal");

  // Refresh kind, force, postponement and pull-in limits at the raise
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) && is_refresh |-> maint_sched_req.force_issue == (debt_q >= 8'sd48))
  else $error("lnd_dmc_maint: refresh force does not match the debt");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) && !is_refresh |-> !maint_sched_req.force_issue)
  else $error("lnd_dmc_maint: forced request that is not a refresh");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) && is_refresh |-> (maint_sched_req.kind == CmdRefAb) == cfg_refresh_all_bank)
  else $error("lnd_dmc_maint: refresh kind does not match CONFIG");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) && is_refresh |-> debt_q > -8'sd56)
  else $error("lnd_dmc_maint: refresh pulled in below -56");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) && (maint_sched_req.kind == CmdRefPb) |-> maint_sched_req.bank == next_bank_q)
  else $error("lnd_dmc_maint: per-bank refresh out of bank order");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) && (maint_sched_req.kind == CmdRefPb) &&
      !maint_sched_req.force_issue |-> !bank_pending_q[maint_sched_req.bank])
  else $error("lnd_dmc_maint: per-bank refresh not postponed while its bank has work");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      maint_sched_req_valid
  ) && (maint_sched_req.kind == CmdRefAb) && !maint_sched_req.force_issue |-> !busy_q)
  else $error("lnd_dmc_maint: all-bank refresh not postponed while the channel has work");

endmodule
