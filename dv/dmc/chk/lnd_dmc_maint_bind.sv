// DRAM controller maintenance unit checker bind

bind lnd_dmc_maint lnd_dmc_maint_chk u_lnd_dmc_maint_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .seq_state               (seq_state),
    .cfg_refresh_all_bank    (cfg.refresh_all_bank),
    .maint_sched_req_valid   (maint_sched_req_valid),
    .maint_sched_req         (maint_sched_req),
    .sched_maint_req_ack     (sched_maint_req_ack),
    .sched_maint_bank_pending(sched_maint_bank_pending),
    .sched_maint_busy        (sched_maint_busy),
    .maint_seq_debt          (maint_seq_debt)
);
