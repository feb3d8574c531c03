// Tag pipeline S2 decision

module lnd_tag_pipe_decide
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // slot in S1 and its lookups
    input logic valid_s1,
    input logic squash_s1,
    // Only the kind and the flags of a slot are sorted at S1
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t slot_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic hit_s1,
    input logic pending_s1,
    input logic mshr_hit_s1,
    input mshr_idx_t mshr_idx_s1,
    input logic mshr_installed_s1,
    input logic [NumPorts-1:0] mshr_read_ports_s1,
    input logic evict_full_s1,
    input logic evict_partial_s1,
    input logic victim_found_s1,
    input logic victim_dirty_s1,
    input logic allocating_s1,
    input logic full_line_s1,
    input logic mshr_head_prefill_s1,
    // slot in S2 and its lookups
    input logic is_port_s2,
    input logic is_replay_s2,
    input logic is_install_s2,
    input logic is_walk_s2,
    input logic write_s2,
    input logic allocating_s2,
    // The slot kind arrives decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t slot_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input line_strb_t strb_s2,
    input set_idx_t set_s2,
    input set_state_t state_s2,
    input way_idx_t hit_way_s2,
    // The hits were sorted at S1
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_match_t mshr_match_s2,
    input evict_match_t evict_match_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input way_idx_t victim_way_s2,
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
    input logic walk_room,
    input logic [MshrCountWidth-1:0] mshr_tag_free_count,
    input mshr_idx_t mshr_tag_free_idx,
    input logic mshr_dirty_s2,
    // An install finishes only a head prefill target
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_target_t mshr_head_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic mshr_last_s2,
    input logic mshr_tag_install_valid,
    input mshr_idx_t mshr_tag_install_idx,
    input logic [EvictCountWidth-1:0] evict_tag_free_count,
    input evict_idx_t evict_tag_alloc_idx_s2,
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
    // walk result, prefill outcome and counter events
    output way_mask_t walk_left_s2,
    output way_mask_t walk_out_ways_s2,
    output logic [EvictCountWidth-1:0] walk_reserve_s2,
    output logic pf_done_s2,
    output logic pf_err_s2,
    output logic hit_served_s2,
    output logic count_inc_s2,
    output way_mask_t count_dec_s2
);

  localparam logic [RrpvWidth-1:0] RrpvInstall = RrpvWidth'(2);

  // Case of a slot, sorted at S1
  typedef struct packed {
    logic merge;
    logic hit;
    logic around;
    logic pf_done;
    logic miss;
    logic replay_served;
    logic miss_hazard;
    logic miss_evict;
    logic line_wait;
  } slot_case_t;

  // MSHR update prepared at S1
  typedef struct packed {
    mshr_op_e  op;
    logic      free_idx;
    mshr_idx_t idx;
    fill_src_e fill;
    logic      write;
    logic      prefill;
  } op_plan_t;

  slot_case_t case_s1;
  slot_case_t case_s2_q;
  op_plan_t   plan_s1;
  op_plan_t   plan_s2_q;
  logic       port_s1;
  logic       prefill_s1;
  logic       write_s1;
  logic       shared_s1;
  logic       install_closing_s2;
  logic       holder_other_s2;
  logic       mshr_avail_s2;
  logic       evict_avail_s2;
  logic       walk_evict_avail_s2;
  logic       evict_free_one;
  logic       evict_free_two;
  logic       evict_free_three;
  logic       merge_ok_s2;
  logic       miss_ok_s2;
  logic       walk_write_back_s2;
  way_mask_t  walk_take_s2;

  // Count the set bits of a way mask
  function automatic logic [EvictCountWidth-1:0] ways_count(way_mask_t ways);
    logic [EvictCountWidth-1:0] count;
    count = '0;
    for (int way = 0; way < NumWays; way++) begin
      count = count + EvictCountWidth'(ways[way]);
    end
    return count;
  endfunction

  // Sort the slot into its case at S1 from its kind and lookups, so that S2
  // starts from registers. Only a port slot can be squashed at S1.
  assign port_s1 = valid_s1 && !squash_s1 && (slot_s1.kind == SlotPort);
  assign prefill_s1 = valid_s1 && (slot_s1.kind == SlotPrefill);
  assign write_s1 = port_s1 && slot_s1.hdr.write;

  // Let a port with no read target in an installed MSHR that is replaying hit the line. Only a
  // port with a read target waiting there could see its reads go backwards.
  assign shared_s1 = mshr_installed_s1 && !mshr_read_ports_s1[slot_s1.port] && hit_s1;

  // Hold back every slot of a line waiting in the read-out lane but a read that hits it, so
  // that the line is written back as the walk slot left it. A replay waits only to re-arm.
  always_comb begin
    logic fetch;
    logic wait_line;
    fetch = !(write_s1 && slot_s1.hdr.stash && full_line_s1);
    wait_line = pending_s1 && (write_s1 || prefill_s1 || !hit_s1);
    case_s1.merge = port_s1 && mshr_hit_s1 && !shared_s1 && !wait_line;
    case_s1.hit = port_s1 && (!mshr_hit_s1 || shared_s1) && hit_s1 && !wait_line;
    case_s1.around = write_s1 && !mshr_hit_s1 && !hit_s1 && !allocating_s1 && !wait_line;
    case_s1.pf_done = prefill_s1 && (hit_s1 || mshr_hit_s1 || !allocating_s1) && !wait_line;
    case_s1.miss = ((port_s1 && !mshr_hit_s1 && !hit_s1 && !(write_s1 && !allocating_s1)) ||
        (prefill_s1 && !hit_s1 && !mshr_hit_s1 && allocating_s1)) && !wait_line;
    case_s1.replay_served = slot_s1.ack || slot_s1.prefill || slot_s1.fill_err ||
        slot_s1.buffered || hit_s1;
    case_s1.miss_hazard = (evict_partial_s1 && fetch) || (allocating_s1 && !victim_found_s1);
    case_s1.miss_evict = allocating_s1 && victim_dirty_s1;
    case_s1.line_wait = wait_line;
  end

  // Prepare the MSHR update: the operation, and the entry unless a new one is
  // taken, which is the lowest free entry at S2
  always_comb begin
    plan_s1 = '0;
    plan_s1.fill = evict_full_s1 ? FillCopy : FillDram;
    plan_s1.write = write_s1;
    plan_s1.prefill = prefill_s1;
    plan_s1.idx = slot_s1.mshr;
    if (slot_s1.kind == SlotInstall) begin
      plan_s1.op = mshr_head_prefill_s1 ? MshrOpInstallAck : MshrOpInstalled;
    end else if (slot_s1.kind == SlotReplay) begin
      if (case_s1.replay_served) begin
        plan_s1.op = MshrOpPop;
      end else if (evict_partial_s1 || pending_s1) begin
        plan_s1.op = MshrOpRetry;
      end else begin
        plan_s1.op = MshrOpRearm;
      end
    end else if (mshr_hit_s1) begin
      plan_s1.idx = mshr_idx_s1;
      plan_s1.op  = (slot_s1.kind == SlotPort) ? MshrOpMerge : MshrOpNone;
    end else begin
      plan_s1.free_idx = 1'b1;
      plan_s1.op = MshrOpAlloc;
      if (write_s1 && slot_s1.hdr.stash && full_line_s1) begin
        plan_s1.fill = FillNone;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      case_s2_q <= '0;
    end else begin
      case_s2_q <= case_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      plan_s2_q <= plan_s1;
    end
  end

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
  assign walk_evict_avail_s2 = (holder_valid && !walk_claim) ? evict_free_two : evict_free_one;

  always_comb begin
    if (holder_other_s2 && walk_claim) begin
      evict_avail_s2 = evict_free_three;
    end else if (holder_other_s2 || walk_claim) begin
      evict_avail_s2 = evict_free_two;
    end else begin
      evict_avail_s2 = evict_free_one;
    end
  end

  // Merge into an MSHR that has not offered its install and has room
  assign merge_ok_s2 = mshr_match_s2.open && !install_closing_s2 && !mshr_match_s2.full;

  // A miss needs an MSHR, and an eviction entry if its victim is dirty
  assign miss_ok_s2 = !case_s2_q.miss_hazard && mshr_avail_s2 &&
      (!case_s2_q.miss_evict || evict_avail_s2);

  // A walk writes back its lowest dirty line when it can have an entry
  assign walk_write_back_s2 = is_walk_s2 && (walk_clean || walk_invalidate) &&
      (walk_dirty_s2 != '0) && walk_evict_avail_s2;

  // Take as many dirty lines as entries may be had, the lowest first. Every line but the
  // lowest reserves its entry and goes to the read-out lane, if the lane has room.
  always_comb begin
    logic [EvictCountWidth-1:0] limit;
    limit = evict_tag_free_count - EvictCountWidth'(holder_valid && !walk_claim);
    if (!walk_room) begin
      limit = EvictCountWidth'(1'b1);
    end
    for (int way = 0; way < NumWays; way++) begin
      walk_take_s2[way] = walk_write_back_s2 && walk_dirty_s2[way] &&
          (ways_count(walk_dirty_s2 & way_mask_t'((1 << way) - 1)) < limit);
    end
  end

  assign walk_out_ways_s2 = walk_take_s2 & ~walk_pick_s2;
  assign walk_reserve_s2 = ways_count(walk_out_ways_s2);

  // Accept the slot, and send the valids of the MSHR update and the eviction
  // entry, as sums over the cases
  assign tag_mshr_op_valid_s2 = is_install_s2 || is_replay_s2 ||
      (case_s2_q.merge && merge_ok_s2) || (case_s2_q.miss && miss_ok_s2);
  assign tag_evict_alloc_valid_s2 = walk_write_back_s2 || (case_s2_q.around && evict_avail_s2) ||
      (case_s2_q.miss && miss_ok_s2 && case_s2_q.miss_evict);
  assign accept_s2 = is_install_s2 || is_walk_s2 ||
      (is_replay_s2 && (case_s2_q.replay_served ||
      (!evict_match_s2.hit_partial && !case_s2_q.line_wait))) ||
      case_s2_q.pf_done || (case_s2_q.merge && merge_ok_s2) || case_s2_q.hit ||
      (case_s2_q.around && evict_avail_s2) || (case_s2_q.miss && miss_ok_s2);

  // Report a miss short of a pool, not one held back by a hazard
  assign mshr_short_s2 = case_s2_q.miss && !case_s2_q.miss_hazard && !mshr_avail_s2;
  assign evict_short_s2 = (case_s2_q.around && !evict_avail_s2) ||
      (case_s2_q.miss && !case_s2_q.miss_hazard && case_s2_q.miss_evict && !evict_avail_s2);
  assign pool_reject_s2 = mshr_short_s2 || evict_short_s2;

  // Fill in the MSHR update from registers, so that only its valid waits for
  // the decision; the MSHR merge decodes index and operation early
  always_comb begin
    tag_mshr_op_s2 = '0;
    tag_mshr_op_s2.op = plan_s2_q.op;
    tag_mshr_op_s2.idx = plan_s2_q.free_idx ? mshr_tag_free_idx : plan_s2_q.idx;
    tag_mshr_op_s2.line_addr = slot_s2.hdr.line_addr;
    tag_mshr_op_s2.part = slot_s2.hdr.part;
    tag_mshr_op_s2.allocating = allocating_s2;
    tag_mshr_op_s2.target.prefill = plan_s2_q.prefill;
    tag_mshr_op_s2.target.write = plan_s2_q.write;
    tag_mshr_op_s2.target.port = slot_s2.port;
    tag_mshr_op_s2.target.tag = slot_s2.hdr.tag;
    tag_mshr_op_s2.target.halves = slot_s2.hdr.halves;
    tag_mshr_op_s2.target.consume_once = slot_s2.hdr.consume_once;
    tag_mshr_op_s2.fill = plan_s2_q.fill;
    tag_mshr_op_s2.evict_idx = evict_match_s2.idx;
    tag_mshr_op_s2.way = victim_way_s2;
  end

  // Work out the state write, the data array access, the response and the
  // reports of the case
  always_comb begin
    way_mask_t walk_clean_ways;

    walk_clean_ways = '0;
    responds_s2 = 1'b0;
    pop_s2 = 1'b0;
    installed_s2 = 1'b0;
    state_we_s2 = 1'b0;
    state_new_s2 = state_s2;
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
      installed_s2 = 1'b1;
      count_inc_s2 = 1'b1;
      state_we_s2 = 1'b1;
      state_new_s2.valid[slot_s2.way] = 1'b1;
      state_new_s2.dirty[slot_s2.way] = mshr_dirty_s2;
      state_new_s2.rrpv[slot_s2.way] = RrpvInstall;
      data_op_s2.da_valid = 1'b1;
      data_op_s2.da_write = 1'b1;
      data_op_s2.way = slot_s2.way;
      data_op_s2.gran = '1;

      // Finish a head prefill target. The MSHR acknowledges its write targets
      // itself, so the way is released here when no read is left to replay.
      if (mshr_head_s2.prefill) begin
        pf_done_s2 = 1'b1;
      end
      if (mshr_last_s2) begin
        state_new_s2.reserved[slot_s2.way] = 1'b0;
      end
    end else if (is_replay_s2 && case_s2_q.replay_served) begin
      // Served: acknowledge, finish or answer, and free the way after the last target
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
    end else if (is_walk_s2) begin
      // Walk: apply the command to clean lines on a first visit, and write back
      // the lowest dirty line if an eviction entry can be had
      if (walk_clean || walk_invalidate) begin
        walk_clean_ways = slot_s2.again ? '0 : (walk_match_s2 & ~walk_dirty_s2);
        walk_left_s2 = walk_dirty_s2 & ~walk_take_s2;
      end
      if (walk_invalidate) begin
        state_new_s2.valid = state_s2.valid & ~walk_clean_ways;
        count_dec_s2 = walk_clean_ways;
        state_we_s2 = walk_clean_ways != '0;
      end
      if (walk_write_back_s2) begin
        state_we_s2 = 1'b1;
        state_new_s2.dirty = state_s2.dirty & ~walk_take_s2;
        if (walk_invalidate) begin
          state_new_s2.valid = state_s2.valid & ~(walk_clean_ways | walk_take_s2);
          count_dec_s2 = walk_clean_ways | walk_take_s2;
        end
        data_op_s2.da_valid = 1'b1;
        data_op_s2.way = walk_way_s2;
        data_op_s2.gran = '1;
        data_op_s2.evict = 1'b1;
        data_op_s2.evict_victim = 1'b1;
        data_op_s2.line_addr = evict_line_s2;
        data_op_s2.ecc_kind = EccKindWriteBack;
      end
    end else if (case_s2_q.pf_done) begin
      // Prefill of a line that is cached or on its way: nothing to do
      pf_done_s2 = 1'b1;
    end else if (case_s2_q.hit) begin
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
    end else if (case_s2_q.around) begin
      // Write around the cache through the eviction buffer
      data_op_s2.evict = 1'b1;
      data_op_s2.wack  = 1'b1;
    end else if (case_s2_q.miss && miss_ok_s2) begin
      // Miss: reserve the victim, and read it out if it is dirty
      if (allocating_s2) begin
        state_we_s2 = 1'b1;
        state_new_s2.valid[victim_way_s2] = 1'b0;
        state_new_s2.dirty[victim_way_s2] = 1'b0;
        state_new_s2.reserved[victim_way_s2] = 1'b1;
        state_new_s2.rrpv = victim_rrpv_s2;
        count_dec_s2[victim_way_s2] = state_s2.valid[victim_way_s2];
      end
      if (case_s2_q.miss_evict) begin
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

endmodule
