// Round-robin arbiter checker

module lnd_arb_rr_chk #(
    parameter int NumReq = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NumReq-1:0] req,
    input logic [NumReq-1:0] gnt
);

  // Grants are one-hot, requested, and never idle with a request
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("lnd_arb_rr: grant not one-hot");
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0)
  else $error("lnd_arb_rr: grant without request");
  assert property (@(posedge clk) disable iff (!rst_n) (|req) |-> (|gnt))
  else $error("lnd_arb_rr: request left without grant");

endmodule
