// Crossbar cover points

// Sample the full response queues here, in the crossbar testbench, because they cannot fill in
// the block. A slice spends the credits of a line at the head of its tag pipeline, and the
// port's round-robin arbiter pops a busy queue at least every fourth cycle, so the queue is
// popped again before the second beat of the line that took its last credits is written.
module lnd_xbar_cov
  import lnd_pkg::*;
#(
    parameter int RspQueueDepth = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NumSlices-1:0][NumPorts-1:0] rsp_queue_full
);

  // Depth of the response queues in the block
  localparam int BlockRspQueueDepth = 16;

  // Full response queues by port
  covergroup cg_xbar_rsp_full with function sample (int port);
    cp_port: coverpoint port {
      bins port0 = {0}; bins port1 = {1}; bins port2 = {2}; bins port3 = {3};
    }
  endgroup

  cg_xbar_rsp_full                               rsp_full_cg = new();
  logic            [NumSlices-1:0][NumPorts-1:0] rsp_full_last;
  int unsigned                                   full_events         [NumPorts];

  initial begin
    rsp_full_last = '0;
    for (int port = 0; port < NumPorts; port++) full_events[port] = 0;
  end

  // Sample each queue as it turns full, at the block's depth only
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (rsp_queue_full[slice][port] && !rsp_full_last[slice][port]) begin
            full_events[port]++;
            if (RspQueueDepth == BlockRspQueueDepth) rsp_full_cg.sample(port);
          end
        end
      end
    end
    rsp_full_last = rsp_queue_full;
  end

  // Report the fills
  final begin
    $display("lnd_xbar_cov: depth %0d, full response queue events per port %0d %0d %0d %0d",
             RspQueueDepth, full_events[0], full_events[1], full_events[2], full_events[3]);
  end

endmodule
