// Crossbar response queue checker

module lnd_xbar_rsp_queue_chk
  import lnd_pkg::*;
#(
    parameter int Depth = 16,
    localparam int IdxWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slice_xbar_rsp_valid,
    input logic                     xbar_slice_rsp_credit,
    input logic                     queue_arb_valid,
    input rsp_beat_t                queue_arb_beat,
    input logic                     arb_queue_pop,
    input logic                     write_phase,
    input logic      [IdxWidth-1:0] write_idx,
    input logic                     read_phase,
    input logic      [IdxWidth-1:0] read_idx
);

  localparam logic [CountWidth:0] DepthCount = (CountWidth + 1)'(Depth);

  logic [CountWidth:0] held;
  logic [CountWidth:0] credits_q;

  assign held = (write_phase == read_phase)
      ? (CountWidth + 1)'(write_idx) - (CountWidth + 1)'(read_idx)
      : DepthCount - (CountWidth + 1)'(read_idx) + (CountWidth + 1)'(write_idx);

  // Credits as the slice counts them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= DepthCount;
    end else begin
      credits_q <= credits_q - (CountWidth + 1)'(slice_xbar_rsp_valid)
          + (CountWidth + 1)'(xbar_slice_rsp_credit);
    end
  end

  // No overflow or underflow
  assert property (@(posedge clk) disable iff (!rst_n) slice_xbar_rsp_valid |-> held < DepthCount)
  else $error("lnd_xbar_rsp_queue: push into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) arb_queue_pop |-> queue_arb_valid)
  else $error("lnd_xbar_rsp_queue: pop of an empty queue");

  // The slice pushes only with a credit, which may be the one returned this cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_xbar_rsp_valid |-> credits_q + (CountWidth + 1)'(xbar_slice_rsp_credit) != '0)
  else $error("lnd_xbar_rsp_queue: push without a credit");

  // No credit is returned twice
  assert property (@(posedge clk) disable iff (!rst_n)
      credits_q + held + (CountWidth + 1)'(xbar_slice_rsp_credit) == DepthCount)
  else $error("lnd_xbar_rsp_queue: credits and held beats do not add up to the depth");

  // One credit per beat that left, a cycle later
  assert property (@(posedge clk) disable iff (!rst_n) xbar_slice_rsp_credit == $past(
      arb_queue_pop
  ))
  else $error("lnd_xbar_rsp_queue: credit without a beat leaving");

  // The head beat stays until it is popped
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_arb_valid && !arb_queue_pop |=> queue_arb_valid && $stable(
      queue_arb_beat
  ))
  else $error("lnd_xbar_rsp_queue: head beat changed before it left");

endmodule
