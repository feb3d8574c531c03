// Slice tag pipeline

module lnd_tag_pipe
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SliceIndex = 0,
    parameter int SetsPerSlice = 1024,
    parameter int RspQueueDepth = 16,
    localparam int CreditWidth = $clog2(RspQueueDepth + 1) + 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // port input queues
    input  logic          [       NumPorts-1:0] xbar_slice_req_valid,
    input  line_req_t     [       NumPorts-1:0] xbar_slice_req,
    output logic          [       NumPorts-1:0] slice_xbar_req_issue,
    output logic          [       NumPorts-1:0] slice_xbar_req_commit,
    output logic          [       NumPorts-1:0] slice_xbar_req_rewind,
    // responses and write acks
    output logic          [       NumPorts-1:0] slice_xbar_rsp_valid,
    output rsp_beat_t     [       NumPorts-1:0] slice_xbar_rsp_beat,
    input  logic          [       NumPorts-1:0] xbar_slice_rsp_credit,
    output logic          [       NumPorts-1:0] slice_xbar_wack_valid,
    output wack_t         [       NumPorts-1:0] slice_xbar_wack,
    output logic                                tag_ctrl_clear_done,
    // maintenance walker
    input  logic                                walk_tag_valid,
    input  walk_slot_t                          walk_tag_slot,
    input  maint_cmd_t                          walk_tag_cmd,
    output logic                                tag_walk_take_s0,
    output logic                                tag_walk_rsp_valid,
    output walk_rsp_t                           tag_walk_rsp,
    output logic                                tag_walk_busy,
    // prefill queue
    input  logic                                pf_tag_valid,
    input  pf_req_t                             pf_tag_req,
    output logic                                tag_pf_pop,
    output logic                                tag_pf_done_valid,
    output logic                                tag_pf_done_err,
    // counters and data errors
    output logic                                tag_count_hit_valid,
    output part_id_t                            tag_count_hit_part,
    output logic                                tag_count_inc_valid,
    output part_id_t                            tag_count_inc_part,
    output way_mask_t                           tag_count_dec_ways,
    output part_id_t      [        NumWays-1:0] tag_count_dec_owner,
    output logic                                tag_ctrl_ecc_err_valid,
    output ecc_err_t                            tag_ctrl_ecc_err,
    output logic                                tag_ctrl_ecc_corr_valid,
    // MSHRs
    output logic          [       NumPorts-1:0] tag_mshr_credit_ok,
    input  logic          [       NumPorts-1:0] mshr_tag_credit_wait,
    input  logic                                mshr_tag_ack_valid,
    input  mshr_ack_t                           mshr_tag_ack,
    output logic                                tag_mshr_ack_take,
    input  logic          [       NumPorts-1:0] mshr_tag_ack_wait,
    output line_addr_t                          tag_mshr_lookup_addr_s1,
    input  mshr_match_t                         mshr_tag_match_s1,
    input  logic          [       NumMshrs-1:0] mshr_tag_open,
    input  logic          [ MshrCountWidth-1:0] mshr_tag_free_count,
    input  mshr_idx_t                           mshr_tag_free_idx,
    output logic                                tag_mshr_op_valid_s2,
    output mshr_op_t                            tag_mshr_op_s2,
    output line_data_t                          tag_mshr_wdata_s2,
    output line_strb_t                          tag_mshr_wstrb_s2,
    output mshr_idx_t                           tag_mshr_read_idx_s2,
    input  line_data_t                          mshr_tag_read_data_s2,
    input  logic                                mshr_tag_read_dirty_s2,
    input  mshr_target_t                        mshr_tag_read_head_s2,
    input  logic                                mshr_tag_read_last_s2,
    input  logic                                mshr_tag_install_valid,
    input  mshr_install_t                       mshr_tag_install,
    output logic                                tag_mshr_install_take_s0,
    input  logic                                mshr_tag_replay_valid,
    input  mshr_replay_t                        mshr_tag_replay,
    output logic                                tag_mshr_replay_take_s0,
    output logic                                tag_mshr_wake,
    // eviction buffer
    output line_addr_t                          tag_evict_lookup_addr_s1,
    input  evict_match_t                        evict_tag_match_s1,
    input  logic          [EvictCountWidth-1:0] evict_tag_free_count,
    output logic                                tag_evict_alloc_valid_s2,
    output evict_alloc_t                        tag_evict_alloc_s2,
    input  evict_idx_t                          evict_tag_alloc_idx_s2,
    output logic          [EvictCountWidth-1:0] tag_evict_reserve_s2,
    output logic                                tag_evict_out_alloc_valid,
    output line_addr_t                          tag_evict_out_alloc_line,
    input  evict_idx_t                          evict_tag_out_alloc_idx,
    output logic                                tag_evict_data_valid_s6,
    output evict_idx_t                          tag_evict_data_idx_s6,
    output line_data_t                          tag_evict_data_s6,
    output line_strb_t                          tag_evict_strb_s6,
    input  logic                                evict_tag_retire_valid,
    input  evict_idx_t                          evict_tag_retire_idx,
    // data array
    output logic                                tag_data_req_valid_s3,
    output da_req_t                             tag_data_req_s3,
    output logic                                tag_data_wr_valid_s6,
    output da_req_t                             tag_data_wr_s6,
    input  logic                                data_tag_rsp_valid_s5,
    input  da_rsp_t                             data_tag_rsp_s5,
    output logic          [       NumBanks-1:0] tag_data_out_offer,
    output logic                                tag_data_out_valid,
    output set_idx_t                            tag_data_out_set,
    output way_idx_t                            tag_data_out_way,
    input  logic                                data_tag_out_valid,
    input  da_rsp_t                             data_tag_out
);

  localparam int SetBits = $clog2(SetsPerSlice);
  localparam int TagWidth = LineAddrWidth - 2 - SetBits;
  localparam int LowBits = LineAddrWidth - TagWidth;
  localparam slice_idx_t SliceBits = slice_idx_t'(SliceIndex);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetBits-1:0] ram_addr_t;
  typedef logic [CreditWidth-1:0] credit_t;

  typedef struct packed {
    part_id_t part;
    tag_t     tag;
  } tag_entry_t;

  // Split a line address into set and tag
  function automatic set_idx_t set_idx(line_addr_t line_addr);
    return set_of(line_addr, SetBits);
  endfunction

  function automatic tag_t tag_of(line_addr_t line_addr);
    return tag_t'(line_addr >> (LineAddrWidth - TagWidth));
  endfunction

  // Rebuild a line address from tag, set and slice
  function automatic line_addr_t line_of(tag_t tag, ram_addr_t set);
    line_addr_t line_addr;
    line_addr = '0;
    line_addr[LineAddrWidth-1-:TagWidth] = tag;
    line_addr[2+:SetBits] = set;
    line_addr[1:0] = SliceBits ^ line_addr[3:2] ^ line_addr[5:4] ^ line_addr[7:6];
    return line_addr;
  endfunction

  // State clear after reset
  logic                          clear_busy_q;
  logic                          clear_done_q;
  ram_addr_t                     clear_set_q;

  // S0
  logic         [NumSources-1:0] src_rsp_s0;
  port_idx_t    [NumSources-1:0] src_port_s0;
  halves_t      [NumSources-1:0] src_halves_s0;
  logic         [NumSources-1:0] gnt_s0;
  logic                          issue_s0;
  logic                          squash_s0;
  slot_t                         slot_s0;
  slot_data_t                    slot_data_s0;
  ram_addr_t                     set_s0;
  logic         [  NumPorts-1:0] blocked_q;
  logic         [  NumPorts-1:0] pool_ready;
  logic                          wake_s2;

  // Prefill slot in flight, and its hold after a reject
  logic                          pf_busy_q;
  logic                          pf_blocked_q;
  logic                          pf_pool_ready;

  // RAMs
  logic         [   NumWays-1:0] tag_ram_en;
  logic         [   NumWays-1:0] tag_ram_we;
  tag_entry_t                    tag_ram_wdata;
  tag_entry_t   [   NumWays-1:0] tag_ram_rdata_s1;
  logic                          state_ram_wr_en;
  ram_addr_t                     state_ram_wr_addr;
  set_state_t                    state_ram_wr_data;
  set_state_t                    state_ram_rdata_s1;

  // Set part of a walked line against the range of the command
  logic                          walk_low_ge_s0;
  logic                          walk_low_le_s0;
  logic                          walk_low_ge_s1_q;
  logic                          walk_low_le_s1_q;

  // S1
  logic                          valid_s1_q;
  slot_t                         slot_s1_q;
  set_idx_t                      issue_set_s1_q;
  set_idx_t                      issue_set_s2_q;
  slot_data_t                    slot_data_s1_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  set_idx_t                      set_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          squash_s1;
  set_state_t                    state_s1;
  way_mask_t                     hit_s1;
  way_idx_t                      hit_way_s1;
  mshr_match_t                   mshr_match_s1;
  evict_match_t                  evict_match_s1;
  logic                          victim_found_s1;
  way_idx_t                      victim_way_s1;
  logic                          victim_dirty_s1;
  rrpv_vec_t                     victim_rrpv_s1;
  logic                          fwd_use_s1;
  logic                          rsp_s1;
  logic                          allocating_s1;
  logic                          buffered_s1;
  logic                          own_line_s1;
  way_mask_t                     walk_match_s1;
  way_mask_t                     walk_dirty_s1;
  way_mask_t                     walk_pick_s1;
  way_idx_t                      walk_way_s1;
  way_mask_t                     evict_sel_s1;
  tag_t         [   NumWays-1:0] tags_s1;
  part_id_t     [   NumWays-1:0] owners_s1;

  // State forward from the previous S2 write, and whether the slot now in S1
  // took its set
  logic                          fwd_valid_q;
  logic                          fwd_hit_q;
  logic                          fwd_hit_s0;
  set_state_t                    fwd_state_q;

  // S2
  logic                          valid_s2_q;
  logic                          is_port_s2_q;
  logic                          is_replay_s2_q;
  logic                          is_install_s2_q;
  logic                          is_walk_s2_q;
  logic                          is_prefill_s2_q;
  logic                          allocating_s2_q;
  logic                          full_line_s2_q;
  logic                          own_line_s2_q;
  slot_t                         slot_s2_q;
  slot_data_t                    slot_data_s2_q;
  logic                          mshr_dirty_s2_q;
  mshr_target_t                  mshr_head_s2_q;
  logic                          mshr_last_s2_q;
  set_state_t                    state_s2_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          hit_s2_q;
  logic                          victim_dirty_s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  way_idx_t                      hit_way_s2_q;
  mshr_match_t                   mshr_match_s2_q;
  mshr_match_t                   mshr_match_s2;
  evict_match_t                  evict_match_s2_q;
  way_idx_t                      victim_way_s2_q;
  rrpv_vec_t                     victim_rrpv_s2_q;
  tag_t         [   NumWays-1:0] tags_s2_q;
  part_id_t     [   NumWays-1:0] owners_s2_q;
  way_mask_t                     walk_match_s2_q;
  way_mask_t                     walk_dirty_s2_q;
  way_mask_t                     walk_pick_s2_q;
  way_idx_t                      walk_way_s2_q;
  way_mask_t                     evict_sel_s2_q;
  tag_t                          evict_tag_s2;
  line_addr_t                    evict_line_s2;
  set_idx_t                      set_s2;
  logic                          is_port_s2;
  logic                          is_replay_s2;
  logic                          is_install_s2;
  logic                          is_walk_s2;
  logic                          is_prefill_s2;
  logic                          read_s2;
  logic                          write_s2;
  logic                          rsp_s2;
  logic                          accept_s2;
  logic                          reject_s2;
  logic                          pool_reject_s2;
  logic                          mshr_short_s2;
  logic                          evict_short_s2;
  logic                          responds_s2;
  logic                          state_we_s2;
  set_state_t                    state_new_s2;
  data_op_t                      data_op_s2;
  logic                          pop_s2;
  logic                          installed_s2;
  way_mask_t                     walk_left_s2;
  logic                          pf_done_s2;
  logic                          pf_err_s2;
  logic                          hit_served_s2;
  logic                          count_inc_s2;
  way_mask_t                     count_dec_s2;

  // Walk claim on the next free eviction entry
  logic                          walk_claim_q;

  // Read-out lane
  way_mask_t                     walk_out_ways_s2;
  logic                          walk_out_push_s2;
  logic                          out_room;
  logic                          out_offer;
  set_idx_t                      out_set;
  logic                          out_gnt_s0;
  way_mask_t                     out_skip_s1;
  logic                          out_match_s1;
  logic                          out_data_valid;
  evict_idx_t                    out_data_idx;
  line_data_t                    out_data;
  logic                          out_ecc_err_valid;
  line_addr_t                    out_ecc_err_line;
  logic                          out_ecc_corr_valid;
  logic                          pipe_ecc_err_s5;
  logic                          pipe_ecc_corr_s5;
  logic                          pipe_s3_evict;

  // Reservation of the next free MSHR and eviction entry for the oldest reject
  logic                          holder_valid_q;
  port_idx_t                     holder_port_q;

  // Credits
  credit_t      [  NumPorts-1:0] credit_q;
  logic         [  NumPorts-1:0] credit_ok_q;

  // S3 to S6 hazards
  logic         [           4:0] rmw_valid;
  set_idx_t     [           4:0] rmw_set;
  logic         [           2:0] rmw_late_valid;
  set_idx_t     [           2:0] rmw_late_set;

  // Clear the state RAM one set per cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b1;
      clear_done_q <= 1'b0;
      clear_set_q  <= '0;
    end else if (clear_busy_q) begin
      clear_set_q <= clear_set_q + 1'b1;
      if (clear_set_q == ram_addr_t'(SetsPerSlice - 1)) begin
        clear_busy_q <= 1'b0;
        clear_done_q <= 1'b1;
      end
    end
  end

  assign tag_ctrl_clear_done = clear_done_q;

  // Choose the slot
  lnd_tag_pipe_issue #(
      .SetsPerSlice(SetsPerSlice),
      .CreditWidth (CreditWidth)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clear_issue_done        (clear_done_q),
      .xbar_issue_req_valid    (xbar_slice_req_valid),
      .xbar_issue_req          (xbar_slice_req),
      .mshr_issue_install_valid(mshr_tag_install_valid),
      .mshr_issue_install      (mshr_tag_install),
      .mshr_issue_replay_valid (mshr_tag_replay_valid),
      .mshr_issue_replay       (mshr_tag_replay),
      .mshr_issue_credit_wait  (mshr_tag_credit_wait),
      .mshr_issue_ack_wait     (mshr_tag_ack_wait),
      .walk_issue_valid        (walk_tag_valid),
      .walk_issue_slot         (walk_tag_slot),
      .pf_issue_valid          (pf_tag_valid),
      .pf_issue_req            (pf_tag_req),
      .flow_issue_port_ready   (~blocked_q & pool_ready),
      .flow_issue_pf_ready     (!pf_busy_q && !pf_blocked_q && pf_pool_ready),
      .flow_issue_credit       (credit_q),
      .pipe_issue_valid_s1     (valid_s1_q),
      .pipe_issue_set_s1       (issue_set_s1_q),
      .pipe_issue_two_beats_s1 (rsp_s1 && (&slot_s1_q.hdr.halves)),
      .pipe_issue_port_s1      (slot_s1_q.port),
      .pipe_issue_rmw_valid    (rmw_valid),
      .pipe_issue_rmw_set      (rmw_set),
      .pipe_issue_rmw_valid_s3 (rmw_late_valid[0]),
      .pipe_issue_rmw_bank_s3  (bank_of(rmw_late_set[0])),
      .pipe_issue_reject_s2    (reject_s2 && is_port_s2),
      .pipe_issue_port_s2      (slot_s2_q.port),
      .pipe_issue_set_s2       (issue_set_s2_q),
      .out_issue_offer         (out_offer),
      .out_issue_set           (out_set),
      .issue_pipe_gnt_s0       (gnt_s0),
      .issue_pipe_valid_s0     (issue_s0),
      .issue_pipe_squash_s0    (squash_s0),
      .issue_pipe_rsp_s0       (src_rsp_s0),
      .issue_pipe_port_s0      (src_port_s0),
      .issue_pipe_halves_s0    (src_halves_s0),
      .issue_pipe_slot_s0      (slot_s0),
      .issue_pipe_slot_data_s0 (slot_data_s0),
      .issue_pipe_set_s0       (set_s0),
      .issue_pipe_fwd_hit_s0   (fwd_hit_s0)
  );

  assign tag_mshr_install_take_s0 = gnt_s0[SrcInstall];
  assign tag_mshr_replay_take_s0 = gnt_s0[SrcReplay];
  // A grant of the lane's offer is an empty slot, so the walker keeps its own offer
  assign out_gnt_s0 = gnt_s0[SrcWalk] && out_offer;
  assign tag_walk_take_s0 = gnt_s0[SrcWalk] && !out_offer;
  assign slice_xbar_req_issue = gnt_s0[SrcPort+:NumPorts];

  // A reject at S2 squashes the younger slot of its queue in S1
  assign squash_s1 = reject_s2 && is_port_s2 && (slot_s1_q.kind == SlotPort) &&
      (slot_s1_q.port == slot_s2_q.port);

  // Write the tag of an install, read every way for other slots. Each way keeps
  // an enable of its own, so that no one net drives the macros of every way.
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      tag_ram_we[way] = gnt_s0[SrcInstall] && (mshr_tag_install.way == way_idx_t'(way));
      tag_ram_en[way] = issue_s0 && (!gnt_s0[SrcInstall] || tag_ram_we[way]);
    end
  end

  assign tag_ram_wdata.part = mshr_tag_install.part;
  assign tag_ram_wdata.tag  = tag_of(mshr_tag_install.line_addr);

  for (genvar way = 0; way < NumWays; way++) begin : g_tag_ram
    lnd_ram_sp #(
        .Depth(SetsPerSlice),
        .Width($bits(tag_entry_t))
    ) u_tag_ram (
        .clk  (clk),
        .en   (tag_ram_en[way]),
        .we   (tag_ram_we[way]),
        .addr (set_s0),
        .wdata(tag_ram_wdata),
        .rdata(tag_ram_rdata_s1[way])
    );
  end

  // Give the state RAM write port to the clear, then to S2
  assign state_ram_wr_en   = clear_busy_q || state_we_s2;
  assign state_ram_wr_addr = clear_busy_q ? clear_set_q : set_s2[SetBits-1:0];
  assign state_ram_wr_data = clear_busy_q ? '0 : state_new_s2;

  lnd_ram_1r1w #(
      .Depth(SetsPerSlice),
      .Width($bits(set_state_t))
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (state_ram_wr_en),
      .wr_addr(state_ram_wr_addr),
      .wr_data(state_ram_wr_data),
      .rd_en  (issue_s0),
      .rd_addr(set_s0),
      .rd_data(state_ram_rdata_s1)
  );

  // Register the slot into S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= issue_s0 && !squash_s0 && !out_gnt_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_s0) begin
      slot_s1_q <= slot_s0;
      slot_data_s1_q <= slot_data_s0;
      walk_low_ge_s1_q <= walk_low_ge_s0;
      walk_low_le_s1_q <= walk_low_le_s0;
    end
  end

  // Keep copies of the S1 and S2 sets for the S0 compares. The lookups, the state write and
  // the decision load the slots' line addresses with 40 to 100 pins a bit, and the S0
  // compares lead through the grant into the MSHR install and replay offers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_set_s1_q <= '0;
      issue_set_s2_q <= '0;
    end else begin
      if (issue_s0) begin
        issue_set_s1_q <= set_idx_t'(set_s0);
      end
      if (valid_s1_q) begin
        issue_set_s2_q <= issue_set_s1_q;
      end
    end
  end

  // Compare the set part of the walker's line with the range at S0, so that S1
  // compares only tags. The set part counts only where the tag equals that of
  // the bound, so the slice bits are rebuilt with the bound's tag.
  always_comb begin
    logic [LowBits-1:0] lo_low;
    logic [LowBits-1:0] hi_low;
    lo_low = LowBits'(line_of(tag_of(walk_tag_cmd.lo), ram_addr_t'(walk_tag_slot.set)));
    hi_low = LowBits'(line_of(tag_of(walk_tag_cmd.hi), ram_addr_t'(walk_tag_slot.set)));
    walk_low_ge_s0 = lo_low >= walk_tag_cmd.lo[LowBits-1:0];
    walk_low_le_s0 = hi_low <= walk_tag_cmd.hi[LowBits-1:0];
  end

  assign set_s1 = set_idx(slot_s1_q.hdr.line_addr);
  assign rsp_s1 = valid_s1_q && ((slot_s1_q.kind == SlotPort) ? !slot_s1_q.hdr.write :
      ((slot_s1_q.kind == SlotReplay) && !slot_s1_q.ack && !slot_s1_q.prefill));
  assign fwd_use_s1 = fwd_valid_q && fwd_hit_q;

  for (genvar way = 0; way < NumWays; way++) begin : g_tag_s1
    assign tags_s1[way]   = tag_ram_rdata_s1[way].tag;
    assign owners_s1[way] = tag_ram_rdata_s1[way].part;
  end

  // Compare tags, find the walked lines and choose the victim
  lnd_tag_pipe_lookup #(
      .SetsPerSlice(SetsPerSlice)
  ) u_lookup (
      .pipe_lookup_line_s1        (slot_s1_q.hdr.line_addr),
      .pipe_lookup_mask_s1        (slot_s1_q.hdr.mask),
      .pipe_lookup_walk_s1        (slot_s1_q.kind == SlotWalk),
      .pipe_lookup_skip_s1        (out_skip_s1),
      .pipe_lookup_low_ge_s1      (walk_low_ge_s1_q),
      .pipe_lookup_low_le_s1      (walk_low_le_s1_q),
      .walk_lookup_cmd            (walk_tag_cmd),
      .ram_lookup_state_s1        (state_ram_rdata_s1),
      .fwd_lookup_state           (fwd_state_q),
      .fwd_lookup_use_s1          (fwd_use_s1),
      .ram_lookup_tag_s1          (tags_s1),
      .ram_lookup_owner_s1        (owners_s1),
      .lookup_pipe_state_s1       (state_s1),
      .lookup_pipe_hit_s1         (hit_s1),
      .lookup_pipe_hit_way_s1     (hit_way_s1),
      .lookup_pipe_walk_match_s1  (walk_match_s1),
      .lookup_pipe_walk_dirty_s1  (walk_dirty_s1),
      .lookup_pipe_walk_pick_s1   (walk_pick_s1),
      .lookup_pipe_walk_way_s1    (walk_way_s1),
      .lookup_pipe_victim_found_s1(victim_found_s1),
      .lookup_pipe_victim_way_s1  (victim_way_s1),
      .lookup_pipe_victim_dirty_s1(victim_dirty_s1),
      .lookup_pipe_victim_rrpv_s1 (victim_rrpv_s1),
      .lookup_pipe_evict_sel_s1   (evict_sel_s1)
  );

  // Look up the MSHRs and the eviction buffer
  assign tag_mshr_lookup_addr_s1  = slot_s1_q.hdr.line_addr;
  assign tag_evict_lookup_addr_s1 = slot_s1_q.hdr.line_addr;

  // Drop a match on an entry that retires in this cycle. The eviction buffer
  // already leaves an entry that has its B out of the lookup, and only such an
  // entry retires, so the match is kept exact without a check at S2.
  always_comb begin
    evict_match_s1 = evict_tag_match_s1;
    if (evict_tag_retire_valid && (evict_tag_retire_idx == evict_tag_match_s1.idx)) begin
      evict_match_s1.hit_full = 1'b0;
      evict_match_s1.hit_partial = 1'b0;
    end
  end

  // Close an MSHR to merges once its install is offered
  always_comb begin
    mshr_match_s1 = mshr_tag_match_s1;
    if (mshr_tag_install_valid && (mshr_tag_install.idx == mshr_tag_match_s1.idx)) begin
      mshr_match_s1.open = 1'b0;
    end
  end

  // Work out from the slot alone whether a miss allocates, and whether an
  // eviction entry would take the slot's own line (a write around the cache),
  // so that neither waits for the S2 decision
  assign allocating_s1 = (slot_s1_q.hdr.mask != '0) && !(rsp_s1 && slot_s1_q.hdr.consume_once);
  // Read the MSHR of an install or a buffered replay at S1. Its line, head
  // target and target count stay as they are from the offer of the install or
  // replay until its S2, so S2 starts from registers.
  assign tag_mshr_read_idx_s2 = slot_s1_q.mshr;
  assign buffered_s1 = (slot_s1_q.kind == SlotInstall) ||
      ((slot_s1_q.kind == SlotReplay) && slot_s1_q.buffered);

  assign own_line_s1 = (slot_s1_q.kind == SlotPort) && slot_s1_q.hdr.write &&
      (slot_s1_q.hdr.mask == '0);

  // Register the lookup into S2, with every way's tag and owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q      <= 1'b0;
      is_port_s2_q    <= 1'b0;
      is_replay_s2_q  <= 1'b0;
      is_install_s2_q <= 1'b0;
      is_walk_s2_q    <= 1'b0;
      is_prefill_s2_q <= 1'b0;
    end else begin
      valid_s2_q      <= valid_s1_q && !squash_s1;
      is_port_s2_q    <= valid_s1_q && !squash_s1 && (slot_s1_q.kind == SlotPort);
      is_replay_s2_q  <= valid_s1_q && (slot_s1_q.kind == SlotReplay);
      is_install_s2_q <= valid_s1_q && (slot_s1_q.kind == SlotInstall);
      is_walk_s2_q    <= valid_s1_q && (slot_s1_q.kind == SlotWalk);
      is_prefill_s2_q <= valid_s1_q && (slot_s1_q.kind == SlotPrefill);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      slot_s2_q       <= slot_s1_q;
      slot_data_s2_q  <= slot_data_s1_q;
      mshr_dirty_s2_q <= mshr_tag_read_dirty_s2;
      mshr_head_s2_q  <= mshr_tag_read_head_s2;
      mshr_last_s2_q  <= mshr_tag_read_last_s2;
      if (buffered_s1) begin
        slot_data_s2_q.data <= mshr_tag_read_data_s2;
      end
      state_s2_q        <= state_s1;
      hit_s2_q          <= |hit_s1;
      hit_way_s2_q      <= hit_way_s1;
      mshr_match_s2_q   <= mshr_match_s1;
      evict_match_s2_q  <= evict_match_s1;
      victim_way_s2_q   <= victim_way_s1;
      victim_dirty_s2_q <= victim_dirty_s1;
      victim_rrpv_s2_q  <= victim_rrpv_s1;
      walk_match_s2_q   <= walk_match_s1;
      walk_dirty_s2_q   <= walk_dirty_s1;
      walk_pick_s2_q    <= walk_pick_s1;
      walk_way_s2_q     <= walk_way_s1;
      evict_sel_s2_q    <= evict_sel_s1;
      allocating_s2_q   <= allocating_s1;
      full_line_s2_q    <= &slot_data_s1_q.strb;
      own_line_s2_q     <= own_line_s1;
      tags_s2_q         <= tags_s1;
      owners_s2_q       <= owners_s1;
    end
  end

  // Check again that the MSHR takes merges, because a failed fill sends it to
  // Replay without an install in the cycle after the S1 lookup
  always_comb begin
    mshr_match_s2 = mshr_match_s2_q;
    mshr_match_s2.open = mshr_match_s2_q.open && mshr_tag_open[mshr_match_s2_q.idx];
  end

  // Select the line of the victim or walked way
  always_comb begin
    evict_tag_s2 = '0;
    for (int way = 0; way < NumWays; way++) begin
      evict_tag_s2 = evict_tag_s2 | (evict_sel_s2_q[way] ? tags_s2_q[way] : '0);
    end
  end

  // Classify the S2 slot
  assign set_s2 = set_idx(slot_s2_q.hdr.line_addr);
  assign evict_line_s2 = line_of(evict_tag_s2, ram_addr_t'(set_s2));
  assign is_port_s2 = is_port_s2_q;
  assign is_replay_s2 = is_replay_s2_q;
  assign is_install_s2 = is_install_s2_q;
  assign is_walk_s2 = is_walk_s2_q;
  assign is_prefill_s2 = is_prefill_s2_q;
  assign write_s2 = is_port_s2 && slot_s2_q.hdr.write;
  assign read_s2 = (is_port_s2 && !slot_s2_q.hdr.write) ||
      (is_replay_s2 && !slot_s2_q.ack && !slot_s2_q.prefill);

  // Decide
  lnd_tag_pipe_decide u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .valid_s1(valid_s1_q),
      .squash_s1(squash_s1),
      .slot_s1(slot_s1_q),
      .hit_s1(|hit_s1),
      .pending_s1(out_match_s1),
      .mshr_hit_s1(mshr_match_s1.hit),
      .mshr_idx_s1(mshr_match_s1.idx),
      .mshr_installed_s1(mshr_match_s1.installed),
      .mshr_read_ports_s1(mshr_match_s1.read_ports),
      .evict_full_s1(evict_match_s1.hit_full),
      .evict_partial_s1(evict_match_s1.hit_partial),
      .victim_found_s1(victim_found_s1),
      .victim_dirty_s1(victim_dirty_s1),
      .allocating_s1(allocating_s1),
      .full_line_s1(&slot_data_s1_q.strb),
      .mshr_head_prefill_s1(mshr_tag_read_head_s2.prefill),
      .is_port_s2(is_port_s2),
      .is_replay_s2(is_replay_s2),
      .is_install_s2(is_install_s2),
      .is_walk_s2(is_walk_s2),
      .write_s2(write_s2),
      .allocating_s2(allocating_s2_q),
      .slot_s2(slot_s2_q),
      .strb_s2(slot_data_s2_q.strb),
      .set_s2(set_s2),
      .state_s2(state_s2_q),
      .hit_way_s2(hit_way_s2_q),
      .mshr_match_s2(mshr_match_s2),
      .evict_match_s2(evict_match_s2_q),
      .victim_way_s2(victim_way_s2_q),
      .victim_rrpv_s2(victim_rrpv_s2_q),
      .evict_line_s2(evict_line_s2),
      .walk_clean(walk_tag_cmd.clean),
      .walk_invalidate(walk_tag_cmd.invalidate),
      .walk_match_s2(walk_match_s2_q),
      .walk_dirty_s2(walk_dirty_s2_q),
      .walk_pick_s2(walk_pick_s2_q),
      .walk_way_s2(walk_way_s2_q),
      .holder_valid(holder_valid_q),
      .holder_port(holder_port_q),
      .walk_claim(walk_claim_q),
      .walk_room(out_room),
      .mshr_tag_free_count(mshr_tag_free_count),
      .mshr_tag_free_idx(mshr_tag_free_idx),
      .mshr_dirty_s2(mshr_dirty_s2_q),
      .mshr_head_s2(mshr_head_s2_q),
      .mshr_last_s2(mshr_last_s2_q),
      .mshr_tag_install_valid(mshr_tag_install_valid),
      .mshr_tag_install_idx(mshr_tag_install.idx),
      .evict_tag_free_count(evict_tag_free_count),
      .evict_tag_alloc_idx_s2(evict_tag_alloc_idx_s2),
      .accept_s2(accept_s2),
      .pool_reject_s2(pool_reject_s2),
      .mshr_short_s2(mshr_short_s2),
      .evict_short_s2(evict_short_s2),
      .responds_s2(responds_s2),
      .pop_s2(pop_s2),
      .installed_s2(installed_s2),
      .state_we_s2(state_we_s2),
      .state_new_s2(state_new_s2),
      .data_op_s2(data_op_s2),
      .tag_mshr_op_valid_s2(tag_mshr_op_valid_s2),
      .tag_mshr_op_s2(tag_mshr_op_s2),
      .tag_evict_alloc_valid_s2(tag_evict_alloc_valid_s2),
      .walk_left_s2(walk_left_s2),
      .walk_out_ways_s2(walk_out_ways_s2),
      .walk_reserve_s2(tag_evict_reserve_s2),
      .pf_done_s2(pf_done_s2),
      .pf_err_s2(pf_err_s2),
      .hit_served_s2(hit_served_s2),
      .count_inc_s2(count_inc_s2),
      .count_dec_s2(count_dec_s2)
  );

  assign reject_s2 = valid_s2_q && !accept_s2;

  // Give the eviction buffer a line that does not depend on the decision: the
  // slot's own line for a write around the cache, else the victim or walked line
  assign tag_evict_alloc_s2.line_addr = own_line_s2_q ? slot_s2_q.hdr.line_addr : evict_line_s2;
  assign tag_evict_alloc_s2.partial = own_line_s2_q && !full_line_s2_q;
  assign rsp_s2 = read_s2;

  // Give a write its data for an MSHR merge or allocation
  assign tag_mshr_wdata_s2 = slot_data_s2_q.data;
  assign tag_mshr_wstrb_s2 = slot_data_s2_q.strb;

  // Commit or rewind the queue of a port slot
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      slice_xbar_req_commit[port] = is_port_s2 && accept_s2 && (slot_s2_q.port == port_idx_t'(port));
      slice_xbar_req_rewind[port] = is_port_s2 && !accept_s2 && (slot_s2_q.port == port_idx_t'(port));
    end
  end

  // Hold rejected queues, and count the response credits
  lnd_tag_pipe_flow #(
      .RspQueueDepth(RspQueueDepth),
      .CreditWidth  (CreditWidth)
  ) u_flow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_flow_gnt_s0         (gnt_s0),
      .pipe_flow_src_rsp_s0     (src_rsp_s0),
      .pipe_flow_src_port_s0    (src_port_s0),
      .pipe_flow_src_halves_s0  (src_halves_s0),
      .pipe_flow_squash_s0      (squash_s0),
      .pipe_flow_issue          (slice_xbar_req_issue),
      .pipe_flow_valid_s1       (valid_s1_q),
      .pipe_flow_squash_s1      (squash_s1),
      .pipe_flow_rsp_s1         (rsp_s1),
      .pipe_flow_port_s1        (slot_s1_q.port),
      .pipe_flow_halves_s1      (slot_s1_q.hdr.halves),
      .pipe_flow_valid_s2       (valid_s2_q),
      .pipe_flow_port_slot_s2   (is_port_s2),
      .pipe_flow_prefill_slot_s2(is_prefill_s2),
      .pipe_flow_port_s2        (slot_s2_q.port),
      .pipe_flow_halves_s2      (slot_s2_q.hdr.halves),
      .pipe_flow_rsp_s2         (rsp_s2),
      .pipe_flow_accept_s2      (accept_s2),
      .pipe_flow_responds_s2    (responds_s2),
      .pipe_flow_pool_reject_s2 (pool_reject_s2),
      .pipe_flow_mshr_short_s2  (mshr_short_s2),
      .pipe_flow_evict_short_s2 (evict_short_s2),
      .pipe_flow_pop_s2         (pop_s2),
      .pipe_flow_installed_s2   (installed_s2),
      .pipe_flow_walk_claim     (walk_claim_q),
      .pipe_flow_out_alloc      (tag_evict_out_alloc_valid),
      .pipe_flow_rewind         (slice_xbar_req_rewind),
      .mshr_flow_free_count     (mshr_tag_free_count),
      .evict_flow_free_count    (evict_tag_free_count),
      .evict_flow_retire_valid  (evict_tag_retire_valid),
      .xbar_flow_rsp_credit     (xbar_slice_rsp_credit),
      .wake_s2                  (wake_s2),
      .blocked_q                (blocked_q),
      .pool_ready               (pool_ready),
      .holder_valid_q           (holder_valid_q),
      .holder_port_q            (holder_port_q),
      .pf_busy_q                (pf_busy_q),
      .pf_blocked_q             (pf_blocked_q),
      .pf_pool_ready            (pf_pool_ready),
      .credit_q                 (credit_q),
      .credit_ok_q              (credit_ok_q)
  );

  assign tag_mshr_wake = wake_s2;
  assign tag_pf_pop = is_prefill_s2 && accept_s2;
  assign tag_mshr_credit_ok = credit_ok_q;

  // A walk slot refused an eviction entry for a dirty line claims the next one.
  // The claim ends when a walk slot takes an entry, or when a later visit finds
  // nothing left to write back. A first visit of a set without dirty lines
  // leaves it, so that the walk keeps its turn while it passes clean sets.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_claim_q <= 1'b0;
    end else if (is_walk_s2 && ((walk_dirty_s2_q != '0) || slot_s2_q.again)) begin
      walk_claim_q <= (walk_left_s2 != '0) && !tag_evict_alloc_valid_s2;
    end
  end

  // Hand the further lines a walk slot took to the read-out lane
  assign walk_out_push_s2 = is_walk_s2 && (walk_out_ways_s2 != '0);

  lnd_tag_pipe_readout #(
      .SliceIndex  (SliceIndex),
      .SetsPerSlice(SetsPerSlice)
  ) u_readout (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_out_push_s2         (walk_out_push_s2),
      .pipe_out_set_s2          (set_s2),
      .pipe_out_ways_s2         (walk_out_ways_s2),
      .pipe_out_tags_s2         (tags_s2_q),
      .pipe_out_set_s1          (issue_set_s1_q),
      .pipe_out_tag_s1          (tag_of(slot_s1_q.hdr.line_addr)),
      .pipe_out_walk_valid_s0   (walk_tag_valid),
      .pipe_out_gnt_s0          (gnt_s0[SrcWalk]),
      .pipe_out_s3_valid        (tag_data_req_valid_s3),
      .pipe_out_s3_set          (tag_data_req_s3.set),
      .pipe_out_s3_evict        (pipe_s3_evict),
      .pipe_out_s6_valid        (tag_data_wr_valid_s6),
      .pipe_out_s6_set          (tag_data_wr_s6.set),
      .pipe_out_ecc_err_s5      (pipe_ecc_err_s5),
      .pipe_out_ecc_corr_s5     (pipe_ecc_corr_s5),
      .out_pipe_room            (out_room),
      .out_pipe_busy            (tag_walk_busy),
      .out_pipe_offer           (out_offer),
      .out_pipe_set             (out_set),
      .out_pipe_skip_s1         (out_skip_s1),
      .out_pipe_match_s1        (out_match_s1),
      .tag_evict_out_alloc_valid(tag_evict_out_alloc_valid),
      .tag_evict_out_alloc_line (tag_evict_out_alloc_line),
      .evict_tag_out_alloc_idx  (evict_tag_out_alloc_idx),
      .tag_data_out_offer       (tag_data_out_offer),
      .tag_data_out_valid       (tag_data_out_valid),
      .tag_data_out_set         (tag_data_out_set),
      .tag_data_out_way         (tag_data_out_way),
      .data_tag_out_valid       (data_tag_out_valid),
      .data_tag_out             (data_tag_out),
      .out_data_valid           (out_data_valid),
      .out_data_idx             (out_data_idx),
      .out_data                 (out_data),
      .out_ecc_err_valid        (out_ecc_err_valid),
      .out_ecc_err_line         (out_ecc_err_line),
      .out_ecc_corr_valid       (out_ecc_corr_valid)
  );

  // Keep the S2 state write for the slot two behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else begin
      fwd_valid_q <= valid_s2_q && state_we_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q && state_we_s2) begin
      fwd_state_q <= state_new_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hit_q <= 1'b0;
    end else begin
      fwd_hit_q <= fwd_hit_s0;
    end
  end

  // Report walk results, finished prefills and counter events
  lnd_tag_pipe_report u_report (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_report_walk_s2      (is_walk_s2),
      .pipe_report_set_s2       (set_s2),
      .pipe_report_walk_left_s2 (walk_left_s2),
      .pipe_report_walk_found_s2(walk_dirty_s2_q != '0),
      .pipe_report_pf_done_s2   (pf_done_s2),
      .pipe_report_pf_err_s2    (pf_err_s2),
      .pipe_report_hit_s2       (hit_served_s2),
      .pipe_report_inc_s2       (count_inc_s2),
      .pipe_report_part_s2      (slot_s2_q.hdr.part),
      .pipe_report_dec_s2       (count_dec_s2),
      .pipe_report_owner_s2     (owners_s2_q),
      .tag_walk_rsp_valid       (tag_walk_rsp_valid),
      .tag_walk_rsp             (tag_walk_rsp),
      .tag_pf_done_valid        (tag_pf_done_valid),
      .tag_pf_done_err          (tag_pf_done_err),
      .tag_count_hit_valid      (tag_count_hit_valid),
      .tag_count_hit_part       (tag_count_hit_part),
      .tag_count_inc_valid      (tag_count_inc_valid),
      .tag_count_inc_part       (tag_count_inc_part),
      .tag_count_dec_ways       (tag_count_dec_ways),
      .tag_count_dec_owner      (tag_count_dec_owner)
  );

  // Track partial writes on their way to the S6 write
  assign rmw_valid[0] = valid_s1_q && (slot_s1_q.kind == SlotPort) && slot_s1_q.hdr.write &&
      slot_s1_q.hdr.partial;
  assign rmw_set[0] = issue_set_s1_q;
  assign rmw_valid[1] = write_s2 && slot_s2_q.hdr.partial;
  assign rmw_set[1] = issue_set_s2_q;
  assign rmw_valid[4:2] = rmw_late_valid;
  assign rmw_set[4:2] = rmw_late_set;

  // Run S3 to S6
  lnd_tag_pipe_data u_data (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_data_valid_s2     (valid_s2_q && accept_s2),
      .pipe_data_op_s2        (data_op_s2),
      .pipe_data_line_s2      (slot_data_s2_q),
      .tag_data_req_valid_s3  (tag_data_req_valid_s3),
      .tag_data_req_s3        (tag_data_req_s3),
      .tag_data_wr_valid_s6   (tag_data_wr_valid_s6),
      .tag_data_wr_s6         (tag_data_wr_s6),
      .data_tag_rsp_valid_s5  (data_tag_rsp_valid_s5),
      .data_tag_rsp_s5        (data_tag_rsp_s5),
      .slice_xbar_rsp_valid   (slice_xbar_rsp_valid),
      .slice_xbar_rsp_beat    (slice_xbar_rsp_beat),
      .slice_xbar_wack_valid  (slice_xbar_wack_valid),
      .slice_xbar_wack        (slice_xbar_wack),
      .mshr_data_ack_valid    (mshr_tag_ack_valid),
      .mshr_data_ack          (mshr_tag_ack),
      .data_mshr_ack_take     (tag_mshr_ack_take),
      .tag_evict_data_valid_s6(tag_evict_data_valid_s6),
      .tag_evict_data_idx_s6  (tag_evict_data_idx_s6),
      .tag_evict_data_s6      (tag_evict_data_s6),
      .tag_evict_strb_s6      (tag_evict_strb_s6),
      .tag_ctrl_ecc_err_valid (tag_ctrl_ecc_err_valid),
      .tag_ctrl_ecc_err       (tag_ctrl_ecc_err),
      .tag_ctrl_ecc_corr_valid(tag_ctrl_ecc_corr_valid),
      .data_pipe_rmw_valid    (rmw_late_valid),
      .data_pipe_rmw_set      (rmw_late_set),
      .data_pipe_evict_s3     (pipe_s3_evict),
      .data_pipe_ecc_err_s5   (pipe_ecc_err_s5),
      .data_pipe_ecc_corr_s5  (pipe_ecc_corr_s5),
      .out_data_valid         (out_data_valid),
      .out_data_idx           (out_data_idx),
      .out_data               (out_data),
      .out_ecc_err_valid      (out_ecc_err_valid),
      .out_ecc_err_line       (out_ecc_err_line),
      .out_ecc_corr_valid     (out_ecc_corr_valid)
  );

endmodule
