// Cover point bind

// Full response queue of slice s to port p
`define LND_COV_RSP_FULL(s, p) \
  ((u_xbar.g_slice[s].g_queue[p].u_rsp_queue.write_ptr_q.idx \
    == u_xbar.g_slice[s].g_queue[p].u_rsp_queue.read_ptr_q.idx) \
   && (u_xbar.g_slice[s].g_queue[p].u_rsp_queue.write_ptr_q.phase \
    != u_xbar.g_slice[s].g_queue[p].u_rsp_queue.read_ptr_q.phase))

bind lnd_llc lnd_llc_cov u_lnd_llc_cov (
    .clk(clk),
    .rst_n(sync_rst_n),
    .maint_start(maint_slice_start),
    .maint_cmd(maint_slice_cmd),
    .maint_walking(u_maint.state_q == 2'd1),
    .commit(u_part_ctrl.commit),
    .active_masks(ctrl_port_masks),
    .shadow_masks(u_part_ctrl.shadow_q),
    .reclaim_valid(ctrl_maint_reclaim_valid),
    .reclaim_live(u_maint.reclaim_live),
    .reclaim_start(u_maint.start_reclaim),
    .mshr_free_count({
      g_slice[3].u_slice.mshr_tag_free_count,
      g_slice[2].u_slice.mshr_tag_free_count,
      g_slice[1].u_slice.mshr_tag_free_count,
      g_slice[0].u_slice.mshr_tag_free_count
    }),
    .evict_free_count({
      g_slice[3].u_slice.evict_tag_free_count,
      g_slice[2].u_slice.evict_tag_free_count,
      g_slice[1].u_slice.evict_tag_free_count,
      g_slice[0].u_slice.evict_tag_free_count
    }),
    .walk_urgent({
      g_slice[3].u_slice.u_tag_pipe.u_issue.u_arb.walk_urgent,
      g_slice[2].u_slice.u_tag_pipe.u_issue.u_arb.walk_urgent,
      g_slice[1].u_slice.u_tag_pipe.u_issue.u_arb.walk_urgent,
      g_slice[0].u_slice.u_tag_pipe.u_issue.u_arb.walk_urgent
    }),
    .port_waiting({
      g_slice[3].u_slice.u_tag_pipe.u_issue.u_arb.port_any,
      g_slice[2].u_slice.u_tag_pipe.u_issue.u_arb.port_any,
      g_slice[1].u_slice.u_tag_pipe.u_issue.u_arb.port_any,
      g_slice[0].u_slice.u_tag_pipe.u_issue.u_arb.port_any
    }),
    .prefill_unsent({
      u_stash.take[3] && !(|u_stash.cursor_mask[3]),
      u_stash.take[2] && !(|u_stash.cursor_mask[2]),
      u_stash.take[1] && !(|u_stash.cursor_mask[1]),
      u_stash.take[0] && !(|u_stash.cursor_mask[0])
    }),
    .prefill_s1({
      g_slice[3].u_slice.u_tag_pipe.u_decide.prefill_s1,
      g_slice[2].u_slice.u_tag_pipe.u_decide.prefill_s1,
      g_slice[1].u_slice.u_tag_pipe.u_decide.prefill_s1,
      g_slice[0].u_slice.u_tag_pipe.u_decide.prefill_s1
    }),
    .hit_s1({
      g_slice[3].u_slice.u_tag_pipe.u_decide.hit_s1,
      g_slice[2].u_slice.u_tag_pipe.u_decide.hit_s1,
      g_slice[1].u_slice.u_tag_pipe.u_decide.hit_s1,
      g_slice[0].u_slice.u_tag_pipe.u_decide.hit_s1
    }),
    .mshr_hit_s1({
      g_slice[3].u_slice.u_tag_pipe.u_decide.mshr_hit_s1,
      g_slice[2].u_slice.u_tag_pipe.u_decide.mshr_hit_s1,
      g_slice[1].u_slice.u_tag_pipe.u_decide.mshr_hit_s1,
      g_slice[0].u_slice.u_tag_pipe.u_decide.mshr_hit_s1
    }),
    .port_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.is_port_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.is_port_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.is_port_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.is_port_s2
    }),
    .write_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.write_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.write_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.write_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.write_s2
    }),
    .accept_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.accept_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.accept_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.accept_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.accept_s2
    }),
    .hit_served_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.hit_served_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.hit_served_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.hit_served_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.hit_served_s2
    }),
    .hit_dirty_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.state_s2.dirty[g_slice[3].u_slice.u_tag_pipe.u_decide.hit_way_s2],
      g_slice[2].u_slice.u_tag_pipe.u_decide.state_s2.dirty[g_slice[2].u_slice.u_tag_pipe.u_decide.hit_way_s2],
      g_slice[1].u_slice.u_tag_pipe.u_decide.state_s2.dirty[g_slice[1].u_slice.u_tag_pipe.u_decide.hit_way_s2],
      g_slice[0].u_slice.u_tag_pipe.u_decide.state_s2.dirty[g_slice[0].u_slice.u_tag_pipe.u_decide.hit_way_s2]
    }),
    .full_line_s2({
      &g_slice[3].u_slice.u_tag_pipe.u_decide.strb_s2,
      &g_slice[2].u_slice.u_tag_pipe.u_decide.strb_s2,
      &g_slice[1].u_slice.u_tag_pipe.u_decide.strb_s2,
      &g_slice[0].u_slice.u_tag_pipe.u_decide.strb_s2
    }),
    .hdr_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.slot_s2.hdr,
      g_slice[2].u_slice.u_tag_pipe.u_decide.slot_s2.hdr,
      g_slice[1].u_slice.u_tag_pipe.u_decide.slot_s2.hdr,
      g_slice[0].u_slice.u_tag_pipe.u_decide.slot_s2.hdr
    }),
    .port_idx_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.slot_s2.port,
      g_slice[2].u_slice.u_tag_pipe.u_decide.slot_s2.port,
      g_slice[1].u_slice.u_tag_pipe.u_decide.slot_s2.port,
      g_slice[0].u_slice.u_tag_pipe.u_decide.slot_s2.port
    }),
    .op_valid_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.tag_mshr_op_valid_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.tag_mshr_op_valid_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.tag_mshr_op_valid_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.tag_mshr_op_valid_s2
    }),
    .op_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.tag_mshr_op_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.tag_mshr_op_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.tag_mshr_op_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.tag_mshr_op_s2
    }),
    .mshr_dirty({
      g_slice[3].u_slice.u_mshr.entry_dirty,
      g_slice[2].u_slice.u_mshr.entry_dirty,
      g_slice[1].u_slice.u_mshr.entry_dirty,
      g_slice[0].u_slice.u_mshr.entry_dirty
    }),
    .responds_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.responds_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.responds_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.responds_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.responds_s2
    }),
    .data_op_s2({
      g_slice[3].u_slice.u_tag_pipe.u_decide.data_op_s2,
      g_slice[2].u_slice.u_tag_pipe.u_decide.data_op_s2,
      g_slice[1].u_slice.u_tag_pipe.u_decide.data_op_s2,
      g_slice[0].u_slice.u_tag_pipe.u_decide.data_op_s2
    }),
    .ecc_err_valid(slice_ctrl_ecc_err_valid),
    .ecc_err(slice_ctrl_ecc_err),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp(m_axi_bresp),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bresp(s_axi_bresp),
    .rsp_queue_full({
      `LND_COV_RSP_FULL(3, 3),
      `LND_COV_RSP_FULL(3, 2),
      `LND_COV_RSP_FULL(3, 1),
      `LND_COV_RSP_FULL(3, 0),
      `LND_COV_RSP_FULL(2, 3),
      `LND_COV_RSP_FULL(2, 2),
      `LND_COV_RSP_FULL(2, 1),
      `LND_COV_RSP_FULL(2, 0),
      `LND_COV_RSP_FULL(1, 3),
      `LND_COV_RSP_FULL(1, 2),
      `LND_COV_RSP_FULL(1, 1),
      `LND_COV_RSP_FULL(1, 0),
      `LND_COV_RSP_FULL(0, 3),
      `LND_COV_RSP_FULL(0, 2),
      `LND_COV_RSP_FULL(0, 1),
      `LND_COV_RSP_FULL(0, 0)
    }),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pslverr(pslverr),
    .reg_mapped(u_part_ctrl.decode.mapped),
    .reg_writable(u_part_ctrl.decode.writable),
    .maint_busy(maint_ctrl_busy),
    .reclaim_fire(u_part_ctrl.reclaim_fire),
    .prefill_full(stash_ctrl_full)
);

`undef LND_COV_RSP_FULL
