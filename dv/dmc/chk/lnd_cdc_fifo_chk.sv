// Asynchronous FIFO checker

// verilator lint_off SYNCASYNCNET
// The assertions sample the asynchronous resets as their disable condition.
module lnd_cdc_fifo_chk #(
    parameter int Width = 8,
    parameter int Depth = 4,
    parameter int PtrWidth = $clog2(Depth) + 1
) (
    input logic                wr_clk,
    input logic                wr_rst_n,
    input logic                wr_open,
    input logic                wr_valid,
    input logic                wr_ready,
    input logic [   Width-1:0] wr_data,
    input logic                rd_clk,
    input logic                rd_rst_n,
    input logic                rd_open,
    input logic                rd_valid,
    input logic                rd_ready,
    input logic [   Width-1:0] rd_data,
    input logic [PtrWidth-1:0] wr_ptr_q,
    input logic [PtrWidth-1:0] wr_gray_q,
    input logic [PtrWidth-1:0] rd_ptr_q,
    input logic [PtrWidth-1:0] rd_gray_q
);

  logic [PtrWidth-1:0] fill;
  logic wr_push;
  logic rd_pop;

  assign fill = wr_ptr_q - rd_ptr_q;
  assign wr_push = wr_valid && wr_ready;
  assign rd_pop = rd_valid && rd_ready;

  // Clears counted as they happen. A side's crossing flops hold their power-up values until
  // its first clear, so the checks below start from there, and a clear can begin and end
  // between two edges of the side's clock when its own reset cuts it short.
  int   wr_clears = 0;
  int   rd_clears = 0;
  logic wr_cleared;
  logic rd_cleared;
  always @(negedge wr_rst_n) wr_clears++;
  always @(negedge rd_rst_n) rd_clears++;
  assign wr_cleared = (wr_clears != 0);
  assign rd_cleared = (rd_clears != 0);

  // Writer holds its offer until taken or its side closes
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      wr_valid && !wr_ready && wr_open |=> !wr_open || (wr_valid && $stable(
      wr_data
  )))
  else $error("lnd_cdc_fifo: write offer changed before it was taken");

  // Read head holds until taken or its side closes
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_valid && !rd_ready |=> !rd_open || (rd_valid && $stable(
      rd_data
  )))
  else $error("lnd_cdc_fifo: read head changed before it was taken");

  // A closed side neither pushes nor pops
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !wr_open |-> !wr_ready)
  else $error("lnd_cdc_fifo: ready while the write side is closed");
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !rd_open |-> !rd_valid)
  else $error("lnd_cdc_fifo: valid while the read side is closed");

  // A side opens only after its first clear
  assert property (@(posedge wr_clk) wr_open |-> wr_cleared)
  else $error("lnd_cdc_fifo: write side open before its crossing was ever cleared");
  assert property (@(posedge rd_clk) rd_open |-> rd_cleared)
  else $error("lnd_cdc_fifo: read side open before its crossing was ever cleared");

  // Gray pointers move by one bit and agree with the binary ones, between clears
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared) wr_clears == $past(
      wr_clears
  ) |-> $onehot0(
      wr_gray_q ^ $past(wr_gray_q)
  ) && (wr_gray_q == (wr_ptr_q ^ (wr_ptr_q >> 1))))
  else $error("lnd_cdc_fifo: write pointer moved by more than one Gray step");
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_cleared) rd_clears == $past(
      rd_clears
  ) |-> $onehot0(
      rd_gray_q ^ $past(rd_gray_q)
  ) && (rd_gray_q == (rd_ptr_q ^ (rd_ptr_q >> 1))))
  else $error("lnd_cdc_fifo: read pointer moved by more than one Gray step");

  // Pointers change only by a push or pop of an open side, or by a clear while the other side
  // is closed
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared) wr_clears == $past(
      wr_clears
  ) && wr_gray_q != $past(
      wr_gray_q
  ) |-> $past(
      wr_push
  ))
  else $error("lnd_cdc_fifo: write pointer changed without a push");
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_cleared) rd_clears == $past(
      rd_clears
  ) && rd_gray_q != $past(
      rd_gray_q
  ) |-> $past(
      rd_pop
  ))
  else $error("lnd_cdc_fifo: read pointer changed without a pop");
  always @(negedge wr_rst_n) begin
    if (rd_open) begin
      $error("lnd_cdc_fifo: write side cleared while the read side is open");
    end
  end
  always @(negedge rd_rst_n) begin
    if (wr_open) begin
      $error("lnd_cdc_fifo: read side cleared while the write side is open");
    end
  end

  // Never more entries than the depth, seen from either side once a side has opened after both
  // were cleared. While both are closed one of them can still hold its pointers from before.
  assert property (@(posedge wr_clk)
      disable iff (!wr_rst_n || !rd_rst_n || !wr_cleared || !rd_cleared || (!wr_open && !rd_open))
      fill <= PtrWidth'(Depth))
  else $error("lnd_cdc_fifo: more entries than the depth");
  assert property (@(posedge rd_clk)
      disable iff (!wr_rst_n || !rd_rst_n || !wr_cleared || !rd_cleared || (!wr_open && !rd_open))
      fill <= PtrWidth'(Depth))
  else $error("lnd_cdc_fifo: more entries than the depth");

  // Each side's handshake moves only at its own clock edge. It may fall between edges only as
  // the side closes, which its own domain's reset does at once.
  realtime wr_edge_time = 0.0;
  realtime rd_edge_time = 0.0;
  always @(posedge wr_clk) wr_edge_time = $realtime;
  always @(posedge rd_clk) rd_edge_time = $realtime;
  always @(wr_ready) begin
    if (wr_rst_n && wr_cleared && $realtime != wr_edge_time && (wr_ready || wr_open)) begin
      $error("lnd_cdc_fifo: write ready moved between write clock edges");
    end
  end
  always @(rd_valid) begin
    if (rd_rst_n && rd_cleared && $realtime != rd_edge_time && (rd_valid || rd_open)) begin
      $error("lnd_cdc_fifo: read valid moved between read clock edges");
    end
  end

  // Reset seen at a clock edge. From a random start state the reset net can begin low, and
  // then the flops reset only at the first edge, not at time zero.
  logic wr_reset_seen_q = 1'b0;
  logic rd_reset_seen_q = 1'b0;
  always @(posedge wr_clk) wr_reset_seen_q <= !wr_rst_n;
  always @(posedge rd_clk) rd_reset_seen_q <= !rd_rst_n;

  // Nothing offered or taken in reset
  assert property (@(posedge wr_clk) !wr_rst_n && wr_reset_seen_q |-> !wr_ready)
  else $error("lnd_cdc_fifo: ready in reset");
  assert property (@(posedge rd_clk) !rd_rst_n && rd_reset_seen_q |-> !rd_valid)
  else $error("lnd_cdc_fifo: valid in reset");

endmodule
// verilator lint_on SYNCASYNCNET
