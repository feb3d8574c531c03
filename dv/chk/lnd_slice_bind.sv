// Slice checker binds

bind lnd_slice lnd_slice_chk #(
    .SetsPerSlice(SetsPerSlice)
) u_lnd_slice_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .mshr_valid      (u_mshr.entry_valid),
    .mshr_allocating (u_mshr.entry_allocating),
    .mshr_line_addr  (u_mshr.entry_line_addr),
    .mshr_way        (u_mshr.entry_way),
    .evict_live      (evict_live),
    .evict_free_count(evict_tag_free_count),
    .pf_pop          (tag_pf_pop),
    .pf_count        (pf_queue_count),
    .pf_done_valid   (slice_stash_pf_done_valid),
    .req_valid       (xbar_slice_req_valid),
    .req_issue       (slice_xbar_req_issue),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr)
);

bind lnd_tag_pipe lnd_tag_pipe_chk #(
    .RspQueueDepth(RspQueueDepth),
    .CreditWidth  (CreditWidth)
) u_lnd_tag_pipe_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .clear_done          (clear_done_q),
    .issue_s0            (issue_s0),
    .req_valid           (xbar_slice_req_valid),
    .req_issue           (slice_xbar_req_issue),
    .req_commit          (slice_xbar_req_commit),
    .req_rewind          (slice_xbar_req_rewind),
    .wait_mshr           (wait_mshr_q),
    .wait_evict          (wait_evict_q),
    .holder_valid        (holder_valid_q),
    .holder_port         (holder_port_q),
    .mshr_free_count     (mshr_tag_free_count),
    .evict_free_count    (evict_tag_free_count),
    .credit              (credit_q),
    .valid_s1            (valid_s1_q),
    .set_s1              (set_s1),
    .kind_install_s1     (slot_s1_q.kind == lnd_slice_pkg::SlotInstall),
    .hit_s1              (hit_s1),
    .valid_s2            (valid_s2_q),
    .set_s2              (set_s2),
    .slot_s2             (slot_s2_q),
    .state_s2            (state_s2_q),
    .hit_s2              (hit_s2_q),
    .hit_way_s2          (hit_way_s2_q),
    .victim_dirty_s2     (victim_dirty_s2_q),
    .victim_way_s2       (victim_way_s2_q),
    .op_valid_s2         (tag_mshr_op_valid_s2),
    .op_s2               (tag_mshr_op_s2),
    .evict_alloc_valid_s2(tag_evict_alloc_valid_s2),
    .da_req_valid_s3     (tag_data_req_valid_s3),
    .da_req_s3           (tag_data_req_s3),
    .da_wr_valid_s6      (tag_data_wr_valid_s6),
    .da_wr_s6            (tag_data_wr_s6),
    .rmw_late_valid      (rmw_late_valid),
    .rmw_late_set        (rmw_late_set),
    .rsp_first_valid_s6  (u_data.first_valid_s6),
    .rsp_first_port_s6   (u_data.rsp_port_s6_q),
    .rsp_second_valid    (u_data.second_valid_q),
    .rsp_second_port     (u_data.second_port_q),
    .walk_valid          (walk_tag_valid),
    .walk_take           (tag_walk_take_s0),
    .walk_rsp_valid      (tag_walk_rsp_valid),
    .accept_s2           (accept_s2),
    .state_we_s2         (state_we_s2),
    .state_new_s2        (state_new_s2),
    .data_op_s2          (data_op_s2),
    .pf_take             (gnt_s0[lnd_slice_pkg::SrcPrefill]),
    .pf_pop              (tag_pf_pop),
    .slot_s1             (slot_s1_q),
    .count_inc_s2        (count_inc_s2),
    .count_dec_s2        (count_dec_s2),
    .credit_ok           (tag_mshr_credit_ok)
);

bind lnd_mshr lnd_mshr_chk u_lnd_mshr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .entry_valid      (entry_valid),
    .entry_line_addr  (entry_line_addr),
    .entry_open       (entry_open),
    .entry_install_req(entry_install_req),
    .entry_replay_req (entry_replay_req),
    .entry_head       (entry_head),
    .entry_last       (entry_last),
    .lookup_hit       (lookup_hit),
    .free_count       (free_count_q),
    .op_valid_s2      (tag_mshr_op_valid_s2),
    .op_s2            (tag_mshr_op_s2),
    .install_valid    (install_valid_q),
    .install          (install_q),
    .replay_valid     (replay_valid_q),
    .replay           (replay_q),
    .ar_valid         (mshr_evict_ar_valid),
    .ar_ready         (evict_mshr_ar_ready),
    .ar_addr          (mshr_evict_ar_addr),
    .ar_id            (mshr_evict_ar_id),
    .r_valid          (evict_mshr_r_valid),
    .r_id             (evict_mshr_r_id)
);

bind lnd_mshr_entry lnd_mshr_entry_chk u_lnd_mshr_entry_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .phase(phase_q),
    .busy (busy_q)
);

bind lnd_slice lnd_part_count_chk #(
    .SetsPerSlice(SetsPerSlice)
) u_lnd_part_count_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .inc_valid(u_part_count.inc_valid_q),
    .inc_part (u_part_count.inc_part_q),
    .dec_ways (u_part_count.dec_ways_q),
    .dec_owner(u_part_count.dec_owner_q),
    .count    (u_part_count.count_q)
);
