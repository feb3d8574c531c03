// Crossbar and partition control checker binds

bind lnd_xbar lnd_xbar_chk #(
    .RspQueueDepth(RspQueueDepth)
) u_lnd_xbar_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .port_xbar_req_valid  (port_xbar_req_valid),
    .port_xbar_req_slice  (port_xbar_req_slice),
    .port_xbar_req_flit   (port_xbar_req_flit),
    .xbar_port_req_ready  (xbar_port_req_ready),
    .xbar_port_rsp_valid  (xbar_port_rsp_valid),
    .xbar_port_wack_valid (xbar_port_wack_valid),
    .xbar_port_wack       (xbar_port_wack),
    .slice_xbar_rsp_valid (slice_xbar_rsp_valid),
    .slice_xbar_wack_valid(slice_xbar_wack_valid),
    .slice_xbar_wack      (slice_xbar_wack)
);

bind lnd_xbar_in_queue lnd_xbar_in_queue_chk #(
    .Depth    (Depth),
    .DataDepth(DataDepth)
) u_lnd_xbar_in_queue_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .link_queue_reserve       (link_queue_reserve),
    .queue_link_space         (queue_link_space),
    .link_queue_push          (link_queue_push),
    .link_queue_req           (link_queue_req),
    .xbar_slice_req_valid     (xbar_slice_req_valid),
    .xbar_slice_req           (xbar_slice_req),
    .slice_xbar_req_issue     (slice_xbar_req_issue),
    .slice_xbar_req_commit    (slice_xbar_req_commit),
    .slice_xbar_req_rewind    (slice_xbar_req_rewind),
    .write_phase              (write_ptr_q.phase),
    .write_idx                (write_ptr_q.idx),
    .issue_phase              (issue_ptr_q.phase),
    .issue_idx                (issue_ptr_q.idx),
    .commit_phase             (commit_ptr_q.phase),
    .commit_idx               (commit_ptr_q.idx),
    .reserved                 (reserved_q),
    .link_queue_reserve_halves(link_queue_reserve_halves),
    .queue_link_data_space    (queue_link_data_space),
    .push_halves              (push_halves),
    .entry_halves             (entry_halves_q),
    .data_write_ptr           (data_write_ptr_q),
    .data_issue_ptr           (data_issue_ptr_q),
    .data_commit_ptr          (data_commit_ptr_q),
    .data_reserved            (data_reserved_q)
);

bind lnd_xbar_rsp_queue lnd_xbar_rsp_queue_chk #(
    .Depth(Depth)
) u_lnd_xbar_rsp_queue_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .slice_xbar_rsp_valid (slice_xbar_rsp_valid),
    .xbar_slice_rsp_credit(xbar_slice_rsp_credit),
    .queue_arb_valid      (queue_arb_valid),
    .queue_arb_beat       (queue_arb_beat),
    .arb_queue_pop        (arb_queue_pop),
    .write_phase          (write_ptr_q.phase),
    .write_idx            (write_ptr_q.idx),
    .read_phase           (read_ptr_q.phase),
    .read_idx             (read_ptr_q.idx)
);

bind lnd_part_ctrl lnd_part_ctrl_chk u_lnd_part_ctrl_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .psel                    (psel),
    .penable                 (penable),
    .pwrite                  (pwrite),
    .paddr                   (paddr),
    .pwdata                  (pwdata),
    .prdata                  (prdata),
    .pready                  (pready),
    .pslverr                 (pslverr),
    .frame_sync              (frame_sync),
    .ctrl_port_masks         (ctrl_port_masks),
    .shadow                  (shadow_q),
    .reclaim                 (reclaim_q),
    .arm                     (arm_q),
    .commit                  (commit),
    .irq_status              (status_q),
    .irq_enable              (enable_q),
    .irq                     (irq),
    .ctrl_maint_cmd_valid    (ctrl_maint_cmd_valid),
    .ctrl_maint_cmd          (ctrl_maint_cmd),
    .ctrl_maint_reclaim_valid(ctrl_maint_reclaim_valid),
    .ctrl_maint_reclaim_ways (ctrl_maint_reclaim_ways),
    .maint_ctrl_busy         (maint_ctrl_busy),
    .ctrl_stash_desc_valid   (ctrl_stash_desc_valid),
    .ctrl_stash_desc         (ctrl_stash_desc),
    .stash_ctrl_full         (stash_ctrl_full)
);
