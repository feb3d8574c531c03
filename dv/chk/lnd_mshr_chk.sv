// MSHR checker

module lnd_mshr_chk
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic          [      NumMshrs-1:0] entry_valid,
    input line_addr_t    [      NumMshrs-1:0] entry_line_addr,
    input logic          [      NumMshrs-1:0] entry_open,
    input logic          [      NumMshrs-1:0] entry_install_req,
    input logic          [      NumMshrs-1:0] entry_replay_req,
    input mshr_target_t  [      NumMshrs-1:0] entry_head,
    input logic          [      NumMshrs-1:0] entry_last,
    input logic          [      NumMshrs-1:0] lookup_hit,
    input logic          [MshrCountWidth-1:0] free_count,
    input logic                               op_valid_s2,
    input mshr_op_t                           op_s2,
    input logic                               install_valid,
    input mshr_install_t                      install,
    input logic                               replay_valid,
    input mshr_replay_t                       replay,
    input logic                               ar_valid,
    input logic                               ar_ready,
    input line_addr_t                         ar_addr,
    input mshr_idx_t                          ar_id,
    input logic                               r_valid,
    input mshr_idx_t                          r_id
);

  logic duplicate_line;

  // Two live MSHRs for one line
  always_comb begin
    duplicate_line = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      for (int j = i + 1; j < NumMshrs; j++) begin
        if (entry_valid[i] && entry_valid[j] && (entry_line_addr[i] == entry_line_addr[j])) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  // At most one MSHR per line
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_line)
  else $error("lnd_mshr: two MSHRs for one line");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_hit))
  else $error("lnd_mshr: lookup matches two MSHRs");

  // Free count matches the entries
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count == MshrCountWidth'(NumMshrs - $countones(
      entry_valid
  )))
  else $error("lnd_mshr: free count out of step");

  // Updates go to entries in the right state
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op == MshrOpAlloc)) |-> !entry_valid[op_s2.idx])
  else $error("lnd_mshr: allocation of a live MSHR");
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op == MshrOpMerge)) |-> entry_open[op_s2.idx])
  else $error("lnd_mshr: merge into an MSHR that issued its install");
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op inside {MshrOpInstalled, MshrOpInstallAck, MshrOpPop, MshrOpRearm,
                                        MshrOpRetry})) |-> entry_valid[op_s2.idx])
  else $error("lnd_mshr: update of a free MSHR");

  // Offered slots stay offerable until taken
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> entry_install_req[install.idx])
  else $error("lnd_mshr: install offered for an MSHR not ready");
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> entry_replay_req[replay.idx])
  else $error("lnd_mshr: replay offered for an MSHR not replaying");

  // A held replay offer still names the head target, and the last one only when it is
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |->
      ((replay.target == entry_head[replay.idx]) && (replay.last == entry_last[replay.idx])))
  else $error("lnd_mshr: replay offer out of step with its target list");

  // Fill read handshake
  assert property (@(posedge clk) disable iff (!rst_n) (ar_valid && !ar_ready) |=>
      (ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_id
  )))
  else $error("lnd_mshr: AR dropped or changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> entry_valid[r_id])
  else $error("lnd_mshr: fill data for a free MSHR");

endmodule
