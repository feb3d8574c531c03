// Scheduler readiness of sequencer and maintenance requests and of idle closes

module lnd_dmc_sched_req
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       seq_valid,
    input  mnt_req_t                   seq_req,
    input  logic                       maint_valid,
    input  mnt_req_t                   maint_req,
    input  logic        [NumBanks-1:0] bank_open,
    input  bank_ready_t [NumBanks-1:0] bank_ready,
    input  chan_ready_t                chan_ready,
    input  logic        [NumBanks-1:0] close_due,
    output logic                       seq_ok,
    output logic                       maint_ok,
    output cmd_kind_t                  maint_kind,
    output logic                       maint_final,
    output logic                       maint_late,
    output logic        [NumBanks-1:0] close_ok
);

  localparam int MaintWaitWidth = 8;

  logic [NumBanks-1:0] pre_ready;
  logic [NumBanks-1:0] refresh_ready;
  logic all_closed;
  logic all_pre;
  logic maint_open;
  logic maint_needs_all;
  cmd_kind_t maint_kind_d;
  logic seq_ok_q;
  logic maint_ok_q;
  cmd_kind_t maint_kind_q;
  logic maint_final_q;
  logic [MaintWaitWidth-1:0] maint_wait_q;
  logic maint_late_q;
  logic [NumBanks-1:0] close_ok_q;
  logic unused_fields;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      pre_ready[bank] = bank_ready[bank].pre;
      refresh_ready[bank] = bank_ready[bank].refresh;
    end
  end

  assign all_closed = (bank_open == '0);
  assign all_pre = &pre_ready;

  // Timing and bank state a command needs
  function automatic logic cmd_ok(cmd_kind_t kind, bank_t bank);
    logic ok;
    case (kind)
      CmdPreAll: ok = all_pre;
      CmdPre: ok = pre_ready[bank];
      CmdRefAb: ok = all_closed && chan_ready.refab && (&refresh_ready);
      CmdRefPb: ok = !bank_open[bank] && refresh_ready[bank] && chan_ready.refpb;
      CmdMrw, CmdZqStart, CmdSre: ok = all_closed && chan_ready.refab && (&refresh_ready);
      CmdZqLatch: ok = all_closed && chan_ready.refab && (&refresh_ready) && chan_ready.zqlatch;
      CmdMrr: ok = chan_ready.mrr;
      CmdSrx: ok = chan_ready.srx;
      CmdPde: ok = chan_ready.pde;
      CmdPdx: ok = chan_ready.pdx;
      CmdNop, CmdAct, CmdRd, CmdWr, CmdMwr, CmdDrop: ok = 1'b0;
      default: ok = 1'b0;
    endcase
    return ok && chan_ready.any;
  endfunction

  // Close what a maintenance command needs first
  assign maint_open = bank_open[maint_req.bank];
  assign maint_needs_all = maint_req.kind inside {CmdRefAb, CmdMrw, CmdZqStart, CmdZqLatch, CmdSre};

  always_comb begin
    maint_kind_d = maint_req.kind;
    if (maint_req.kind == CmdRefPb && maint_open) begin
      maint_kind_d = CmdPre;
    end else if (maint_needs_all && !all_closed) begin
      maint_kind_d = CmdPreAll;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ok_q <= 1'b0;
      maint_ok_q <= 1'b0;
      maint_kind_q <= CmdNop;
      maint_final_q <= 1'b0;
      close_ok_q <= '0;
    end else begin
      seq_ok_q <= seq_valid && cmd_ok(seq_req.kind, seq_req.bank);
      maint_ok_q <= maint_valid && cmd_ok(maint_kind_d, maint_req.bank);
      maint_kind_q <= maint_kind_d;
      maint_final_q <= (maint_kind_d == maint_req.kind);
      close_ok_q <= close_due & pre_ready & {NumBanks{chan_ready.any}};
    end
  end

  // A normal request that has waited long goes ahead of queue work
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_wait_q <= '0;
      maint_late_q <= 1'b0;
    end else if (!maint_valid) begin
      maint_wait_q <= '0;
      maint_late_q <= 1'b0;
    end else if (maint_wait_q != '1) begin
      maint_wait_q <= maint_wait_q + 1'b1;
    end else begin
      maint_late_q <= 1'b1;
    end
  end

  assign seq_ok = seq_ok_q;
  assign maint_late = maint_late_q;
  assign maint_ok = maint_ok_q;
  assign maint_kind = maint_kind_q;
  assign maint_final = maint_final_q;
  assign close_ok = close_ok_q;

  // Operands go straight to the pick
  assign unused_fields = ^{seq_req.ma, seq_req.op, seq_req.force_issue, maint_req.ma, maint_req.op,
                           maint_req.force_issue, chan_ready.act, chan_ready.rd, chan_ready.wr};

endmodule
