// Crossing wrapper checker binds

bind lnd_cdc_fifo lnd_cdc_fifo_chk #(
    .Width   (Width),
    .Depth   (Depth),
    .PtrWidth(PtrWidth)
) u_lnd_cdc_fifo_chk (
    .wr_clk   (wr_clk),
    .wr_rst_n (wr_rst_n),
    .wr_open  (wr_open),
    .wr_valid (wr_valid),
    .wr_ready (wr_ready),
    .wr_data  (wr_data),
    .rd_clk   (rd_clk),
    .rd_rst_n (rd_rst_n),
    .rd_open  (rd_open),
    .rd_valid (rd_valid),
    .rd_ready (rd_ready),
    .rd_data  (rd_data),
    .wr_ptr_q (wr_ptr_q),
    .wr_gray_q(wr_gray_q),
    .rd_ptr_q (rd_ptr_q),
    .rd_gray_q(rd_gray_q)
);

bind lnd_cdc_handshake lnd_cdc_handshake_chk #(
    .ReqWidth(ReqWidth),
    .RspWidth(RspWidth)
) u_lnd_cdc_handshake_chk (
    .src_clk         (src_clk),
    .src_rst_n       (src_rst_n),
    .src_open        (src_open),
    .src_req_valid   (src_req_valid),
    .src_req_data    (src_req_data),
    .src_req_busy    (src_req_busy),
    .src_rsp_valid   (src_rsp_valid),
    .src_rsp_data    (src_rsp_data),
    .dst_clk         (dst_clk),
    .dst_rst_n       (dst_rst_n),
    .dst_open        (dst_open),
    .dst_req_valid   (dst_req_valid),
    .dst_req_data    (dst_req_data),
    .dst_rsp_valid   (dst_rsp_valid),
    .dst_rsp_data    (dst_rsp_data),
    .src_req_toggle_q(src_req_toggle_q),
    .dst_rsp_toggle_q(dst_rsp_toggle_q)
);
