// Maintenance checker binds

bind lnd_maint lnd_maint_chk u_lnd_maint_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_clear_done         (ctrl_clear_done),
    .ctrl_maint_cmd_valid    (ctrl_maint_cmd_valid),
    .ctrl_maint_cmd          (ctrl_maint_cmd),
    .ctrl_maint_reclaim_valid(ctrl_maint_reclaim_valid),
    .ctrl_maint_reclaim_ways (ctrl_maint_reclaim_ways),
    .ctrl_maint_masks        (ctrl_maint_masks),
    .maint_ctrl_busy         (maint_ctrl_busy),
    .maint_ctrl_done         (maint_ctrl_done),
    .maint_ctrl_reclaim_done (maint_ctrl_reclaim_done),
    .maint_ctrl_err          (maint_ctrl_err),
    .maint_slice_start       (maint_slice_start),
    .maint_slice_cmd         (maint_slice_cmd),
    .slice_maint_done        (slice_maint_done)
);

bind lnd_maint_walk lnd_maint_walk_chk #(
    .SetsPerSlice(SetsPerSlice)
) u_lnd_maint_walk_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .maint_walk_start       (maint_walk_start),
    .maint_walk_cmd         (maint_walk_cmd),
    .walk_maint_done        (walk_maint_done),
    .walk_tag_valid         (walk_tag_valid),
    .walk_tag_slot          (walk_tag_slot),
    .walk_tag_cmd           (walk_tag_cmd),
    .tag_walk_take_s0       (tag_walk_take_s0),
    .tag_walk_rsp_valid     (tag_walk_rsp_valid),
    .tag_walk_rsp           (tag_walk_rsp),
    .tag_walk_busy          (tag_walk_busy),
    .evict_walk_free_count  (evict_walk_free_count),
    .evict_walk_live        (evict_walk_live),
    .evict_walk_retire_valid(evict_walk_retire_valid),
    .evict_walk_retire_idx  (evict_walk_retire_idx),
    .walk_idle              (state_q == WalkIdle),
    .queue_push             (rsp_dirty),
    .queue_full             (queue_full)
);
