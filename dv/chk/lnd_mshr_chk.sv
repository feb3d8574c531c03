// MSHR checker

module lnd_mshr_chk
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic          [      NumMshrs-1:0] entry_valid,
    input logic          [      NumMshrs-1:0] entry_busy,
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
    input logic                               install_take,
    input way_idx_t      [      NumMshrs-1:0] entry_way,
    input logic                               replay_valid,
    input mshr_replay_t                       replay,
    input logic                               replay_offer_valid,
    input logic                               replay_take,
    input logic          [      NumPorts-1:0] credit_ok,
    input logic                               ar_valid,
    input logic                               ar_ready,
    input line_addr_t                         ar_addr,
    input mshr_idx_t                          ar_id,
    input logic                               r_valid,
    input mshr_idx_t                          r_id,
    input logic          [      NumMshrs-1:0] entry_fill_err,
    input logic                               ack_valid,
    input mshr_ack_t                          ack,
    input logic                               ack_take
);

  localparam int CountWidth = TargetCountWidth + 1;

  typedef logic [CountWidth-1:0] count_t;

  logic                     duplicate_line;
  logic      [NumMshrs-1:0] servable;
  logic                     offer_servable;
  logic      [NumMshrs-1:0] servable_q;
  logic                     offer_kept_q;
  mshr_idx_t                offer_idx_q;
  logic                     new_offer;
  logic                     alloc_line_live;
  logic      [NumMshrs-1:0] install_taken_q;
  count_t    [NumMshrs-1:0] unhanded_q;
  count_t    [NumMshrs-1:0] owed_q;
  logic      [NumMshrs-1:0] ack_phase;

  // Head targets that can be served now
  function automatic logic can_serve(mshr_target_t target, logic [NumPorts-1:0] credit);
    return target.write || target.prefill || credit[target.port];
  endfunction

  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      servable[i] = entry_replay_req[i] && can_serve(entry_head[i], credit_ok);
    end
    offer_servable = can_serve(replay.target, credit_ok);
  end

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

  // Live MSHR of the line an allocation names
  always_comb begin
    alloc_line_live = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (entry_valid[i] && (entry_line_addr[i] == op_s2.line_addr)) begin
        alloc_line_live = 1'b1;
      end
    end
  end

  // Note each install slot taken until the MSHR is allocated or re-armed again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_taken_q <= '0;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        if (op_valid_s2 && (op_s2.idx == mshr_idx_t'(i)) &&
            (op_s2.op inside {MshrOpAlloc, MshrOpRearm})) begin
          install_taken_q[i] <= 1'b0;
        end else if (install_take && (install.idx == mshr_idx_t'(i))) begin
          install_taken_q[i] <= 1'b1;
        end
      end
    end
  end

  // Count the write targets of each MSHR not yet handed over or replayed, and the
  // acknowledgements it owes for those handed over at its install
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unhanded_q <= '0;
      owed_q     <= '0;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        count_t unhanded;
        count_t owed;
        unhanded = unhanded_q[i];
        owed = owed_q[i];
        if (op_valid_s2 && (op_s2.idx == mshr_idx_t'(i))) begin
          case (op_s2.op)
            MshrOpAlloc: unhanded = count_t'(op_s2.target.write);
            MshrOpMerge: unhanded = unhanded + count_t'(op_s2.target.write);
            MshrOpInstalled, MshrOpInstallAck: begin
              owed = owed + unhanded;
              unhanded = '0;
            end
            MshrOpPop: unhanded = unhanded - count_t'(entry_head[i].write);
            default: ;
          endcase
        end
        if (ack_take && (ack.idx == mshr_idx_t'(i))) begin
          owed = owed - 1'b1;
        end
        unhanded_q[i] <= unhanded;
        owed_q[i] <= owed;
      end
    end
  end

  assign ack_phase = entry_busy & ~entry_valid;

  // At most one MSHR per line
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate_line)
  else $error("lnd_mshr: two MSHRs for one line");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_hit))
  else $error("lnd_mshr: lookup matches two MSHRs");

  // Free count matches the entries
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count == MshrCountWidth'(NumMshrs - $countones(
      entry_busy
  )))
  else $error("lnd_mshr: free count out of step");

  // Updates go to entries in the right state
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op == MshrOpAlloc)) |-> !entry_busy[op_s2.idx])
  else $error("lnd_mshr: allocation of a live MSHR");
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op == MshrOpAlloc)) |-> !alloc_line_live)
  else $error("lnd_mshr: second MSHR allocated for a line");
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op == MshrOpMerge)) |-> entry_open[op_s2.idx])
  else $error("lnd_mshr: merge into an MSHR that issued its install");

  // No merge and no second install once the install slot has been taken
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op == MshrOpMerge)) |-> !install_taken_q[op_s2.idx])
  else $error("lnd_mshr: merge after the install slot was taken");
  assert property (@(posedge clk) disable iff (!rst_n)
      install_take |-> (install_valid && !install_taken_q[install.idx]))
  else $error("lnd_mshr: install slot taken twice for one fill");
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid |-> ((install.line_addr == entry_line_addr[install.idx]) &&
      (install.way == entry_way[install.idx])))
  else $error("lnd_mshr: install offer names another line or way");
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

  // Remember the last cycle's offer and the entries that could be served then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      servable_q   <= '0;
      offer_kept_q <= 1'b0;
      offer_idx_q  <= '0;
    end else begin
      servable_q   <= servable;
      offer_kept_q <= replay_valid && offer_servable && !replay_take;
      offer_idx_q  <= replay.idx;
    end
  end

  assign new_offer = replay_valid && !(offer_kept_q && (offer_idx_q == replay.idx));

  // A new offer names an entry that could be served when it was picked
  assert property (@(posedge clk) disable iff (!rst_n) new_offer |-> servable_q[replay.idx])
  else $error("lnd_mshr: replay offer picked for an entry that could not be served");

  // A read replay is offered and taken only while its port has response credit
  assert property (@(posedge clk) disable iff (!rst_n) replay_take |-> replay_offer_valid)
  else $error("lnd_mshr: replay taken while none is offered");
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_offer_valid |-> (replay_valid && offer_servable))
  else $error("lnd_mshr: read replay offered without response credit");
  assert property (@(posedge clk) disable iff (!rst_n) replay_take |-> offer_servable)
  else $error("lnd_mshr: read replay taken without response credit");

  // An offer that lost its credit makes way for another entry in the next cycle, and an entry
  // that can be served is offered within a cycle
  assert property (@(posedge clk) disable iff (!rst_n) (replay_valid && !offer_servable) |=>
      !(replay_valid && (replay.idx == offer_idx_q)))
  else $error("lnd_mshr: replay offer without credit not withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) (!replay_offer_valid && (|servable)) |=>
      replay_valid)
  else $error("lnd_mshr: an entry that can be served is not offered");

  // Every write target handed over at the install is acknowledged exactly once, before its
  // MSHR frees
  assert property (@(posedge clk) disable iff (!rst_n) ack_take |-> (owed_q[ack.idx] != '0))
  else $error("lnd_mshr: acknowledgement sent that no install handed over");
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> entry_busy[ack.idx])
  else $error("lnd_mshr: acknowledgement offered for a free MSHR");
  for (genvar i = 0; i < NumMshrs; i++) begin : g_owed
    assert property (@(posedge clk) disable iff (!rst_n) !entry_busy[i] |-> (owed_q[i] == '0))
    else $error("lnd_mshr: MSHR %0d freed with acknowledgements owed", i);
  end

  // A write target takes a replay slot only after a failed fill, and never once handed over
  assert property (@(posedge clk) disable iff (!rst_n) (replay_take && replay.target.write) |->
      (entry_fill_err[replay.idx] && (unhanded_q[replay.idx] != '0)))
  else $error("lnd_mshr: replay slot for a write target that is acknowledged at the install");

  // An MSHR that only owes acknowledgements takes no update
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid_s2 && (op_s2.op != MshrOpNone)) |-> !ack_phase[op_s2.idx])
  else $error("lnd_mshr: update of an MSHR that only owes acknowledgements");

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
