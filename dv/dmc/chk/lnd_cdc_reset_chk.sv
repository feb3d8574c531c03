// Crossing reset handshake checker

// verilator lint_off SYNCASYNCNET
// The checks sample the asynchronous resets, and time their edges against the clocks.
module lnd_cdc_reset_chk (
    input logic lead_clk,
    input logic lead_rst_n,
    input logic lead_xing_rst_n,
    input logic lead_open,
    input logic follow_clk,
    input logic follow_rst_n,
    input logic follow_xing_rst_n,
    input logic follow_open
);

  realtime lead_edge_time = 0.0;
  realtime follow_edge_time = 0.0;

  always @(posedge lead_clk) lead_edge_time = $realtime;
  always @(posedge follow_clk) follow_edge_time = $realtime;

  // A side opens only out of reset
  assert property (@(posedge lead_clk) lead_open |-> lead_xing_rst_n)
  else $error("lnd_cdc_reset: lead side open in reset");
  assert property (@(posedge follow_clk) follow_open |-> follow_xing_rst_n)
  else $error("lnd_cdc_reset: follower side open in reset");

  // A crossing reset comes after a closed cycle
  assert property (@(posedge lead_clk) disable iff (!lead_rst_n) $fell(
      lead_xing_rst_n
  ) |-> !$past(
      lead_open
  ))
  else $error("lnd_cdc_reset: lead side cleared without closing first");
  assert property (@(posedge follow_clk) disable iff (!follow_rst_n) $fell(
      follow_xing_rst_n
  ) |-> !$past(
      follow_open
  ))
  else $error("lnd_cdc_reset: follower side cleared without closing first");

  // Crossing resets and opens move between edges only with the side's own reset, and a
  // crossing reset asserts only at an edge, never with the own reset
  always @(lead_xing_rst_n or lead_open) begin
    if (lead_rst_n && $realtime != lead_edge_time) begin
      $error("lnd_cdc_reset: lead side reset or open moved between lead clock edges");
    end
  end
  always @(follow_xing_rst_n or follow_open) begin
    if (follow_rst_n && $realtime != follow_edge_time) begin
      $error("lnd_cdc_reset: follower side reset or open moved between follower clock edges");
    end
  end
  always @(negedge lead_xing_rst_n) begin
    if ($realtime != lead_edge_time) begin
      $error("lnd_cdc_reset: lead side cleared between lead clock edges");
    end
  end
  always @(negedge follow_xing_rst_n) begin
    if ($realtime != follow_edge_time) begin
      $error("lnd_cdc_reset: follower side cleared between follower clock edges");
    end
  end

  // Each side is cleared and released only while the other side is closed
  always @(lead_xing_rst_n) begin
    if (follow_open) begin
      $error("lnd_cdc_reset: lead side cleared or released while the follower side is open");
    end
  end
  always @(follow_xing_rst_n) begin
    if (lead_open) begin
      $error("lnd_cdc_reset: follower side cleared or released while the lead side is open");
    end
  end

endmodule
// verilator lint_on SYNCASYNCNET
