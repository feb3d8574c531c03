// FIFO checker

module lnd_fifo_chk #(
    parameter int Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  // No overflow or underflow
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop))
  else $error("lnd_fifo: push while full");
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("lnd_fifo: pop while empty");

endmodule
