// Channel queue checker bind

bind lnd_dmc_queue lnd_dmc_queue_chk #(
    .ChannelIndex(ChannelIndex)
) u_lnd_dmc_queue_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .disp_queue_rd_valid        (disp_queue_rd_valid),
    .queue_disp_rd_ready        (queue_disp_rd_ready),
    .disp_queue_wr_valid        (disp_queue_wr_valid),
    .queue_disp_wr_ready        (queue_disp_wr_ready),
    .rd_alloc_vec               (rd_alloc_vec),
    .wr_alloc_vec               (wr_alloc_vec),
    .wr_busy                    (wr_busy_q),
    .queue_sched_rd_view        (queue_sched_rd_view),
    .queue_sched_wr_view        (queue_sched_wr_view),
    .queue_sched_rd_older       (queue_sched_rd_older),
    .queue_sched_wr_older       (queue_sched_wr_older),
    .queue_sched_rd_count       (queue_sched_rd_count),
    .queue_sched_wr_count       (queue_sched_wr_count),
    .queue_seq_empty            (queue_seq_empty),
    .sched_queue_issue_valid    (sched_queue_issue_valid),
    .sched_queue_issue          (sched_queue_issue),
    .dfi_queue_wdb_rd_en        (dfi_queue_wdb_rd_en),
    .dfi_queue_wdb_rd_index     (dfi_queue_wdb_rd_index),
    .dfi_queue_wdb_release_valid(dfi_queue_wdb_release_valid),
    .dfi_queue_wdb_release_index(dfi_queue_wdb_release_index)
);
