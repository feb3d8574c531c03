// MSHR hazard proof harness

module lnd_mshr_formal
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input logic                             clk,
    // slot sources at S0
    input logic                             take_install,
    input logic                             take_replay,
    input logic                             take_other,
    input logic                             other_prefill,
    input port_idx_t                        other_port,
    input req_hdr_t                         other_hdr,
    input logic                             squash_s1_free,
    // tag and eviction lookups at S1
    input logic                             hit_s1,
    input way_idx_t                         hit_way_s1,
    input logic                             evict_full_s1,
    input logic                             evict_partial_s1,
    input logic                             full_line_s1,
    input evict_idx_t                       evict_idx_s1,
    input line_strb_t                       strb_s1,
    // resources and the rest of the slice
    input logic                             holder_valid,
    input port_idx_t                        holder_port,
    input logic                             walk_claim,
    input logic       [EvictCountWidth-1:0] evict_free_count,
    input evict_idx_t                       evict_alloc_idx,
    input line_addr_t                       evict_line_s2,
    input line_data_t                       wdata_s2,
    input line_strb_t                       wstrb_s2,
    input logic                             wake,
    input logic       [       NumPorts-1:0] credit_ok,
    input logic                             copy_valid,
    input mshr_idx_t                        copy_mshr,
    input line_data_t                       copy_data,
    input logic                             ar_ready,
    input logic                             r_valid,
    input mshr_idx_t                        r_id,
    input logic                             r_beat,
    input logic       [      DataWidth-1:0] r_data,
    input logic                             r_err,
    input logic                             ack_block,
    // write target chosen for the acknowledgement check
    input logic                             watch_pick
);

  localparam int SetBits = SetIdxWidth;
  localparam int NumSets = 1 << SetBits;

  logic                               rst_n;
  logic                               reset_done_q = 1'b0;

  // MSHR ports
  mshr_match_t                        match_s1;
  logic          [      NumMshrs-1:0] mshr_open;
  logic          [MshrCountWidth-1:0] free_count;
  mshr_idx_t                          free_idx;
  logic                               op_valid_s2;
  mshr_op_t                           op_s2;
  mshr_idx_t                          read_idx;
  line_data_t                         read_data;
  logic                               read_dirty;
  mshr_target_t                       read_head;
  logic                               read_last;
  logic                               install_valid;
  mshr_install_t                      install;
  logic                               replay_valid;
  mshr_replay_t                       replay;
  logic                               install_take;
  logic                               replay_take;
  logic                               ack_valid;
  mshr_ack_t                          ack;
  logic                               ack_take;

  // Pipeline registers
  logic                               issue_s0;
  slot_t                              slot_s0;
  logic                               valid_s1_q;
  slot_t                              slot_s1_q;
  line_strb_t                         strb_s1_q;
  logic                               squash_s1;
  mshr_match_t                        mshr_match_s1;
  logic                               rsp_s1;
  logic                               allocating_s1;
  set_idx_t                           set_s1;
  set_state_t                         state_s1;
  logic                               victim_found_s1;
  way_mask_t                          victim_pick_s1;
  way_idx_t                           victim_way_s1;
  logic                               victim_dirty_s1;
  rrpv_vec_t                          victim_rrpv_s1;

  logic                               valid_s2_q;
  logic                               is_port_s2_q;
  logic                               is_replay_s2_q;
  logic                               is_install_s2_q;
  slot_t                              slot_s2_q;
  line_strb_t                         strb_s2_q;
  set_state_t                         state_s2_q;
  way_idx_t                           hit_way_s2_q;
  mshr_match_t                        mshr_match_s2_q;
  mshr_match_t                        mshr_match_s2;
  evict_match_t                       evict_match_s2_q;
  way_idx_t                           victim_way_s2_q;
  rrpv_vec_t                          victim_rrpv_s2_q;
  logic                               allocating_s2_q;
  logic                               mshr_dirty_s2_q;
  mshr_target_t                       mshr_head_s2_q;
  logic                               mshr_last_s2_q;
  set_idx_t                           set_s2;
  logic                               write_s2;

  // Decision outputs
  logic                               state_we_s2;
  set_state_t                         state_new_s2;
  logic                               accept_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               pool_reject_s2;
  logic                               mshr_short_s2;
  logic                               evict_short_s2;
  logic                               responds_s2;
  logic                               pop_s2;
  logic                               installed_s2;
  data_op_t                           data_op_s2;
  logic                               evict_alloc_valid_s2;
  way_mask_t                          walk_left_s2;
  logic                               pf_done_s2;
  logic                               pf_err_s2;
  logic                               hit_served_s2;
  logic                               count_inc_s2;
  way_mask_t                          count_dec_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Set state of the reduced slice, read at S1 and written at S2
  set_state_t    [       NumSets-1:0] state_q;

  // Install history of each MSHR since its allocation or re-arm
  logic          [      NumMshrs-1:0] install_taken_q;

  // Release reset after the first cycle
  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // MSHRs under proof
  lnd_mshr u_mshr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tag_mshr_lookup_addr_s1 (slot_s1_q.hdr.line_addr),
      .mshr_tag_match_s1       (match_s1),
      .mshr_tag_open           (mshr_open),
      .mshr_tag_free_count     (free_count),
      .mshr_tag_free_idx       (free_idx),
      .tag_mshr_op_valid_s2    (op_valid_s2),
      .tag_mshr_op_s2          (op_s2),
      .tag_mshr_wdata_s2       (wdata_s2),
      .tag_mshr_wstrb_s2       (wstrb_s2),
      .tag_mshr_read_idx_s2    (read_idx),
      .mshr_tag_read_data_s2   (read_data),
      .mshr_tag_read_dirty_s2  (read_dirty),
      .mshr_tag_read_head_s2   (read_head),
      .mshr_tag_read_last_s2   (read_last),
      .mshr_tag_install_valid  (install_valid),
      .mshr_tag_install        (install),
      .tag_mshr_install_take_s0(install_take),
      .mshr_tag_replay_valid   (replay_valid),
      .mshr_tag_replay         (replay),
      .tag_mshr_replay_take_s0 (replay_take),
      .tag_mshr_wake           (wake),
      .tag_mshr_credit_ok      (credit_ok),
      .mshr_tag_credit_wait    (),
      .mshr_tag_ack_valid      (ack_valid),
      .mshr_tag_ack            (ack),
      .tag_mshr_ack_take       (ack_take),
      .mshr_tag_ack_wait       (),
      .mshr_evict_pin_valid    (),
      .mshr_evict_pin_idx      (),
      .mshr_evict_copy_valid   (),
      .mshr_evict_copy_idx     (),
      .mshr_evict_copy_mshr    (),
      .evict_mshr_copy_valid   (copy_valid),
      .evict_mshr_copy_mshr    (copy_mshr),
      .evict_mshr_copy_data    (copy_data),
      .mshr_evict_ar_valid     (),
      .evict_mshr_ar_ready     (ar_ready),
      .mshr_evict_ar_addr      (),
      .mshr_evict_ar_id        (),
      .evict_mshr_r_valid      (r_valid),
      .evict_mshr_r_id         (r_id),
      .evict_mshr_r_beat       (r_beat),
      .evict_mshr_r_data       (r_data),
      .evict_mshr_r_err        (r_err)
  );

  // Build the S0 slot as the issue stage does: install, replay, then a port or prefill slot
  always_comb begin
    install_take = take_install && install_valid;
    replay_take = take_replay && replay_valid && !install_take;
    issue_s0 = install_take || replay_take || take_other;
    slot_s0 = '0;
    if (install_take) begin
      slot_s0.kind = SlotInstall;
      slot_s0.hdr.line_addr = install.line_addr;
      slot_s0.hdr.part = install.part;
      slot_s0.mshr = install.idx;
      slot_s0.way = install.way;
    end else if (replay_take) begin
      slot_s0.kind = SlotReplay;
      slot_s0.port = replay.target.port;
      slot_s0.hdr.line_addr = replay.line_addr;
      slot_s0.hdr.tag = replay.target.tag;
      slot_s0.hdr.halves = replay.target.halves;
      slot_s0.hdr.consume_once = replay.target.consume_once;
      slot_s0.mshr = replay.idx;
      slot_s0.way = replay.way;
      slot_s0.ack = replay.target.write;
      slot_s0.prefill = replay.target.prefill;
      slot_s0.last = replay.last;
      slot_s0.fill_err = replay.fill_err;
      slot_s0.buffered = !replay.allocating;
    end else if (other_prefill) begin
      slot_s0.kind = SlotPrefill;
      slot_s0.hdr.line_addr = other_hdr.line_addr;
      slot_s0.hdr.part = other_hdr.part;
      slot_s0.hdr.mask = other_hdr.mask;
    end else begin
      slot_s0.kind = SlotPort;
      slot_s0.port = other_port;
      slot_s0.hdr  = other_hdr;
    end
  end

  // Send the offered acknowledgement unless S6 acknowledges on its port
  assign ack_take = ack_valid && !ack_block;

  // Keep same-set slots two cycles apart, as the S0 arbiter does
  always_comb begin
    if (rst_n && issue_s0 && valid_s1_q) begin
      assume (set_of(slot_s0.hdr.line_addr, SetBits) != set_s1);
    end
  end

  // Register the slot into S1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= issue_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_s0) begin
      slot_s1_q <= slot_s0;
      strb_s1_q <= strb_s1;
    end
  end

  // Look up at S1, closing an MSHR whose install is offered
  assign squash_s1 = squash_s1_free && (slot_s1_q.kind == SlotPort);
  assign set_s1 = set_of(slot_s1_q.hdr.line_addr, SetBits);
  assign state_s1 = state_q[set_s1];
  assign rsp_s1 = valid_s1_q && ((slot_s1_q.kind == SlotPort) ? !slot_s1_q.hdr.write :
      ((slot_s1_q.kind == SlotReplay) && !slot_s1_q.ack && !slot_s1_q.prefill));
  assign allocating_s1 = (slot_s1_q.hdr.mask != '0) && !(rsp_s1 && slot_s1_q.hdr.consume_once);
  assign read_idx = slot_s1_q.mshr;

  always_comb begin
    mshr_match_s1 = match_s1;
    if (install_valid && (install.idx == match_s1.idx)) begin
      mshr_match_s1.open = 1'b0;
    end
  end

  lnd_tag_pipe_victim u_victim (
      .state_victim_state_s1(state_s1),
      .req_victim_mask_s1   (slot_s1_q.hdr.mask),
      .victim_tag_found_s1  (victim_found_s1),
      .victim_tag_pick_s1   (victim_pick_s1),
      .victim_tag_way_s1    (victim_way_s1),
      .victim_tag_dirty_s1  (victim_dirty_s1),
      .victim_tag_rrpv_s1   (victim_rrpv_s1)
  );

  // Register the lookup into S2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q      <= 1'b0;
      is_port_s2_q    <= 1'b0;
      is_replay_s2_q  <= 1'b0;
      is_install_s2_q <= 1'b0;
    end else begin
      valid_s2_q      <= valid_s1_q && !squash_s1;
      is_port_s2_q    <= valid_s1_q && !squash_s1 && (slot_s1_q.kind == SlotPort);
      is_replay_s2_q  <= valid_s1_q && (slot_s1_q.kind == SlotReplay);
      is_install_s2_q <= valid_s1_q && (slot_s1_q.kind == SlotInstall);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      slot_s2_q <= slot_s1_q;
      strb_s2_q <= strb_s1_q;
      state_s2_q <= state_s1;
      hit_way_s2_q <= hit_way_s1;
      mshr_match_s2_q <= mshr_match_s1;
      evict_match_s2_q <= '{
          hit_full: evict_full_s1,
          hit_partial: evict_partial_s1,
          idx: evict_idx_s1
      };
      victim_way_s2_q <= victim_way_s1;
      victim_rrpv_s2_q <= victim_rrpv_s1;
      allocating_s2_q <= allocating_s1;
      mshr_dirty_s2_q <= read_dirty;
      mshr_head_s2_q <= read_head;
      mshr_last_s2_q <= read_last;
    end
  end

  always_comb begin
    mshr_match_s2 = mshr_match_s2_q;
    mshr_match_s2.open = mshr_match_s2_q.open && mshr_open[mshr_match_s2_q.idx];
  end

  assign set_s2   = set_of(slot_s2_q.hdr.line_addr, SetBits);
  assign write_s2 = is_port_s2_q && slot_s2_q.hdr.write;

  // Decide at S2
  lnd_tag_pipe_decide u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .valid_s1(valid_s1_q),
      .squash_s1(squash_s1),
      .slot_s1(slot_s1_q),
      .hit_s1(hit_s1),
      .mshr_hit_s1(mshr_match_s1.hit),
      .mshr_idx_s1(mshr_match_s1.idx),
      .mshr_installed_s1(mshr_match_s1.installed),
      .mshr_read_ports_s1(mshr_match_s1.read_ports),
      .evict_full_s1(evict_full_s1),
      .evict_partial_s1(evict_partial_s1),
      .victim_found_s1(victim_found_s1),
      .victim_dirty_s1(victim_dirty_s1),
      .allocating_s1(allocating_s1),
      .full_line_s1(full_line_s1),
      .mshr_head_prefill_s1(read_head.prefill),
      .is_port_s2(is_port_s2_q),
      .is_replay_s2(is_replay_s2_q),
      .is_install_s2(is_install_s2_q),
      .is_walk_s2(1'b0),
      .write_s2(write_s2),
      .allocating_s2(allocating_s2_q),
      .slot_s2(slot_s2_q),
      .strb_s2(strb_s2_q),
      .set_s2(set_s2),
      .state_s2(state_s2_q),
      .hit_way_s2(hit_way_s2_q),
      .mshr_match_s2(mshr_match_s2),
      .evict_match_s2(evict_match_s2_q),
      .victim_way_s2(victim_way_s2_q),
      .victim_rrpv_s2(victim_rrpv_s2_q),
      .evict_line_s2(evict_line_s2),
      .walk_clean(1'b0),
      .walk_invalidate(1'b0),
      .walk_match_s2('0),
      .walk_dirty_s2('0),
      .walk_pick_s2('0),
      .walk_way_s2('0),
      .holder_valid(holder_valid),
      .holder_port(holder_port),
      .walk_claim(walk_claim),
      .mshr_tag_free_count(free_count),
      .mshr_tag_free_idx(free_idx),
      .mshr_dirty_s2(mshr_dirty_s2_q),
      .mshr_head_s2(mshr_head_s2_q),
      .mshr_last_s2(mshr_last_s2_q),
      .mshr_tag_install_valid(install_valid),
      .mshr_tag_install_idx(install.idx),
      .evict_tag_free_count(evict_free_count),
      .evict_tag_alloc_idx_s2(evict_alloc_idx),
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
      .tag_mshr_op_valid_s2(op_valid_s2),
      .tag_mshr_op_s2(op_s2),
      .tag_evict_alloc_valid_s2(evict_alloc_valid_s2),
      .walk_left_s2(walk_left_s2),
      .pf_done_s2(pf_done_s2),
      .pf_err_s2(pf_err_s2),
      .hit_served_s2(hit_served_s2),
      .count_inc_s2(count_inc_s2),
      .count_dec_s2(count_dec_s2)
  );

  // Write the set state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (state_we_s2) begin
      state_q[set_s2] <= state_new_s2;
    end
  end

  // Note each install slot taken until the MSHR is allocated or re-armed again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_taken_q <= '0;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        if (op_valid_s2 && (op_s2.idx == mshr_idx_t'(i)) &&
            (op_s2.op inside {MshrOpAlloc, MshrOpRearm})) begin
          install_taken_q[i] <= 1'b0;
        end else if (install_take && (install.idx == mshr_idx_t'(i))) begin
          install_taken_q[i] <= 1'b1;
        end
      end
    end
  end

  // Gather the entry phases
  mshr_phase_e [NumMshrs-1:0] entry_phase;
  logic        [NumMshrs-1:0] replay_busy;

  for (genvar i = 0; i < NumMshrs; i++) begin : g_phase
    assign entry_phase[i] = u_mshr.g_entry[i].u_entry.phase_q;
    assign replay_busy[i] = u_mshr.g_entry[i].u_entry.busy_q;
  end

  // Gather the target lists and acknowledgement queues
  typedef logic [TargetIdxWidth-1:0] target_idx_t;
  typedef logic [TargetCountWidth-1:0] target_count_t;

  target_idx_t   [NumMshrs-1:0]                 entry_head_slot;
  target_idx_t   [NumMshrs-1:0]                 entry_tail_slot;
  logic          [NumMshrs-1:0][MaxTargets-1:0] entry_in_list;
  logic          [NumMshrs-1:0][MaxTargets-1:0] entry_ack_pend;
  logic          [NumMshrs-1:0][MaxTargets-1:0] entry_ack_sent;
  mshr_target_t  [NumMshrs-1:0][MaxTargets-1:0] entry_targets;
  logic          [NumMshrs-1:0]                 entry_ack_req;
  target_idx_t   [NumMshrs-1:0]                 entry_ack_slot;
  mshr_target_t  [NumMshrs-1:0]                 entry_ack_target;
  target_count_t [NumMshrs-1:0]                 entry_acks;
  target_count_t [NumMshrs-1:0]                 entry_count;
  target_count_t [NumMshrs-1:0]                 entry_reads;
  target_count_t [NumMshrs-1:0]                 entry_writes;
  target_count_t [NumMshrs-1:0]                 list_reads;
  target_count_t [NumMshrs-1:0]                 list_writes;

  for (genvar i = 0; i < NumMshrs; i++) begin : g_list
    assign entry_head_slot[i]  = u_mshr.g_entry[i].u_entry.head_q;
    assign entry_tail_slot[i]  = u_mshr.g_entry[i].u_entry.tail;
    assign entry_in_list[i]    = u_mshr.g_entry[i].u_entry.in_list;
    assign entry_ack_pend[i]   = u_mshr.g_entry[i].u_entry.ack_pend_q;
    assign entry_ack_sent[i]   = u_mshr.g_entry[i].u_entry.ack_sent_q;
    assign entry_targets[i]    = u_mshr.g_entry[i].u_entry.targets_q;
    assign entry_ack_req[i]    = u_mshr.g_entry[i].u_entry.ack_req_q;
    assign entry_ack_slot[i]   = u_mshr.g_entry[i].u_entry.ack_slot_q;
    assign entry_ack_target[i] = u_mshr.g_entry[i].u_entry.ack_target_q;
    assign entry_acks[i]       = u_mshr.g_entry[i].u_entry.acks_q;
    assign entry_count[i]      = u_mshr.g_entry[i].u_entry.count_q;
    assign entry_reads[i]      = u_mshr.g_entry[i].u_entry.reads_q;
    assign entry_writes[i]     = u_mshr.g_entry[i].u_entry.writes_q;
  end

  // Count the reads and the write targets not yet handed over in each list
  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      list_reads[i]  = '0;
      list_writes[i] = '0;
      for (int slot = 0; slot < MaxTargets; slot++) begin
        if (entry_in_list[i][slot] && !entry_targets[i][slot].write) begin
          list_reads[i] = list_reads[i] + 1'b1;
        end
        if (entry_in_list[i][slot] && entry_targets[i][slot].write &&
            !entry_ack_pend[i][slot] && !entry_ack_sent[i][slot]) begin
          list_writes[i] = list_writes[i] + 1'b1;
        end
      end
    end
  end

  // Follow one write target, chosen freely when it joins an MSHR, from its merge through its
  // hand-over at the install to its acknowledgement and its exit from the target list. The
  // target is named by its MSHR and list slot, and the list is checked to keep it there.
  logic         watch_live_q;
  logic         watch_owed_q;
  logic         watch_done_q;
  mshr_idx_t    watch_mshr_q;
  target_idx_t  watch_slot_q;
  mshr_target_t watch_target_q;
  logic         watch_on;
  logic         watch_start;
  logic         watch_op;
  logic         watch_installed;
  logic         watch_popped;
  logic         watch_acked;
  logic         watch_replay_take;

  assign watch_on = watch_live_q || watch_owed_q || watch_done_q;
  assign watch_start = !watch_on && watch_pick && op_valid_s2 &&
      (op_s2.op inside {MshrOpAlloc, MshrOpMerge}) && op_s2.target.write;
  assign watch_op = op_valid_s2 && (op_s2.idx == watch_mshr_q);
  assign watch_installed = watch_op && (op_s2.op inside {MshrOpInstalled, MshrOpInstallAck});
  assign watch_popped = watch_op && (op_s2.op == MshrOpPop) &&
      (entry_head_slot[watch_mshr_q] == watch_slot_q);
  assign watch_acked = ack_take && (ack.idx == watch_mshr_q) && (ack.slot == watch_slot_q);
  assign watch_replay_take = replay_take && (replay.idx == watch_mshr_q) &&
      (entry_head_slot[watch_mshr_q] == watch_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_live_q   <= 1'b0;
      watch_owed_q   <= 1'b0;
      watch_done_q   <= 1'b0;
      watch_mshr_q   <= '0;
      watch_slot_q   <= '0;
      watch_target_q <= '0;
    end else if (watch_start) begin
      watch_live_q   <= 1'b1;
      watch_mshr_q   <= op_s2.idx;
      watch_slot_q   <= (op_s2.op == MshrOpAlloc) ? '0 : entry_tail_slot[op_s2.idx];
      watch_target_q <= op_s2.target;
    end else if (watch_live_q && watch_installed) begin
      watch_live_q <= 1'b0;
      watch_owed_q <= 1'b1;
    end else if (watch_live_q && watch_popped) begin
      watch_live_q <= 1'b0;
    end else if (watch_owed_q && watch_acked) begin
      watch_owed_q <= 1'b0;
      watch_done_q <= 1'b1;
    end else if (watch_done_q && (!entry_in_list[watch_mshr_q][watch_slot_q] ||
                                  (watch_op && (op_s2.op == MshrOpAlloc)))) begin
      watch_done_q <= 1'b0;
    end
  end

  // Install and replay slots in flight
  logic install_s1;
  logic replay_s1;
  logic install_s2;
  logic replay_s2;

  assign install_s1 = valid_s1_q && (slot_s1_q.kind == SlotInstall);
  assign replay_s1  = valid_s1_q && (slot_s1_q.kind == SlotReplay);
  assign install_s2 = is_install_s2_q;
  assign replay_s2  = is_replay_s2_q;

  // Properties
  logic duplicate_line;
  logic duplicate_way;
  logic alloc_op;
  logic merge_op;
  logic alloc_line_live;
  logic victim_held;
  logic line_live_s2;
  logic line_installed_s2;
  logic line_reader_s2;
  mshr_idx_t line_mshr_s2;

  // Find the live MSHR of the S2 slot's line, whether its fill is installed, and whether it
  // holds a read target of the slot's port
  always_comb begin
    line_live_s2 = 1'b0;
    line_installed_s2 = 1'b0;
    line_reader_s2 = 1'b0;
    line_mshr_s2 = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (u_mshr.entry_valid[i] && (u_mshr.entry_line_addr[i] == slot_s2_q.hdr.line_addr)) begin
        line_live_s2 = 1'b1;
        line_mshr_s2 = mshr_idx_t'(i);
        line_installed_s2 = (entry_phase[i] == MshrReplay) && u_mshr.entry_allocating[i] &&
            !u_mshr.entry_fill_err[i];
        for (int slot = 0; slot < MaxTargets; slot++) begin
          if (entry_in_list[i][slot] && !entry_targets[i][slot].write &&
              !entry_targets[i][slot].prefill && (entry_targets[i][slot].port == slot_s2_q.port)) begin
            line_reader_s2 = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    duplicate_line = 1'b0;
    duplicate_way = 1'b0;
    alloc_line_live = 1'b0;
    victim_held = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      for (int j = i + 1; j < NumMshrs; j++) begin
        if (u_mshr.entry_valid[i] && u_mshr.entry_valid[j] &&
            (u_mshr.entry_line_addr[i] == u_mshr.entry_line_addr[j])) begin
          duplicate_line = 1'b1;
        end
        if (u_mshr.entry_valid[i] && u_mshr.entry_valid[j] && u_mshr.entry_allocating[i] &&
            u_mshr.entry_allocating[j] && (u_mshr.entry_way[i] == u_mshr.entry_way[j]) &&
            (set_of(
                u_mshr.entry_line_addr[i], SetBits
            ) == set_of(
                u_mshr.entry_line_addr[j], SetBits
            ))) begin
          duplicate_way = 1'b1;
        end
      end
      if (u_mshr.entry_valid[i] && (u_mshr.entry_line_addr[i] == op_s2.line_addr)) begin
        alloc_line_live = 1'b1;
      end
      if (u_mshr.entry_valid[i] && u_mshr.entry_allocating[i] &&
          (u_mshr.entry_way[i] == op_s2.way) &&
          (set_of(
              u_mshr.entry_line_addr[i], SetBits
          ) == set_s2)) begin
        victim_held = 1'b1;
      end
    end
  end

  assign alloc_op = op_valid_s2 && (op_s2.op == MshrOpAlloc);
  assign merge_op = op_valid_s2 && (op_s2.op == MshrOpMerge);

  always_comb begin
    if (rst_n) begin
      // At most one MSHR per line
      mshr_one_per_line : assert (!duplicate_line);

      // A lookup of a line with a live MSHR never allocates a second one
      mshr_alloc_fresh : assert (!(alloc_op && (u_mshr.entry_busy[op_s2.idx] || alloc_line_live)));

      // A port slot of a line with a live MSHR merges into it, is rejected, or hits the line
      // that MSHR installed when its port has no read target there
      mshr_lookup_live :
      assert (!(is_port_s2_q && line_live_s2 && accept_s2 &&
          !(merge_op && (op_s2.idx == line_mshr_s2)) &&
          !(hit_served_s2 && line_installed_s2 && !line_reader_s2)));

      // A port slot served as a hit never has a read target of its port waiting in an MSHR of
      // its line
      mshr_hit_no_reader : assert (!(hit_served_s2 && line_reader_s2));

      // A merge goes to the open MSHR of its own line, before its install slot
      mshr_merge_open :
      assert (!(merge_op && !(u_mshr.entry_open[op_s2.idx] &&
          (u_mshr.entry_line_addr[op_s2.idx] == op_s2.line_addr) &&
          !install_taken_q[op_s2.idx])));

      // An MSHR offers and issues its install once per fill
      mshr_install_once : assert (!(install_take && install_taken_q[install.idx]));

      // A way whose MSHR still holds targets is never taken as a victim
      mshr_victim_guard : assert (!(alloc_op && op_s2.allocating && victim_held));

      // A write target handed over at the install is acknowledged once, and its MSHR stays
      // busy until then
      mshr_ack_once : assert (!(watch_acked && !watch_owed_q && watch_on));
      mshr_ack_kept : assert (!(watch_owed_q && !u_mshr.entry_busy[watch_mshr_q]));
      mshr_ack_target :
      assert (!(watch_acked && watch_owed_q &&
          ((ack.port != watch_target_q.port) || (ack.tag != watch_target_q.tag))));

      // A write target takes a replay slot only after a failed fill, never once handed over
      mshr_ack_no_replay : assert (!(watch_replay_take && (watch_owed_q || watch_done_q)));
      mshr_write_replay_failed :
      assert (!(watch_live_q && watch_popped && !u_mshr.entry_fill_err[watch_mshr_q]));

      // An MSHR that only owes acknowledgements takes no update and offers no slot
      mshr_ack_idle :
      assert (!(op_valid_s2 && (op_s2.op != MshrOpNone) && (entry_phase[op_s2.idx] == MshrAck)));

      // Check the invariants the induction needs
      way_one_mshr : assert (!duplicate_way);
      free_count_step :
      assert (u_mshr.free_count_q == MshrCountWidth'(NumMshrs - $countones(u_mshr.entry_busy)));
      state_s2_current : assert (!(valid_s2_q && (state_s2_q != state_q[set_s2])));
      install_offer_ready :
      assert (!(u_mshr.install_valid_q && !u_mshr.entry_install_req[u_mshr.install_q.idx]));
      install_offer_one :
      assert (u_mshr.install_offer_q ==
          (u_mshr.install_valid_q ? (NumMshrs'(1) << u_mshr.install_q.idx) : '0));
      replay_offer_one :
      assert (u_mshr.replay_offer_q ==
          (u_mshr.replay_valid_q ? (NumMshrs'(1) << u_mshr.replay_q.idx) : '0));
      replay_offer_ready :
      assert (!(u_mshr.replay_valid_q && !u_mshr.entry_replay_req[u_mshr.replay_q.idx]));
      install_offer_line :
      assert (!(u_mshr.install_valid_q && !(
          (u_mshr.install_q.line_addr == u_mshr.entry_line_addr[u_mshr.install_q.idx]) &&
          (u_mshr.install_q.way == u_mshr.entry_way[u_mshr.install_q.idx]) &&
          (u_mshr.install_q.part == u_mshr.entry_part[u_mshr.install_q.idx]))));
      replay_offer_line :
      assert (!(u_mshr.replay_valid_q && !(
          (u_mshr.replay_q.line_addr == u_mshr.entry_line_addr[u_mshr.replay_q.idx]) &&
          (u_mshr.replay_q.way == u_mshr.entry_way[u_mshr.replay_q.idx]) &&
          (u_mshr.replay_q.allocating == u_mshr.entry_allocating[u_mshr.replay_q.idx]) &&
          (u_mshr.replay_q.fill_err == u_mshr.entry_fill_err[u_mshr.replay_q.idx]) &&
          (u_mshr.replay_q.last == u_mshr.entry_last[u_mshr.replay_q.idx]) &&
          (u_mshr.replay_q.target == u_mshr.entry_head[u_mshr.replay_q.idx]))));
      install_slot_s1 :
      assert (!(install_s1 && !((entry_phase[slot_s1_q.mshr] == MshrInstall) &&
          (slot_s1_q.hdr.line_addr == u_mshr.entry_line_addr[slot_s1_q.mshr]) &&
          (slot_s1_q.way == u_mshr.entry_way[slot_s1_q.mshr]))));
      install_slot_s2 :
      assert (!(install_s2 && !((entry_phase[slot_s2_q.mshr] == MshrInstall) &&
          (slot_s2_q.hdr.line_addr == u_mshr.entry_line_addr[slot_s2_q.mshr]) &&
          (slot_s2_q.way == u_mshr.entry_way[slot_s2_q.mshr]))));
      install_slot_one : assert (!(install_s1 && install_s2 && (slot_s1_q.mshr == slot_s2_q.mshr)));
      replay_slot_s1 :
      assert (!(replay_s1 && !((entry_phase[slot_s1_q.mshr] == MshrReplay) &&
          replay_busy[slot_s1_q.mshr] &&
          (slot_s1_q.hdr.line_addr == u_mshr.entry_line_addr[slot_s1_q.mshr]) &&
          (slot_s1_q.way == u_mshr.entry_way[slot_s1_q.mshr]) &&
          (slot_s1_q.last == u_mshr.entry_last[slot_s1_q.mshr]) &&
          (slot_s1_q.buffered == !u_mshr.entry_allocating[slot_s1_q.mshr]))));
      replay_slot_s2 :
      assert (!(replay_s2 && !((entry_phase[slot_s2_q.mshr] == MshrReplay) &&
          replay_busy[slot_s2_q.mshr] &&
          (slot_s2_q.hdr.line_addr == u_mshr.entry_line_addr[slot_s2_q.mshr]) &&
          (slot_s2_q.way == u_mshr.entry_way[slot_s2_q.mshr]) &&
          (slot_s2_q.last == u_mshr.entry_last[slot_s2_q.mshr]) &&
          (slot_s2_q.buffered == !u_mshr.entry_allocating[slot_s2_q.mshr]))));
      replay_slot_one : assert (!(replay_s1 && replay_s2 && (slot_s1_q.mshr == slot_s2_q.mshr)));
      replay_offer_idle :
      assert (!(u_mshr.replay_valid_q &&
          ((replay_s1 && (slot_s1_q.mshr == u_mshr.replay_q.idx)) ||
           (replay_s2 && (slot_s2_q.mshr == u_mshr.replay_q.idx)))));
      ar_offer_one :
      assert (u_mshr.ar_offer_q == (u_mshr.ar_valid_q ? (NumMshrs'(1) << u_mshr.ar_idx_q) : '0));
      watch_live_list :
      assert (!(watch_live_q && !(u_mshr.entry_busy[watch_mshr_q] &&
          entry_in_list[watch_mshr_q][watch_slot_q] &&
          (entry_targets[watch_mshr_q][watch_slot_q] == watch_target_q) &&
          !entry_ack_pend[watch_mshr_q][watch_slot_q] &&
          !entry_ack_sent[watch_mshr_q][watch_slot_q] &&
          (entry_phase[watch_mshr_q] != MshrAck) &&
          !((entry_phase[watch_mshr_q] == MshrReplay) && !u_mshr.entry_fill_err[watch_mshr_q]))));
      watch_owed_list :
      assert (!(watch_owed_q && !(entry_in_list[watch_mshr_q][watch_slot_q] &&
          (entry_targets[watch_mshr_q][watch_slot_q] == watch_target_q) &&
          entry_ack_pend[watch_mshr_q][watch_slot_q] &&
          !entry_ack_sent[watch_mshr_q][watch_slot_q])));
      watch_done_list :
      assert (!(watch_done_q && entry_in_list[watch_mshr_q][watch_slot_q] &&
          !((entry_targets[watch_mshr_q][watch_slot_q] == watch_target_q) &&
          !entry_ack_pend[watch_mshr_q][watch_slot_q] &&
          entry_ack_sent[watch_mshr_q][watch_slot_q])));
      watch_one :
      assert (($countones(
          {watch_live_q, watch_owed_q, watch_done_q}
      ) <= 1) && !(watch_on && !watch_target_q.write));
      ack_offer_one : assert (u_mshr.ack_offer_q == (ack_valid ? (NumMshrs'(1) << ack.idx) : '0));
      ack_offer_pending :
      assert (!(ack_valid && !(entry_ack_pend[ack.idx][ack.slot] &&
          (entry_targets[ack.idx][ack.slot].port == ack.port) &&
          (entry_targets[ack.idx][ack.slot].tag == ack.tag))));
      for (int i = 0; i < NumMshrs; i++) begin
        assert (!(entry_ack_req[i] && !(entry_ack_pend[i][entry_ack_slot[i]] &&
            (entry_ack_target[i] == entry_targets[i][entry_ack_slot[i]]))));
        assert (entry_acks[i] == target_count_t'($countones(entry_ack_pend[i])));
        assert (entry_count[i] <= target_count_t'(MaxTargets));
        assert (!(u_mshr.entry_busy[i] && !((entry_reads[i] == list_reads[i]) &&
            (entry_writes[i] == list_writes[i]))));
        assert (!(merge_op && (op_s2.idx == mshr_idx_t'(i)) && u_mshr.entry_full[i]));
        assert (!((entry_phase[i] == MshrAck) && (entry_acks[i] == '0)));
        assert (!((entry_phase[i] == MshrFree) && (entry_ack_pend[i] != '0)));
        for (int slot = 0; slot < MaxTargets; slot++) begin
          assert (!(entry_ack_pend[i][slot] && !(entry_in_list[i][slot] &&
              entry_targets[i][slot].write && !entry_ack_sent[i][slot])));
          assert (!(entry_ack_sent[i][slot] && !(entry_in_list[i][slot] &&
              entry_targets[i][slot].write)));
          assert (!(u_mshr.entry_busy[i] && !u_mshr.entry_allocating[i] &&
              entry_in_list[i][slot] && entry_targets[i][slot].write));
          assert (!(entry_in_list[i][slot] && entry_targets[i][slot].prefill &&
              (entry_targets[i][slot].write || (entry_head_slot[i] != target_idx_t'(slot)))));
        end
        assert (entry_phase[i] <= MshrAck);
        assert (!(u_mshr.entry_valid[i] && ((entry_reads[i] + entry_writes[i]) == '0)));
        assert (!(u_mshr.ar_offer_q[i] && (entry_phase[i] != MshrFetchAr)));
        assert (!(u_mshr.entry_valid[i] && u_mshr.entry_allocating[i] && !state_q[set_of(
            u_mshr.entry_line_addr[i], SetBits
        )].reserved[u_mshr.entry_way[i]]));
        assert (!((entry_phase[i] == MshrInstall) && !install_taken_q[i]));
        assert (!((entry_phase[i] inside {MshrReady, MshrInstall}) && !u_mshr.entry_allocating[i]));
        assert (!(install_taken_q[i] &&
            !(entry_phase[i] inside {MshrFree, MshrInstall, MshrReplay, MshrAck})));
      end
    end
  end

endmodule
