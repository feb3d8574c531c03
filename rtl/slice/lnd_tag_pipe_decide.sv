// Tag pipeline S2 decision

module lnd_tag_pipe_decide
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    // slot and its lookups
    input logic is_port_s2,
    input logic is_replay_s2,
    input logic is_install_s2,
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
    input line_addr_t victim_line_s2,
    // resources
    input logic holder_valid,
    input port_idx_t holder_port,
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
    output evict_alloc_t tag_evict_alloc_s2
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

  // Count free MSHRs and eviction entries, keeping one back for another queue's claim
  assign holder_other_s2 = holder_valid && (holder_port != slot_s2.port);
  assign mshr_avail_s2 = mshr_tag_free_count > MshrCountWidth'(holder_other_s2);
  assign evict_avail_s2 = evict_tag_free_count > EvictCountWidth'(holder_other_s2);

  // Decide
  always_comb begin
    logic needs_mshr;
    logic needs_evict;
    logic hazard;
    logic fetch;

    accept_s2 = 1'b0;
    pool_reject_s2 = 1'b0;
    mshr_short_s2 = 1'b0;
    evict_short_s2 = 1'b0;
    hazard = 1'b0;
    needs_mshr = 1'b0;
    needs_evict = 1'b0;
    fetch = 1'b0;
    responds_s2 = 1'b0;
    pop_s2 = 1'b0;
    installed_s2 = 1'b0;
    state_we_s2 = 1'b0;
    state_new_s2 = state_s2;
    tag_mshr_op_valid_s2 = 1'b0;
    tag_mshr_op_s2 = '0;
    tag_evict_alloc_valid_s2 = 1'b0;
    tag_evict_alloc_s2 = '0;
    data_op_s2 = '0;

    tag_mshr_op_s2.line_addr = slot_s2.hdr.line_addr;
    tag_mshr_op_s2.part = slot_s2.hdr.part;
    tag_mshr_op_s2.allocating = allocating_s2;
    tag_mshr_op_s2.target.write = write_s2;
    tag_mshr_op_s2.target.port = slot_s2.port;
    tag_mshr_op_s2.target.tag = slot_s2.hdr.tag;
    tag_mshr_op_s2.target.halves = slot_s2.hdr.halves;
    tag_mshr_op_s2.target.consume_once = slot_s2.hdr.consume_once;
    tag_mshr_op_s2.fill = evict_full_s2 ? FillCopy : FillDram;
    tag_mshr_op_s2.evict_idx = evict_match_s2.idx;

    data_op_s2.set = set_s2;
    data_op_s2.port = slot_s2.port;
    data_op_s2.tag = slot_s2.hdr.tag;
    data_op_s2.halves = slot_s2.hdr.halves;
    data_op_s2.evict_idx = evict_tag_alloc_idx_s2;

    if (is_install_s2) begin
      // Install: the line becomes valid, its way stays reserved for the targets
      accept_s2 = 1'b1;
      installed_s2 = 1'b1;
      state_we_s2 = 1'b1;
      state_new_s2.valid[slot_s2.way] = 1'b1;
      state_new_s2.dirty[slot_s2.way] = mshr_tag_read_dirty_s2;
      state_new_s2.rrpv[slot_s2.way] = RrpvInstall;
      tag_mshr_op_valid_s2 = 1'b1;
      tag_mshr_op_s2.op = MshrOpInstalled;
      tag_mshr_op_s2.idx = slot_s2.mshr;
      data_op_s2.da_valid = 1'b1;
      data_op_s2.da_write = 1'b1;
      data_op_s2.way = slot_s2.way;
      data_op_s2.gran = '1;

      // Acknowledge a head write target
      if (mshr_tag_read_head_s2.write) begin
        tag_mshr_op_s2.op = MshrOpInstallAck;
        data_op_s2.wack = 1'b1;
        data_op_s2.port = mshr_tag_read_head_s2.port;
        data_op_s2.tag = mshr_tag_read_head_s2.tag;
        if (mshr_tag_read_last_s2) begin
          state_new_s2.reserved[slot_s2.way] = 1'b0;
        end
      end
    end else if (is_replay_s2) begin
      tag_mshr_op_valid_s2 = 1'b1;
      tag_mshr_op_s2.idx   = slot_s2.mshr;
      if (slot_s2.ack || slot_s2.fill_err || slot_s2.buffered || hit_s2) begin
        // Served: acknowledge or answer, and free the way after the last target
        accept_s2 = 1'b1;
        pop_s2 = 1'b1;
        tag_mshr_op_s2.op = MshrOpPop;
        if (slot_s2.ack) begin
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
            end
          end
        end
        if (slot_s2.last && !slot_s2.buffered) begin
          state_we_s2 = 1'b1;
          state_new_s2.reserved[slot_s2.way] = 1'b0;
        end
      end else if (evict_partial_s2) begin
        tag_mshr_op_s2.op = MshrOpRetry;
      end else begin
        // The line left after its install: fetch it again into the same way
        accept_s2 = 1'b1;
        tag_mshr_op_s2.op = MshrOpRearm;
      end
    end else if (is_port_s2) begin
      if (mshr_match_s2.hit) begin
        // Merge into an MSHR that has not issued its install
        hazard = !mshr_match_s2.open || install_closing_s2 || mshr_match_s2.full;
        if (!hazard) begin
          accept_s2 = 1'b1;
          tag_mshr_op_valid_s2 = 1'b1;
          tag_mshr_op_s2.op = MshrOpMerge;
          tag_mshr_op_s2.idx = mshr_match_s2.idx;
        end
      end else if (hit_s2) begin
        accept_s2 = 1'b1;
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
        end else begin
          responds_s2 = 1'b1;
          data_op_s2.rsp = 1'b1;
          data_op_s2.gran = gran_of_halves(slot_s2.hdr.halves);
          if (slot_s2.hdr.consume_once) begin
            state_new_s2.valid[hit_way_s2] = 1'b0;
            state_new_s2.dirty[hit_way_s2] = 1'b0;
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
      end else begin
        // Miss: an MSHR, a victim for an allocating miss, and an eviction entry
        // if that victim is dirty
        fetch = !(write_s2 && slot_s2.hdr.stash && full_line_s2);
        hazard = (evict_partial_s2 && fetch) || (allocating_s2 && !victim_found_s2);
        needs_mshr = 1'b1;
        needs_evict = allocating_s2 && victim_dirty_s2;
        if (!hazard && mshr_avail_s2 && (!needs_evict || evict_avail_s2)) begin
          accept_s2 = 1'b1;
          tag_mshr_op_valid_s2 = 1'b1;
          tag_mshr_op_s2.op = MshrOpAlloc;
          tag_mshr_op_s2.idx = mshr_tag_free_idx;
          tag_mshr_op_s2.way = victim_way_s2;
          if (!fetch) begin
            tag_mshr_op_s2.fill = FillNone;
          end
          if (allocating_s2) begin
            state_we_s2 = 1'b1;
            state_new_s2.valid[victim_way_s2] = 1'b0;
            state_new_s2.dirty[victim_way_s2] = 1'b0;
            state_new_s2.reserved[victim_way_s2] = 1'b1;
            state_new_s2.rrpv = victim_rrpv_s2;
          end
          if (needs_evict) begin
            tag_evict_alloc_valid_s2 = 1'b1;
            tag_evict_alloc_s2.line_addr = victim_line_s2;
            tag_evict_alloc_s2.partial = 1'b0;
            data_op_s2.da_valid = 1'b1;
            data_op_s2.way = victim_way_s2;
            data_op_s2.gran = '1;
            data_op_s2.evict = 1'b1;
            data_op_s2.evict_victim = 1'b1;
          end
        end
      end
      mshr_short_s2  = !accept_s2 && !hazard && needs_mshr && !mshr_avail_s2;
      evict_short_s2 = !accept_s2 && !hazard && needs_evict && !evict_avail_s2;
      pool_reject_s2 = mshr_short_s2 || evict_short_s2;
    end
  end

endmodule
