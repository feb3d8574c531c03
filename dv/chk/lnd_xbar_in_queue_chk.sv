// Crossbar input queue checker

module lnd_xbar_in_queue_chk
  import lnd_pkg::*;
#(
    parameter int Depth = 16,
    localparam int IdxWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       link_queue_reserve,
    input logic                       queue_link_space,
    input logic                       link_queue_push,
    input logic                       xbar_slice_req_valid,
    input line_req_t                  xbar_slice_req,
    input logic                       slice_xbar_req_issue,
    input logic                       slice_xbar_req_commit,
    input logic                       slice_xbar_req_rewind,
    input logic                       write_phase,
    input logic      [  IdxWidth-1:0] write_idx,
    input logic                       issue_phase,
    input logic      [  IdxWidth-1:0] issue_idx,
    input logic                       commit_phase,
    input logic      [  IdxWidth-1:0] commit_idx,
    input logic      [CountWidth-1:0] reserved
);

  localparam logic [CountWidth:0] DepthCount = (CountWidth + 1)'(Depth);

  logic [CountWidth:0] held;
  logic [CountWidth:0] issued;

  // Entries between two pointers
  function automatic logic [CountWidth:0] span(logic from_phase, logic [IdxWidth-1:0] from_idx,
                                               logic to_phase, logic [IdxWidth-1:0] to_idx);
    if (from_phase == to_phase) begin
      return (CountWidth + 1)'(to_idx) - (CountWidth + 1)'(from_idx);
    end
    return DepthCount - (CountWidth + 1)'(from_idx) + (CountWidth + 1)'(to_idx);
  endfunction

  assign held   = span(commit_phase, commit_idx, write_phase, write_idx);
  assign issued = span(commit_phase, commit_idx, issue_phase, issue_idx);

  // Pointers stay in order and in range
  assert property (@(posedge clk) disable iff (!rst_n) held <= DepthCount)
  else $error("lnd_xbar_in_queue: more entries held than the depth");
  assert property (@(posedge clk) disable iff (!rst_n) issued <= held)
  else $error("lnd_xbar_in_queue: issue pointer beyond the write pointer");

  // Link reservations cover every held entry and the flit in the link register
  assert property (@(posedge clk) disable iff (!rst_n)
      (CountWidth + 1)'(reserved) == held + (CountWidth + 1)'(link_queue_push))
  else $error("lnd_xbar_in_queue: reservations differ from held and arriving entries");
  assert property (@(posedge clk) disable iff (!rst_n) link_queue_reserve |-> queue_link_space)
  else $error("lnd_xbar_in_queue: reservation without space");

  // No overflow
  assert property (@(posedge clk) disable iff (!rst_n) link_queue_push |-> held < DepthCount)
  else $error("lnd_xbar_in_queue: push into a full queue");

  // Issue only a presented entry; commit and rewind only issued ones
  assert property (@(posedge clk) disable iff (!rst_n) slice_xbar_req_issue |-> xbar_slice_req_valid)
  else $error("lnd_xbar_in_queue: issue without a valid entry");
  assert property (@(posedge clk) disable iff (!rst_n) slice_xbar_req_commit |-> issued != '0)
  else $error("lnd_xbar_in_queue: commit without an issued entry");
  assert property (@(posedge clk) disable iff (!rst_n) slice_xbar_req_rewind |-> issued != '0)
  else $error("lnd_xbar_in_queue: rewind without an issued entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slice_xbar_req_commit && slice_xbar_req_rewind))
  else $error("lnd_xbar_in_queue: commit and rewind in one cycle");

  // A presented entry stays until it is issued or the queue rewinds
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_slice_req_valid && !slice_xbar_req_issue && !slice_xbar_req_rewind
      |=> xbar_slice_req_valid && $stable(
      xbar_slice_req
  ))
  else $error("lnd_xbar_in_queue: presented entry changed before issue");

  // After a rewind the oldest held entry is presented
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_xbar_req_rewind |=> issue_phase == commit_phase && issue_idx == commit_idx)
  else $error("lnd_xbar_in_queue: rewind did not return to the oldest entry");

endmodule
