// DRAM controller DFI unit checker bind

bind lnd_dmc_dfi lnd_dmc_dfi_chk u_lnd_dmc_dfi_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .timing_wl                  (timing.wl),
    .timing_rl                  (timing.rl),
    .timing_rdlat_max           (timing.rdlat_max),
    .sched_dfi_cmd_valid        (sched_dfi_cmd_valid),
    .sched_dfi_cmd              (sched_dfi_cmd),
    .tag_push                   (u_rd.tag_push),
    .tag_pop                    (u_rd.tag_pop),
    .tag_full                   (u_rd.tag_full),
    .tag_empty                  (u_rd.tag_empty),
    .wait_push                  (wait_push),
    .wait_pop                   (wait_pop),
    .wait_full                  (wait_full),
    .wait_empty                 (wait_empty),
    .seq_dfi_recover            (seq_dfi_recover),
    .dfi_stopped                (dfi_stopped),
    .dfi_seq_idle               (dfi_seq_idle),
    .dfi_regs_timeout_valid     (dfi_regs_timeout_valid),
    .dfi_disp_ret_valid         (dfi_disp_ret_valid),
    .dfi_maint_mrr_valid        (dfi_maint_mrr_valid),
    .dfi_queue_wdb_release_valid(dfi_queue_wdb_release_valid),
    .dfi_cs                     (dfi_cs),
    .dfi_wrdata_en              (dfi_wrdata_en),
    .dfi_rddata_en              (dfi_rddata_en)
);
