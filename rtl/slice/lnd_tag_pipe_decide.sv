// Tag pipeline S2 decision

module lnd_tag_pipe_decide
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    // slot and its lookups
    input logic is_port_s2,
    input logic is_replay_s2,
    input logic is_install_s2,
    input logic is_walk_s2,
    input logic is_prefill_s2,
    input logic read_s2,
    input logic write_s2,
    // The slot kind arrives decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t slot_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input line_strb_t strb_s2,
    input set_idx_t set_s2,
    input set_state_t state_s2,
    input logic hit_s2,
    input way_idx_t hit_way_s2,
    input mshr_match_t mshr_match_s2,
    input evict_match_t evict_match_s2,
    input logic victim_found_s2,
    input way_idx_t victim_way_s2,
    input logic victim_dirty_s2,
    input rrpv_vec_t victim_rrpv_s2,
    input line_addr_t evict_line_s2,
    // walk slot
    input logic walk_clean,
    input logic walk_invalidate,
    input way_mask_t walk_match_s2,
    input way_mask_t walk_dirty_s2,
    input way_mask_t walk_pick_s2,
    input way_idx_t walk_way_s2,
    // resources
    input logic holder_valid,
    input port_idx_t holder_port,
    input logic walk_claim,
    input logic [MshrCountWidth-1:0] mshr_tag_free_count,
    input mshr_idx_t mshr_tag_free_idx,
    input logic mshr_tag_read_dirty_s2,
    // An install acknowledges only a write target, which needs no halves
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_target_t mshr_tag_read_head_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic mshr_tag_read_last_s2,
    input logic mshr_tag_install_valid,
    input mshr_idx_t mshr_tag_install_idx,
    input logic [EvictCountWidth-1:0] evict_tag_free_count,
    input evict_idx_t evict_tag_alloc_idx_s2,
    input logic evict_tag_retire_valid,
    input evict_idx_t evict_tag_retire_idx,
    // decision
    output logic accept_s2,
    output logic pool_reject_s2,
    output logic mshr_short_s2,
    output logic evict_short_s2,
    output logic responds_s2,
    output logic pop_s2,
    output logic installed_s2,
    output logic state_we_s2,
    output set_state_t state_new_s2,
    output data_op_t data_op_s2,
    output logic tag_mshr_op_valid_s2,
    output mshr_op_t tag_mshr_op_s2,
    output logic tag_evict_alloc_valid_s2,
    output evict_alloc_t tag_evict_alloc_s2,
    // walk result, prefill outcome and counter events
    output way_mask_t walk_left_s2,
    output logic pf_done_s2,
    output logic pf_err_s2,
    output logic hit_served_s2,
    output logic count_inc_s2,
    output way_mask_t count_dec_s2
);

  localparam logic [RrpvWidth-1:0] RrpvInstall = RrpvWidth'(2);

  logic full_line_s2;
  logic allocating_s2;
  logic evict_full_s2;
  logic evict_partial_s2;
  logic install_closing_s2;
  logic holder_other_s2;
  logic mshr_avail_s2;
  logic evict_avail_s2;
  logic evict_free_one;
  logic evict_free_two;
  logic evict_free_three;

  // Classify the S2 slot
  assign full_line_s2 = &strb_s2;
  assign allocating_s2 = (slot_s2.hdr.mask != '0) && !(read_s2 && slot_s2.hdr.consume_once);
  assign evict_full_s2 = evict_match_s2.hit_full &&
      !(evict_tag_retire_valid && (evict_tag_retire_idx == evict_match_s2.idx));
  assign evict_partial_s2 = evict_match_s2.hit_partial &&
      !(evict_tag_retire_valid && (evict_tag_retire_idx == evict_match_s2.idx));

  // Offered in the cycle between, so a merge never lands after the install
  // issues and takes the line buffer
  assign install_closing_s2 = mshr_tag_install_valid && (mshr_tag_install_idx == mshr_match_s2.idx);

  // Count free MSHRs and eviction entries, keeping one back for a port queue's
  // claim. A walk that was refused an eviction entry claims the next one ahead
  // of the port queues, so the entries that free go to both in turn.
  assign holder_other_s2 = holder_valid && !(is_port_s2 && (holder_port == slot_s2.port));
  assign mshr_avail_s2 = mshr_tag_free_count > MshrCountWidth'(holder_other_s2);
  assign evict_free_one = evict_tag_free_count != '0;
  assign evict_free_two = evict_tag_free_count > EvictCountWidth'(1'b1);
  assign evict_free_three = evict_tag_free_count > EvictCountWidth'(2'd2);
  always_comb begin
    if (is_walk_s2) begin
      evict_avail_s2 = (holder_valid && !walk_claim) ? evict_free_two : evict_free_one;
    end else if (holder_other_s2 && walk_claim) begin
      evict_avail_s2 = evict_free_three;
    end else if (holder_other_s2 || walk_claim) begin
      evict_avail_s2 = evict_free_two;
    end else begin
      evict_avail_s2 = evict_free_one;
    end
  end

  // Fill in the MSHR update from the slot alone, so that only its valid waits
  // for the decision; the MSHR merge decodes index and operation early
  always_comb begin
    tag_mshr_op_s2 = '0;
    tag_mshr_op_s2.line_addr = slot_s2.hdr.line_addr;
    tag_mshr_op_s2.part = slot_s2.hdr.part;
    tag_mshr_op_s2.allocating = allocating_s2;
    tag_mshr_op_s2.target.prefill = is_prefill_s2;
    tag_mshr_op_s2.target.write = write_s2;
    tag_mshr_op_s2.target.port = slot_s2.port;
    tag_mshr_op_s2.target.tag = slot_s2.hdr.tag;
    tag_mshr_op_s2.target.halves = slot_s2.hdr.halves;
    tag_mshr_op_s2.target.consume_once = slot_s2.hdr.consume_once;
    tag_mshr_op_s2.fill = evict_full_s2 ? FillCopy : FillDram;
    tag_mshr_op_s2.evict_idx = evict_match_s2.idx;
    tag_mshr_op_s2.way = victim_way_s2;
    if (is_install_s2) begin
      tag_mshr_op_s2.idx = slot_s2.mshr;
      tag_mshr_op_s2.op = (mshr_tag_read_head_s2.write || mshr_tag_read_head_s2.prefill) ?
          MshrOpInstallAck : MshrOpInstalled;
    end else if (is_replay_s2) begin
      tag_mshr_op_s2.idx = slot_s2.mshr;
      if (slot_s2.ack || slot_s2.prefill || slot_s2.fill_err || slot_s2.buffered || hit_s2) begin
        tag_mshr_op_s2.op = MshrOpPop;
      end else if (evict_partial_s2) begin
        tag_mshr_op_s2.op = MshrOpRetry;
      end else begin
        tag_mshr_op_s2.op = MshrOpRearm;
      end
    end else if ((is_port_s2 || is_prefill_s2) && mshr_match_s2.hit) begin
      tag_mshr_op_s2.idx = mshr_match_s2.idx;
      tag_mshr_op_s2.op  = is_port_s2 ? MshrOpMerge : MshrOpNone;
    end else begin
      tag_mshr_op_s2.idx = mshr_tag_free_idx;
      tag_mshr_op_s2.op  = MshrOpAlloc;
      if (write_s2 && slot_s2.hdr.stash && full_line_s2) begin
        tag_mshr_op_s2.fill = FillNone;
      end
    end
  end

  // Decide
  always_comb begin
    logic needs_mshr;
    logic needs_evict;
    logic hazard;
    logic fetch;
    logic walk_write_back;
    way_mask_t walk_clean_ways;

    accept_s2 = 1'b0;
    pool_reject_s2 = 1'b0;
    mshr_short_s2 = 1'b0;
    evict_short_s2 = 1'b0;
    hazard = 1'b0;
    needs_mshr = 1'b0;
    needs_evict = 1'b0;
    fetch = 1'b0;
    walk_write_back = 1'b0;
    walk_clean_ways = '0;
    responds_s2 = 1'b0;
    pop_s2 = 1'b0;
    installed_s2 = 1'b0;
    state_we_s2 = 1'b0;
    state_new_s2 = state_s2;
    tag_mshr_op_valid_s2 = 1'b0;
    tag_evict_alloc_valid_s2 = 1'b0;
    tag_evict_alloc_s2 = '0;
    data_op_s2 = '0;
    walk_left_s2 = '0;
    pf_done_s2 = 1'b0;
    pf_err_s2 = 1'b0;
    hit_served_s2 = 1'b0;
    count_inc_s2 = 1'b0;
    count_dec_s2 = '0;

    data_op_s2.set = set_s2;
    data_op_s2.port = slot_s2.port;
    data_op_s2.tag = slot_s2.hdr.tag;
    data_op_s2.halves = slot_s2.hdr.halves;
    data_op_s2.evict_idx = evict_tag_alloc_idx_s2;
    data_op_s2.line_addr = slot_s2.hdr.line_addr;
    data_op_s2.ecc_kind = EccKindRead;

    if (is_install_s2) begin
      // Install: the line becomes valid, its way stays reserved for the targets
      accept_s2 = 1'b1;
      installed_s2 = 1'b1;
      count_inc_s2 = 1'b1;
      state_we_s2 = 1'b1;
      state_new_s2.valid[slot_s2.way] = 1'b1;
      state_new_s2.dirty[slot_s2.way] = mshr_tag_read_dirty_s2;
      state_new_s2.rrpv[slot_s2.way] = RrpvInstall;
      tag_mshr_op_valid_s2 = 1'b1;
      data_op_s2.da_valid = 1'b1;
      data_op_s2.da_write = 1'b1;
      data_op_s2.way = slot_s2.way;
      data_op_s2.gran = '1;

      // Acknowledge a head write target, or finish a head prefill target
      if (mshr_tag_read_head_s2.write) begin
        data_op_s2.wack = 1'b1;
        data_op_s2.port = mshr_tag_read_head_s2.port;
        data_op_s2.tag  = mshr_tag_read_head_s2.tag;
      end
      if (mshr_tag_read_head_s2.prefill) begin
        pf_done_s2 = 1'b1;
      end
      if ((mshr_tag_read_head_s2.write || mshr_tag_read_head_s2.prefill) &&
          mshr_tag_read_last_s2) begin
        state_new_s2.reserved[slot_s2.way] = 1'b0;
      end
    end else if (is_replay_s2) begin
      tag_mshr_op_valid_s2 = 1'b1;
      if (slot_s2.ack || slot_s2.prefill || slot_s2.fill_err || slot_s2.buffered || hit_s2) begin
        // Served: acknowledge, finish or answer, and free the way after the last target
        accept_s2 = 1'b1;
        pop_s2 = 1'b1;
        if (slot_s2.prefill) begin
          pf_done_s2 = 1'b1;
          pf_err_s2  = slot_s2.fill_err;
        end else if (slot_s2.ack) begin
          data_op_s2.wack = 1'b1;
          data_op_s2.wack_err = slot_s2.fill_err;
        end else begin
          responds_s2 = 1'b1;
          data_op_s2.rsp = 1'b1;
          data_op_s2.rsp_err = slot_s2.fill_err;
          data_op_s2.rsp_buffered = slot_s2.buffered;
          if (!slot_s2.fill_err && !slot_s2.buffered) begin
            data_op_s2.da_valid = 1'b1;
            data_op_s2.way = hit_way_s2;
            data_op_s2.gran = gran_of_halves(slot_s2.hdr.halves);
            state_we_s2 = 1'b1;
            state_new_s2.rrpv[hit_way_s2] = '0;
            if (slot_s2.hdr.consume_once) begin
              state_new_s2.valid[hit_way_s2] = 1'b0;
              state_new_s2.dirty[hit_way_s2] = 1'b0;
              count_dec_s2[hit_way_s2] = 1'b1;
            end
          end
        end
        if (slot_s2.last && !slot_s2.buffered) begin
          state_we_s2 = 1'b1;
          state_new_s2.reserved[slot_s2.way] = 1'b0;
        end
      end else if (!evict_partial_s2) begin
        // The line left after its install: fetch it again into the same way
        accept_s2 = 1'b1;
      end
    end else if (is_walk_s2) begin
      // Walk: apply the command to clean lines on a first visit, and write back
      // the lowest dirty line if an eviction entry can be had
      accept_s2 = 1'b1;
      if (walk_clean || walk_invalidate) begin
        walk_clean_ways = slot_s2.again ? '0 : (walk_match_s2 & ~walk_dirty_s2);
        walk_write_back = (walk_dirty_s2 != '0) && evict_avail_s2;
        walk_left_s2 = walk_dirty_s2 & ~(walk_write_back ? walk_pick_s2 : '0);
      end
      if (walk_invalidate) begin
        state_new_s2.valid = state_s2.valid & ~walk_clean_ways;
        count_dec_s2 = walk_clean_ways;
        state_we_s2 = walk_clean_ways != '0;
      end
      if (walk_write_back) begin
        state_we_s2 = 1'b1;
        state_new_s2.dirty[walk_way_s2] = 1'b0;
        if (walk_invalidate) begin
          state_new_s2.valid[walk_way_s2] = 1'b0;
          count_dec_s2[walk_way_s2] = 1'b1;
        end
        tag_evict_alloc_valid_s2 = 1'b1;
        tag_evict_alloc_s2.line_addr = evict_line_s2;
        tag_evict_alloc_s2.partial = 1'b0;
        data_op_s2.da_valid = 1'b1;
        data_op_s2.way = walk_way_s2;
        data_op_s2.gran = '1;
        data_op_s2.evict = 1'b1;
        data_op_s2.evict_victim = 1'b1;
        data_op_s2.line_addr = evict_line_s2;
        data_op_s2.ecc_kind = EccKindWriteBack;
      end
    end else if (is_prefill_s2 && (hit_s2 || mshr_match_s2.hit || !allocating_s2)) begin
      // Prefill of a line that is cached or on its way: nothing to do
      accept_s2  = 1'b1;
      pf_done_s2 = 1'b1;
    end else if (is_port_s2 && mshr_match_s2.hit) begin
      // Merge into an MSHR that has not issued its install
      hazard = !mshr_match_s2.open || install_closing_s2 || mshr_match_s2.full;
      if (!hazard) begin
        accept_s2 = 1'b1;
        tag_mshr_op_valid_s2 = 1'b1;
      end
    end else if (is_port_s2 && hit_s2) begin
      accept_s2 = 1'b1;
      hit_served_s2 = 1'b1;
      state_we_s2 = 1'b1;
      state_new_s2.rrpv[hit_way_s2] = '0;
      data_op_s2.da_valid = 1'b1;
      data_op_s2.way = hit_way_s2;
      if (write_s2) begin
        state_new_s2.dirty[hit_way_s2] = 1'b1;
        data_op_s2.da_write = !slot_s2.hdr.partial;
        data_op_s2.rmw = slot_s2.hdr.partial;
        data_op_s2.gran = gran_of(strb_s2);
        data_op_s2.wack = 1'b1;
        data_op_s2.ecc_kind = EccKindPartial;
      end else begin
        responds_s2 = 1'b1;
        data_op_s2.rsp = 1'b1;
        data_op_s2.gran = gran_of_halves(slot_s2.hdr.halves);
        if (slot_s2.hdr.consume_once) begin
          state_new_s2.valid[hit_way_s2] = 1'b0;
          state_new_s2.dirty[hit_way_s2] = 1'b0;
          count_dec_s2[hit_way_s2] = 1'b1;
        end
      end
    end else if (write_s2 && !allocating_s2) begin
      // Write around the cache through the eviction buffer
      needs_evict = 1'b1;
      if (evict_avail_s2) begin
        accept_s2 = 1'b1;
        tag_evict_alloc_valid_s2 = 1'b1;
        tag_evict_alloc_s2.line_addr = slot_s2.hdr.line_addr;
        tag_evict_alloc_s2.partial = !full_line_s2;
        data_op_s2.evict = 1'b1;
        data_op_s2.wack = 1'b1;
      end
    end else if (is_port_s2 || is_prefill_s2) begin
      // Miss: an MSHR, a victim for an allocating miss, and an eviction entry
      // if that victim is dirty
      fetch = !(write_s2 && slot_s2.hdr.stash && full_line_s2);
      hazard = (evict_partial_s2 && fetch) || (allocating_s2 && !victim_found_s2);
      needs_mshr = 1'b1;
      needs_evict = allocating_s2 && victim_dirty_s2;
      if (!hazard && mshr_avail_s2 && (!needs_evict || evict_avail_s2)) begin
        accept_s2 = 1'b1;
        tag_mshr_op_valid_s2 = 1'b1;
        if (allocating_s2) begin
          state_we_s2 = 1'b1;
          state_new_s2.valid[victim_way_s2] = 1'b0;
          state_new_s2.dirty[victim_way_s2] = 1'b0;
          state_new_s2.reserved[victim_way_s2] = 1'b1;
          state_new_s2.rrpv = victim_rrpv_s2;
          count_dec_s2[victim_way_s2] = state_s2.valid[victim_way_s2];
        end
        if (needs_evict) begin
          tag_evict_alloc_valid_s2 = 1'b1;
          tag_evict_alloc_s2.line_addr = evict_line_s2;
          tag_evict_alloc_s2.partial = 1'b0;
          data_op_s2.da_valid = 1'b1;
          data_op_s2.way = victim_way_s2;
          data_op_s2.gran = '1;
          data_op_s2.evict = 1'b1;
          data_op_s2.evict_victim = 1'b1;
          data_op_s2.line_addr = evict_line_s2;
          data_op_s2.ecc_kind = EccKindWriteBack;
        end
      end
    end
    if (is_port_s2 || is_prefill_s2) begin
      mshr_short_s2  = !accept_s2 && !hazard && needs_mshr && !mshr_avail_s2;
      evict_short_s2 = !accept_s2 && !hazard && needs_evict && !evict_avail_s2;
      pool_reject_s2 = mshr_short_s2 || evict_short_s2;
    end
  end

endmodule
