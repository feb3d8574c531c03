// Clock-crossing handshake checker

// verilator lint_off SYNCASYNCNET
// The assertions sample the asynchronous resets as their disable condition.
module lnd_cdc_handshake_chk #(
    parameter int ReqWidth = 8,
    parameter int RspWidth = 8
) (
    input logic                src_clk,
    input logic                src_rst_n,
    input logic                src_open,
    input logic                src_req_valid,
    input logic [ReqWidth-1:0] src_req_data,
    input logic                src_req_busy,
    input logic                src_rsp_valid,
    input logic [RspWidth-1:0] src_rsp_data,
    input logic                dst_clk,
    input logic                dst_rst_n,
    input logic                dst_open,
    input logic                dst_req_valid,
    input logic [ReqWidth-1:0] dst_req_data,
    input logic                dst_rsp_valid,
    input logic [RspWidth-1:0] dst_rsp_data,
    input logic                src_req_toggle_q,
    input logic                dst_rsp_toggle_q
);

  logic dst_pending_q;

  // Clears counted as they happen. A side's crossing flops hold their power-up values until
  // its first clear, so the checks below start from there, and a clear can begin and end
  // between two edges of the side's clock when its own reset cuts it short.
  int   src_clears = 0;
  int   dst_clears = 0;
  logic src_cleared;
  logic dst_cleared;
  always @(negedge src_rst_n) src_clears++;
  always @(negedge dst_rst_n) dst_clears++;
  assign src_cleared = (src_clears != 0);
  assign dst_cleared = (dst_clears != 0);

  // Destination side: one response to each request
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_pending_q <= 1'b0;
    end else if (dst_req_valid) begin
      dst_pending_q <= 1'b1;
    end else if (dst_rsp_valid) begin
      dst_pending_q <= 1'b0;
    end
  end

  // Source asks only when idle, busy until the response
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_cleared)
      src_req_valid |-> !src_req_busy)
  else $error("lnd_cdc_handshake: request while busy");
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_cleared)
      src_req_valid |=> src_req_busy)
  else $error("lnd_cdc_handshake: not busy after a request");
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_cleared)
      src_req_busy && !src_rsp_valid ##1 src_clears == $past(
      src_clears
  ) |-> src_req_busy)
  else $error("lnd_cdc_handshake: busy fell without a response");
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_cleared)
      src_rsp_valid |-> src_req_busy ##1 !src_req_busy)
  else $error("lnd_cdc_handshake: response without a request");

  // Requests only into an open crossing, and nothing taken by a closed side
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_cleared)
      src_req_valid |-> src_open)
  else $error("lnd_cdc_handshake: request while the source side is closed");
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_cleared)
      !src_open |=> !src_rsp_valid)
  else $error("lnd_cdc_handshake: response taken while the source side was closed");
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_cleared)
      !dst_open |=> !dst_req_valid)
  else $error("lnd_cdc_handshake: request taken while the destination side was closed");

  // Toggles flip only with a request or response, and a side is cleared only while the other
  // side is closed. A response can follow its request into a closed cycle, and then the source
  // side must be closed too.
  assert property (@(posedge src_clk) disable iff (!src_rst_n || !src_cleared) src_clears == $past(
      src_clears
  ) && src_req_toggle_q != $past(
      src_req_toggle_q
  ) |-> $past(
      src_req_valid
  ))
  else $error("lnd_cdc_handshake: request toggle flipped without a request");
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_cleared) dst_clears == $past(
      dst_clears
  ) && dst_rsp_toggle_q != $past(
      dst_rsp_toggle_q
  ) |-> $past(
      dst_rsp_valid
  ))
  else $error("lnd_cdc_handshake: response toggle flipped without a response");
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_cleared)
      dst_rsp_valid && !dst_open |-> !src_open)
  else $error("lnd_cdc_handshake: response while the destination is closed and the source open");
  always @(negedge src_rst_n) begin
    if (dst_open) begin
      $error("lnd_cdc_handshake: source side cleared while the destination side is open");
    end
  end
  always @(negedge dst_rst_n) begin
    if (src_open) begin
      $error("lnd_cdc_handshake: destination side cleared while the source side is open");
    end
  end

  // Destination request is a pulse with data held until its response
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_cleared)
      dst_req_valid |=> !dst_req_valid)
  else $error("lnd_cdc_handshake: destination request longer than a cycle");
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_cleared)
      dst_req_valid |-> !dst_pending_q)
  else $error("lnd_cdc_handshake: second request before the response");
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_cleared)
      dst_pending_q && !dst_req_valid |-> $stable(
      dst_req_data
  ))
  else $error("lnd_cdc_handshake: request data changed before the response");
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !dst_cleared)
      dst_rsp_valid |-> dst_pending_q && !dst_req_valid)
  else $error("lnd_cdc_handshake: response without a pending request");

endmodule
// verilator lint_on SYNCASYNCNET
