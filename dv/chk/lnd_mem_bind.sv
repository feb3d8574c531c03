// Memory side checker binds

bind lnd_evict lnd_evict_chk #(
    .SliceIndex(SliceIndex)
) u_lnd_evict_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .evict_tag_free_count    (evict_tag_free_count),
    .tag_evict_alloc_valid_s2(tag_evict_alloc_valid_s2),
    .tag_evict_alloc_s2      (tag_evict_alloc_s2),
    .evict_tag_alloc_idx_s2  (evict_tag_alloc_idx_s2),
    .tag_evict_data_valid_s6 (tag_evict_data_valid_s6),
    .tag_evict_data_idx_s6   (tag_evict_data_idx_s6),
    .evict_tag_retire_valid  (evict_tag_retire_valid),
    .evict_tag_retire_idx    (evict_tag_retire_idx),
    .evict_live              (evict_live),
    .mshr_evict_pin_valid    (mshr_evict_pin_valid),
    .mshr_evict_pin_idx      (mshr_evict_pin_idx),
    .mshr_evict_copy_valid   (mshr_evict_copy_valid),
    .mshr_evict_copy_idx     (mshr_evict_copy_idx),
    .m_axi_awvalid           (m_axi_awvalid),
    .m_axi_awready           (m_axi_awready),
    .m_axi_awid              (m_axi_awid),
    .m_axi_awaddr            (m_axi_awaddr),
    .m_axi_awlen             (m_axi_awlen),
    .m_axi_awsize            (m_axi_awsize),
    .m_axi_awburst           (m_axi_awburst),
    .m_axi_awcache           (m_axi_awcache),
    .m_axi_awprot            (m_axi_awprot),
    .m_axi_wvalid            (m_axi_wvalid),
    .m_axi_wready            (m_axi_wready),
    .m_axi_wdata             (m_axi_wdata),
    .m_axi_wstrb             (m_axi_wstrb),
    .m_axi_wlast             (m_axi_wlast),
    .m_axi_bready            (m_axi_bready),
    .m_axi_arvalid           (m_axi_arvalid),
    .m_axi_arready           (m_axi_arready),
    .m_axi_arid              (m_axi_arid),
    .m_axi_araddr            (m_axi_araddr),
    .m_axi_arlen             (m_axi_arlen),
    .m_axi_arsize            (m_axi_arsize),
    .m_axi_arburst           (m_axi_arburst),
    .m_axi_arcache           (m_axi_arcache),
    .m_axi_arprot            (m_axi_arprot),
    .m_axi_rready            (m_axi_rready),
    .live_q                  (live_q),
    .partial_q               (partial_q),
    .has_data_q              (has_data_q),
    .b_done_q                (b_done_q),
    .pinned_q                (pinned_q),
    .copy_pending_q          (copy_pending_q),
    .lookup_match            (lookup_match),
    .b_valid_q               (b_valid_q),
    .b_target                (b_target),
    .aw_entry_q              (aw_entry_q)
);

bind lnd_data_array lnd_data_array_chk #(
    .SetsPerSlice(SetsPerSlice)
) u_lnd_data_array_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tag_data_req_valid_s3(tag_data_req_valid_s3),
    .tag_data_req_s3      (tag_data_req_s3),
    .tag_data_wr_valid_s6 (tag_data_wr_valid_s6),
    .tag_data_wr_s6       (tag_data_wr_s6)
);
