// Two-flop synchronizer

module lnd_cdc_sync #(
    parameter int   Width      = 1,
    parameter logic ResetValue = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] in_async,
    output logic [Width-1:0] out_sync
);

  // First stage takes the asynchronous input and may go metastable
  logic [Width-1:0] sync_meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= {Width{ResetValue}};
      sync_q      <= {Width{ResetValue}};
    end else begin
      sync_meta_q <= in_async;
      sync_q      <= sync_meta_q;
    end
  end

  assign out_sync = sync_q;

endmodule
