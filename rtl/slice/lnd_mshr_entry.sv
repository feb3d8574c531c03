// One MSHR

module lnd_mshr_entry
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // update from S2
    input  logic                              tag_entry_op_valid_s2,
    // The index has already selected this entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_op_t                          tag_entry_op_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  line_data_t                        tag_entry_wdata_s2,
    input  line_strb_t                        tag_entry_wstrb_s2,
    // slot grants at S0
    input  logic                              tag_entry_install_take_s0,
    input  logic                              tag_entry_replay_take_s0,
    input  logic                              tag_entry_wake,
    // acknowledgement of a write target sent
    input  logic                              mshr_entry_ack_take,
    input  logic         [TargetIdxWidth-1:0] mshr_entry_ack_slot,
    // memory side
    input  logic                              mshr_entry_ar_grant,
    input  logic                              mshr_entry_copy_grant,
    input  logic                              evict_entry_r_valid,
    input  logic                              evict_entry_r_beat,
    input  logic         [     DataWidth-1:0] evict_entry_r_data,
    input  logic                              evict_entry_r_err,
    input  logic                              evict_entry_copy_valid,
    input  line_data_t                        evict_entry_copy_data,
    // state
    output logic                              entry_mshr_valid,
    output logic                              entry_mshr_busy,
    output line_addr_t                        entry_mshr_line_addr,
    output way_idx_t                          entry_mshr_way,
    output part_id_t                          entry_mshr_part,
    output logic                              entry_mshr_allocating,
    output logic                              entry_mshr_fill_err,
    output logic                              entry_mshr_open,
    output logic                              entry_mshr_full,
    output logic                              entry_mshr_installed,
    output logic         [      NumPorts-1:0] entry_mshr_read_ports,
    output logic                              entry_mshr_install_req,
    output logic                              entry_mshr_replay_req,
    output logic                              entry_mshr_ar_req,
    output logic                              entry_mshr_copy_req,
    output evict_idx_t                        entry_mshr_evict_idx,
    output mshr_target_t                      entry_mshr_head,
    output logic         [      NumPorts-1:0] entry_mshr_head_credit,
    output logic                              entry_mshr_last,
    output logic                              entry_mshr_op_frees,
    output logic                              entry_mshr_ack_req,
    output logic         [TargetIdxWidth-1:0] entry_mshr_ack_slot,
    output mshr_target_t                      entry_mshr_ack_target,
    output logic                              entry_mshr_ack_frees,
    output line_data_t                        entry_mshr_data,
    output logic                              entry_mshr_dirty
);

  typedef logic [TargetIdxWidth-1:0] target_idx_t;
  typedef logic [TargetCountWidth-1:0] target_count_t;

  mshr_phase_e                      phase_q;
  mshr_phase_e                      phase_d;
  logic                             phase_en;
  line_addr_t                       line_addr_q;
  way_idx_t                         way_q;
  part_id_t                         part_q;
  logic                             allocating_q;
  evict_idx_t                       evict_idx_q;
  logic                             info_en;
  logic                             fill_err_q;
  logic                             fill_err_d;
  logic          [BeatsPerLine-1:0] beats_q;
  logic          [BeatsPerLine-1:0] beats_d;
  logic                             fill_en;
  logic                             busy_q;
  logic                             busy_d;
  logic                             wait_q;
  logic                             wait_d;
  logic                             wake_q;
  line_data_t                       data_q;
  line_data_t                       data_d;
  line_strb_t                       mask_q;
  line_strb_t                       mask_d;
  logic                             data_en;
  mshr_target_t  [  MaxTargets-1:0] targets_q;
  target_idx_t                      head_q;
  target_count_t                    count_q;
  target_idx_t                      tail;
  target_idx_t                      next_head;
  // Only the kind and port of the next head are read
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_target_t                     next_head_target;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [    NumPorts-1:0] head_credit_q;
  logic          [    NumPorts-1:0] head_credit_d;
  logic                             head_credit_en;
  logic                             push_target;
  logic                             pop_target;
  logic                             pop_sent;
  logic          [  MaxTargets-1:0] in_list;
  logic          [    NumPorts-1:0] read_ports;
  logic          [  MaxTargets-1:0] hand_over;
  logic          [  MaxTargets-1:0] ack_pend_q;
  logic          [  MaxTargets-1:0] ack_pend_d;
  logic          [  MaxTargets-1:0] ack_sent_q;
  logic          [  MaxTargets-1:0] ack_sent_d;
  logic          [  MaxTargets-1:0] ack_left;
  logic                             ack_req_q;
  target_idx_t                      ack_slot_q;
  target_idx_t                      ack_slot_d;
  mshr_target_t                     ack_target_q;
  target_count_t                    reads_q;
  target_count_t                    writes_q;
  target_count_t                    acks_q;
  target_count_t                    acks_d;
  logic                             acks_done_install;
  logic                             acks_done_pop;
  logic                             head_live;
  logic                             slot_last;
  logic                             install_last;

  logic                             op_alloc;
  logic                             op_merge;
  logic                             op_installed;
  logic                             op_install_ack;
  logic                             op_pop;
  logic                             op_rearm;
  logic                             op_retry;
  logic                             fill_beat;
  logic                             fill_copy;
  logic                             fill_done;
  line_data_t                       fill_data;
  line_strb_t                       fill_strb;
  logic                             fill_err_now;
  mshr_phase_e                      fetch_phase;

  // Decode the S2 update
  assign op_alloc = tag_entry_op_valid_s2 && (tag_entry_op_s2.op == MshrOpAlloc);
  assign op_merge = tag_entry_op_valid_s2 && (tag_entry_op_s2.op == MshrOpMerge);
  assign op_install_ack = tag_entry_op_valid_s2 && (tag_entry_op_s2.op == MshrOpInstallAck);
  assign op_installed = (tag_entry_op_valid_s2 && (tag_entry_op_s2.op == MshrOpInstalled)) ||
      op_install_ack;
  assign op_pop = tag_entry_op_valid_s2 && (tag_entry_op_s2.op == MshrOpPop);
  assign op_rearm = tag_entry_op_valid_s2 && (tag_entry_op_s2.op == MshrOpRearm);
  assign op_retry = tag_entry_op_valid_s2 && (tag_entry_op_s2.op == MshrOpRetry);

  // Choose the phase a new or re-armed fill starts in
  always_comb begin
    if (tag_entry_op_s2.fill == FillCopy) begin
      fetch_phase = MshrCopyReq;
    end else if (tag_entry_op_s2.fill == FillNone) begin
      fetch_phase = MshrReady;
    end else begin
      fetch_phase = MshrFetchAr;
    end
  end

  // Take fill data, one beat from DRAM or a line copied from an eviction entry
  assign fill_beat = evict_entry_r_valid && (phase_q == MshrFetchR);
  assign fill_copy = evict_entry_copy_valid &&
      ((phase_q == MshrCopyWait) || ((phase_q == MshrCopyReq) && mshr_entry_copy_grant));
  assign fill_err_now = fill_beat && evict_entry_r_err;

  always_comb begin
    fill_data = evict_entry_copy_data;
    fill_strb = '0;
    beats_d   = beats_q;
    if (fill_copy) begin
      fill_strb = '1;
      beats_d   = '1;
    end else if (fill_beat) begin
      fill_data = {BeatsPerLine{evict_entry_r_data}};
      fill_strb = evict_entry_r_beat ? {{HalfBytes{1'b1}}, {HalfBytes{1'b0}}} :
          {{HalfBytes{1'b0}}, {HalfBytes{1'b1}}};
      beats_d[evict_entry_r_beat] = 1'b1;
    end
  end

  assign fill_done = (fill_copy || fill_beat) && (&beats_d);
  assign fill_err_d = op_rearm ? 1'b0 : (fill_err_q || fill_err_now);
  assign fill_en = op_alloc || op_rearm || fill_copy || fill_beat;

  // Find the last target that needs a slot, and the acknowledgements still owed. The install
  // serves no target but a head prefill.
  assign slot_last = (reads_q + writes_q) == target_count_t'(1);
  assign install_last = reads_q == target_count_t'(entry_mshr_head.prefill);
  assign acks_d = acks_q + (op_installed ? writes_q : '0) - target_count_t'(mshr_entry_ack_take);

  // Work out from registers whether no acknowledgement is left after an install or a pop, so
  // that the S2 update only selects
  assign acks_done_install = (acks_q + writes_q) == target_count_t'(mshr_entry_ack_take);
  assign acks_done_pop = acks_q == target_count_t'(mshr_entry_ack_take);

  // Advance the phase
  always_comb begin
    phase_d = phase_q;
    if (op_alloc || op_rearm) begin
      phase_d = fetch_phase;
    end else if (op_installed) begin
      if (!install_last) begin
        phase_d = MshrReplay;
      end else begin
        phase_d = acks_done_install ? MshrFree : MshrAck;
      end
    end else if (op_pop && slot_last) begin
      phase_d = acks_done_pop ? MshrFree : MshrAck;
    end else if ((phase_q == MshrAck) && acks_done_pop) begin
      phase_d = MshrFree;
    end else if (tag_entry_install_take_s0) begin
      phase_d = MshrInstall;
    end else if (fill_done) begin
      phase_d = (allocating_q && !fill_err_d) ? MshrReady : MshrReplay;
    end else if (mshr_entry_ar_grant) begin
      phase_d = MshrFetchR;
    end else if (mshr_entry_copy_grant) begin
      phase_d = MshrCopyWait;
    end
  end

  assign phase_en = (phase_d != phase_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= MshrFree;
    end else if (phase_en) begin
      phase_q <= phase_d;
    end
  end

  // Hold line, way and owner
  assign info_en = op_alloc || op_rearm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_addr_q  <= '0;
      way_q        <= '0;
      part_q       <= '0;
      allocating_q <= 1'b0;
      evict_idx_q  <= '0;
    end else if (info_en) begin
      if (op_alloc) begin
        line_addr_q  <= tag_entry_op_s2.line_addr;
        way_q        <= tag_entry_op_s2.way;
        part_q       <= tag_entry_op_s2.part;
        allocating_q <= tag_entry_op_s2.allocating;
      end
      evict_idx_q <= tag_entry_op_s2.evict_idx;
    end
  end

  // Track the fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q    <= '0;
      fill_err_q <= 1'b0;
    end else if (fill_en) begin
      beats_q    <= (op_alloc || op_rearm) ? '0 : beats_d;
      fill_err_q <= op_alloc ? 1'b0 : fill_err_d;
    end
  end

  // Merge the fill under the written bytes, and start a re-armed fill clean
  always_comb begin
    data_d = data_q;
    mask_d = mask_q;
    if (op_alloc || op_rearm) begin
      mask_d = '0;
    end
    for (int b = 0; b < LineBytes; b++) begin
      if (fill_strb[b] && !mask_q[b]) begin
        data_d[b*8+:8] = fill_data[b*8+:8];
      end
      if ((op_alloc || op_merge) && tag_entry_op_s2.target.write && tag_entry_wstrb_s2[b]) begin
        data_d[b*8+:8] = tag_entry_wdata_s2[b*8+:8];
        mask_d[b] = 1'b1;
      end
    end
  end

  assign data_en = op_alloc || op_rearm || op_merge || fill_copy || fill_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (data_en) begin
      mask_q <= mask_d;
    end
  end

  // Line data needs no reset; the byte mask and the fill beats say which bytes are held
  always_ff @(posedge clk) begin
    if (data_en) begin
      data_q <= data_d;
    end
  end

  // Queue the targets. A write target sent out of order leaves the list when it reaches the
  // head, one per cycle, while no slot pops the head.
  assign tail = head_q + target_idx_t'(count_q);
  assign push_target = op_alloc || op_merge;
  assign pop_sent = (count_q != '0) && ack_sent_q[head_q] && !op_pop && !op_install_ack;
  assign pop_target = op_pop || op_install_ack || pop_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (push_target || pop_target) begin
      if (op_alloc) begin
        head_q  <= '0;
        count_q <= target_count_t'(1);
      end else begin
        head_q  <= pop_target ? head_q + 1'b1 : head_q;
        count_q <= count_q + target_count_t'(push_target) - target_count_t'(pop_target);
      end
    end
  end

  // Count reads and prefills, write targets not yet handed over, and acknowledgements owed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
      acks_q   <= '0;
    end else begin
      acks_q <= acks_d;
      if (op_alloc) begin
        reads_q  <= target_count_t'(!tag_entry_op_s2.target.write);
        writes_q <= target_count_t'(tag_entry_op_s2.target.write);
      end else if (op_merge) begin
        reads_q  <= reads_q + target_count_t'(!tag_entry_op_s2.target.write);
        writes_q <= writes_q + target_count_t'(tag_entry_op_s2.target.write);
      end else if (op_installed) begin
        reads_q  <= reads_q - target_count_t'(op_install_ack);
        writes_q <= '0;
      end else if (op_pop) begin
        reads_q  <= reads_q - target_count_t'(!entry_mshr_head.write);
        writes_q <= writes_q - target_count_t'(entry_mshr_head.write);
      end
    end
  end

  // Hand every write target in the list to the acknowledgement queue at the install
  always_comb begin
    for (int slot = 0; slot < MaxTargets; slot++) begin
      target_idx_t offset;
      offset = target_idx_t'(slot) - head_q;
      in_list[slot] = {1'b0, offset} < count_q;
      hand_over[slot] = in_list[slot] && targets_q[slot].write && !ack_pend_q[slot] &&
          !ack_sent_q[slot];
    end
  end

  // Find the ports that have a read target in the list
  always_comb begin
    read_ports = '0;
    for (int slot = 0; slot < MaxTargets; slot++) begin
      if (in_list[slot] && !targets_q[slot].write && !targets_q[slot].prefill) begin
        read_ports[targets_q[slot].port] = 1'b1;
      end
    end
  end

  always_comb begin
    ack_left = ack_pend_q;
    if (mshr_entry_ack_take) begin
      ack_left[mshr_entry_ack_slot] = 1'b0;
    end
    ack_pend_d = ack_left | (op_installed ? hand_over : '0);
    ack_sent_d = ack_sent_q;
    if (mshr_entry_ack_take) begin
      ack_sent_d[mshr_entry_ack_slot] = 1'b1;
    end
    if (pop_sent) begin
      ack_sent_d[head_q] = 1'b0;
    end
    if (op_alloc) begin
      ack_pend_d = '0;
      ack_sent_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_pend_q <= '0;
      ack_sent_q <= '0;
    end else begin
      ack_pend_q <= ack_pend_d;
      ack_sent_q <= ack_sent_d;
    end
  end

  // Offer the lowest acknowledgement owed, chosen from registers a cycle ahead
  always_comb begin
    ack_slot_d = '0;
    for (int slot = MaxTargets - 1; slot >= 0; slot--) begin
      if (ack_left[slot]) begin
        ack_slot_d = target_idx_t'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_req_q    <= 1'b0;
      ack_slot_q   <= '0;
      ack_target_q <= '0;
    end else begin
      ack_req_q    <= |ack_left;
      ack_slot_q   <= ack_slot_d;
      ack_target_q <= targets_q[ack_slot_d];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      targets_q <= '0;
    end else if (push_target) begin
      targets_q[op_alloc?target_idx_t'(0) : tail] <= tag_entry_op_s2.target;
    end
  end

  // Keep the port whose response credit the head target needs, so that the replay pick does
  // not wait for the target list read
  assign next_head = head_q + 1'b1;
  assign head_credit_en = op_alloc || pop_target;
  assign next_head_target = op_alloc ? tag_entry_op_s2.target : targets_q[next_head];

  always_comb begin
    head_credit_d = '0;
    if (!next_head_target.write && !next_head_target.prefill) begin
      head_credit_d[next_head_target.port] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_credit_q <= '0;
    end else if (head_credit_en) begin
      head_credit_q <= head_credit_d;
    end
  end

  // Track the replay in flight and the wait after a rejected one
  always_comb begin
    busy_d = busy_q;
    wait_d = wait_q && !tag_entry_wake;
    if (tag_entry_replay_take_s0) begin
      busy_d = 1'b1;
    end
    if (op_pop || op_rearm || op_retry || op_alloc) begin
      busy_d = 1'b0;
    end
    if (op_retry) begin
      wait_d = !(tag_entry_wake || wake_q);
    end
    if (op_alloc) begin
      wait_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      wait_q <= 1'b0;
      wake_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      wait_q <= wait_d;
      wake_q <= tag_entry_wake;
    end
  end

  // Drive the outputs
  assign head_live = !ack_pend_q[head_q] && !ack_sent_q[head_q];
  assign entry_mshr_valid = !(phase_q inside {MshrFree, MshrAck});
  assign entry_mshr_busy = (phase_q != MshrFree);
  assign entry_mshr_line_addr = line_addr_q;
  assign entry_mshr_way = way_q;
  assign entry_mshr_part = part_q;
  assign entry_mshr_allocating = allocating_q;
  assign entry_mshr_fill_err = fill_err_q;
  assign entry_mshr_open = allocating_q && (phase_q inside {MshrFetchAr, MshrFetchR, MshrCopyReq,
                                                               MshrCopyWait, MshrReady});
  assign entry_mshr_full = (count_q == target_count_t'(MaxTargets));
  assign entry_mshr_installed = (phase_q == MshrReplay) && allocating_q && !fill_err_q;
  assign entry_mshr_read_ports = read_ports;
  assign entry_mshr_install_req = (phase_q == MshrReady);
  assign entry_mshr_replay_req = (phase_q == MshrReplay) && !busy_q && !wait_q && head_live;
  assign entry_mshr_ar_req = (phase_q == MshrFetchAr);
  assign entry_mshr_copy_req = (phase_q == MshrCopyReq);
  assign entry_mshr_evict_idx = evict_idx_q;
  assign entry_mshr_head = targets_q[head_q];
  assign entry_mshr_head_credit = head_credit_q;
  assign entry_mshr_last = (phase_q == MshrReplay) ? slot_last : install_last;
  assign entry_mshr_op_frees = (phase_q == MshrReplay) ? (slot_last && acks_done_pop) :
      (install_last && acks_done_install);
  assign entry_mshr_ack_req = ack_req_q;
  assign entry_mshr_ack_slot = ack_slot_q;
  assign entry_mshr_ack_target = ack_target_q;
  assign entry_mshr_ack_frees = (phase_q == MshrAck) && (acks_q == target_count_t'(1));
  assign entry_mshr_data = data_q;
  assign entry_mshr_dirty = |mask_q;

endmodule
