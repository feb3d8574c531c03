// Scheduler checker bind

bind lnd_dmc_sched lnd_dmc_sched_chk u_lnd_dmc_sched_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .timing                 (timing),
    .sched_dfi_cmd_valid    (sched_dfi_cmd_valid),
    .sched_dfi_cmd          (sched_dfi_cmd),
    .sched_queue_issue_valid(sched_queue_issue_valid),
    .sched_queue_issue      (sched_queue_issue),
    .sched_seq_req_ack      (sched_seq_req_ack),
    .sched_maint_req_ack    (sched_maint_req_ack),
    .seq_sched_req_valid    (seq_sched_req_valid),
    .maint_sched_req_valid  (maint_sched_req_valid),
    .seq_sched_hold         (seq_sched_hold),
    .force_active           (force_active),
    .force_write            (force_write),
    .force_rd               (force_rd),
    .force_wr               (force_wr),
    .iss_entry              (iss_q.entry),
    .iss_entry_write        (iss_q.entry_write)
);
