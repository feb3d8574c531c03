// MSHR checker binds for the unit test

bind lnd_mshr lnd_mshr_chk u_lnd_mshr_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .entry_valid       (entry_valid),
    .entry_busy        (entry_busy),
    .entry_line_addr   (entry_line_addr),
    .entry_open        (entry_open),
    .entry_install_req (entry_install_req),
    .entry_replay_req  (entry_replay_req),
    .entry_head        (entry_head),
    .entry_last        (entry_last),
    .lookup_hit        (lookup_hit),
    .free_count        (free_count_q),
    .op_valid_s2       (tag_mshr_op_valid_s2),
    .op_s2             (tag_mshr_op_s2),
    .install_valid     (install_valid_q),
    .install           (install_q),
    .install_take      (tag_mshr_install_take_s0),
    .entry_way         (entry_way),
    .replay_valid      (replay_valid_q),
    .replay            (replay_q),
    .replay_offer_valid(mshr_tag_replay_valid),
    .replay_take       (tag_mshr_replay_take_s0),
    .credit_ok         (tag_mshr_credit_ok),
    .ar_valid          (mshr_evict_ar_valid),
    .ar_ready          (evict_mshr_ar_ready),
    .ar_addr           (mshr_evict_ar_addr),
    .ar_id             (mshr_evict_ar_id),
    .r_valid           (evict_mshr_r_valid),
    .r_id              (evict_mshr_r_id),
    .entry_fill_err    (entry_fill_err),
    .ack_valid         (ack_valid_q),
    .ack               (ack_q),
    .ack_take          (tag_mshr_ack_take)
);

bind lnd_mshr_entry lnd_mshr_entry_chk u_lnd_mshr_entry_chk (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase_q),
    .busy(busy_q),
    .head(entry_mshr_head),
    .head_credit(head_credit_q)
);
