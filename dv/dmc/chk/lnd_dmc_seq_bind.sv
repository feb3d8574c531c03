// Sequencer checker bind

bind lnd_dmc_seq lnd_dmc_seq_chk u_lnd_dmc_seq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_state          (seq_state),
    .seq_active_set     (seq_active_set),
    .seq_sched_req_valid(seq_sched_req_valid),
    .seq_sched_req      (seq_sched_req),
    .sched_seq_req_ack  (sched_seq_req_ack),
    .seq_sched_hold     (seq_sched_hold),
    .dfi_seq_idle       (dfi_seq_idle),
    .dfi_init_start     (dfi_init_start),
    .dfi_frequency      (dfi_frequency),
    .dfi_init_complete  (dfi_init_complete),
    .dfi_phyupd_req     (dfi_phyupd_req),
    .dfi_phyupd_ack     (dfi_phyupd_ack),
    .dfi_ctrlupd_req    (dfi_ctrlupd_req),
    .maint_seq_debt     (maint_seq_debt)
);
