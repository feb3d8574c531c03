// Queue entry command checker bind, for builds of the whole controller

bind lnd_dmc lnd_dmc_queue_cmd_chk u_lnd_dmc_queue_cmd_chk (
    .clk                    (core_clk),
    .rst_n                  (core_rst_n_sync),
    .sched_dfi_cmd_valid    (sched_dfi_cmd_valid),
    .sched_dfi_cmd          (sched_dfi_cmd),
    .sched_queue_issue_valid(sched_queue_issue_valid),
    .sched_queue_issue      (sched_queue_issue),
    .queue_sched_rd_view    (queue_sched_rd_view),
    .queue_sched_wr_view    (queue_sched_wr_view),
    .ret_pop                (u_dispatch.pop)
);
