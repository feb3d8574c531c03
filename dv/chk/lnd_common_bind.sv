// Common checker binds

bind lnd_fifo lnd_fifo_chk #(
    .Depth(Depth)
) u_lnd_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);

bind lnd_arb_rr lnd_arb_rr_chk #(
    .NumReq(NumReq)
) u_lnd_arb_rr_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .gnt  (gnt)
);
