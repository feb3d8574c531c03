// Crossbar cover point bind

// Full response queue of slice s to port p
`define LND_XBAR_COV_FULL(s, p) \
  ((g_slice[s].g_queue[p].u_rsp_queue.write_ptr_q.idx \
    == g_slice[s].g_queue[p].u_rsp_queue.read_ptr_q.idx) \
   && (g_slice[s].g_queue[p].u_rsp_queue.write_ptr_q.phase \
    != g_slice[s].g_queue[p].u_rsp_queue.read_ptr_q.phase))

bind lnd_xbar lnd_xbar_cov #(
    .RspQueueDepth(RspQueueDepth)
) u_lnd_xbar_cov (
    .clk(clk),
    .rst_n(rst_n),
    .rsp_queue_full({
      `LND_XBAR_COV_FULL(3, 3),
      `LND_XBAR_COV_FULL(3, 2),
      `LND_XBAR_COV_FULL(3, 1),
      `LND_XBAR_COV_FULL(3, 0),
      `LND_XBAR_COV_FULL(2, 3),
      `LND_XBAR_COV_FULL(2, 2),
      `LND_XBAR_COV_FULL(2, 1),
      `LND_XBAR_COV_FULL(2, 0),
      `LND_XBAR_COV_FULL(1, 3),
      `LND_XBAR_COV_FULL(1, 2),
      `LND_XBAR_COV_FULL(1, 1),
      `LND_XBAR_COV_FULL(1, 0),
      `LND_XBAR_COV_FULL(0, 3),
      `LND_XBAR_COV_FULL(0, 2),
      `LND_XBAR_COV_FULL(0, 1),
      `LND_XBAR_COV_FULL(0, 0)
    })
);

`undef LND_XBAR_COV_FULL
