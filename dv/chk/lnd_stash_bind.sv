// Stash prefill engine checker bind

bind lnd_stash lnd_stash_chk #(
    .PtrWidth(SlotIdxWidth + 1)
) u_lnd_stash_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear_done   (ctrl_clear_done),
    .desc_valid   (ctrl_stash_desc_valid),
    .desc         (ctrl_stash_desc),
    .masks        (ctrl_stash_masks),
    .full         (stash_ctrl_full),
    .busy         (stash_ctrl_busy),
    .done         (stash_ctrl_done),
    .err          (stash_ctrl_err),
    .pf_valid     (stash_slice_pf_valid),
    .pf           (stash_slice_pf),
    .pf_ready     (slice_stash_pf_ready),
    .pf_done_valid(slice_stash_pf_done_valid),
    .desc_ptr     (desc_ptr_q)
);
