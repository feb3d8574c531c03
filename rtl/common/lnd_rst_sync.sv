// Reset synchronizer

module lnd_rst_sync #(
    parameter int Stages = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  // The last stage drives the asynchronous resets of the block by design
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release on the clock after the last stage
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[Stages-1];

endmodule
