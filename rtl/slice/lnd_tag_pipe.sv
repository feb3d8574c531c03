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
    // MSHRs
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
    input  da_rsp_t                             data_tag_rsp_s5
);

  localparam int SetBits = $clog2(SetsPerSlice);
  localparam int TagWidth = LineAddrWidth - 2 - SetBits;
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
  logic         [NumSources-1:0] src_valid_s0;
  set_idx_t     [NumSources-1:0] src_set_s0;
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
  logic         [  NumPorts-1:0] wait_mshr_q;
  logic         [  NumPorts-1:0] wait_evict_q;
  logic         [  NumPorts-1:0] pool_ready;
  logic                          wake_q;
  logic                          wake_s2;

  // RAMs
  logic         [   NumWays-1:0] tag_ram_en;
  logic         [   NumWays-1:0] tag_ram_we;
  tag_entry_t                    tag_ram_wdata;
  tag_entry_t   [   NumWays-1:0] tag_ram_rdata_s1;
  logic                          state_ram_wr_en;
  ram_addr_t                     state_ram_wr_addr;
  set_state_t                    state_ram_wr_data;
  set_state_t                    state_ram_rdata_s1;

  // S1
  logic                          valid_s1_q;
  slot_t                         slot_s1_q;
  slot_data_t                    slot_data_s1_q;
  set_idx_t                      set_s1;
  logic                          squash_s1;
  set_state_t                    state_s1;
  way_mask_t                     hit_s1;
  way_idx_t                      hit_way_s1;
  evict_match_t                  evict_match_s1;
  mshr_match_t                   mshr_match_s1;
  logic                          victim_found_s1;
  way_idx_t                      victim_way_s1;
  logic                          victim_dirty_s1;
  rrpv_vec_t                     victim_rrpv_s1;
  logic                          rsp_s1;

  // State forward from the previous S2 write
  logic                          fwd_valid_q;
  set_idx_t                      fwd_set_q;
  set_state_t                    fwd_state_q;

  // S2
  logic                          valid_s2_q;
  slot_t                         slot_s2_q;
  slot_data_t                    slot_data_s2_q;
  set_state_t                    state_s2_q;
  logic                          hit_s2_q;
  way_idx_t                      hit_way_s2_q;
  mshr_match_t                   mshr_match_s2_q;
  mshr_match_t                   mshr_match_s2;
  evict_match_t                  evict_match_s2_q;
  logic                          victim_found_s2_q;
  way_idx_t                      victim_way_s2_q;
  logic                          victim_dirty_s2_q;
  rrpv_vec_t                     victim_rrpv_s2_q;
  tag_t                          victim_tag_s2_q;
  set_idx_t                      set_s2;
  logic                          is_port_s2;
  logic                          is_replay_s2;
  logic                          is_install_s2;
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
  slot_data_t                    data_s3_d;
  logic                          pop_s2;
  logic                          installed_s2;

  // Reservation of the next free MSHR and eviction entry for the oldest reject
  logic                          holder_valid_q;
  port_idx_t                     holder_port_q;

  // Credits
  credit_t      [  NumPorts-1:0] credit_q;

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

  // Gather the candidates: install, replay, then the port queues
  always_comb begin
    src_valid_s0[SrcInstall] = mshr_tag_install_valid;
    src_set_s0[SrcInstall] = set_idx(mshr_tag_install.line_addr);
    src_rsp_s0[SrcInstall] = 1'b0;
    src_port_s0[SrcInstall] = '0;
    src_halves_s0[SrcInstall] = '0;

    src_valid_s0[SrcReplay] = mshr_tag_replay_valid;
    src_set_s0[SrcReplay] = set_idx(mshr_tag_replay.line_addr);
    src_rsp_s0[SrcReplay] = !mshr_tag_replay.target.write;
    src_port_s0[SrcReplay] = mshr_tag_replay.target.port;
    src_halves_s0[SrcReplay] = mshr_tag_replay.target.halves;

    for (int port = 0; port < NumPorts; port++) begin
      src_valid_s0[SrcPort+port] = xbar_slice_req_valid[port] && !blocked_q[port] &&
          pool_ready[port];
      src_set_s0[SrcPort+port] = set_idx(xbar_slice_req[port].hdr.line_addr);
      src_rsp_s0[SrcPort+port] = !xbar_slice_req[port].hdr.write;
      src_port_s0[SrcPort+port] = port_idx_t'(port);
      src_halves_s0[SrcPort+port] = xbar_slice_req[port].hdr.halves;
    end
  end

  // Arbitrate
  lnd_tag_pipe_arb #(
      .CreditWidth(CreditWidth)
  ) u_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear_arb_done       (clear_done_q),
      .src_arb_valid_s0     (src_valid_s0),
      .src_arb_set_s0       (src_set_s0),
      .src_arb_rsp_s0       (src_rsp_s0),
      .src_arb_port_s0      (src_port_s0),
      .src_arb_halves_s0    (src_halves_s0),
      .credit_arb_count     (credit_q),
      .pipe_arb_valid_s1    (valid_s1_q),
      .pipe_arb_set_s1      (set_s1),
      .pipe_arb_two_beats_s1(rsp_s1 && (&slot_s1_q.hdr.halves)),
      .pipe_arb_port_s1     (slot_s1_q.port),
      .pipe_arb_rmw_valid   (rmw_valid),
      .pipe_arb_rmw_set     (rmw_set),
      .pipe_arb_rmw_valid_s3(rmw_late_valid[0]),
      .pipe_arb_rmw_bank_s3 (bank_of(rmw_late_set[0])),
      .arb_pipe_gnt_s0      (gnt_s0),
      .arb_pipe_valid_s0    (issue_s0)
  );

  // Build the S0 slot from the winner
  always_comb begin
    slot_s0 = '0;
    slot_data_s0 = '0;
    if (gnt_s0[SrcInstall]) begin
      slot_s0.kind = SlotInstall;
      slot_s0.hdr.line_addr = mshr_tag_install.line_addr;
      slot_s0.hdr.part = mshr_tag_install.part;
      slot_s0.mshr = mshr_tag_install.idx;
      slot_s0.way = mshr_tag_install.way;
    end else if (gnt_s0[SrcReplay]) begin
      slot_s0.kind = SlotReplay;
      slot_s0.port = mshr_tag_replay.target.port;
      slot_s0.hdr.line_addr = mshr_tag_replay.line_addr;
      slot_s0.hdr.tag = mshr_tag_replay.target.tag;
      slot_s0.hdr.halves = mshr_tag_replay.target.halves;
      slot_s0.hdr.consume_once = mshr_tag_replay.target.consume_once;
      slot_s0.mshr = mshr_tag_replay.idx;
      slot_s0.way = mshr_tag_replay.way;
      slot_s0.ack = mshr_tag_replay.target.write;
      slot_s0.last = mshr_tag_replay.last;
      slot_s0.fill_err = mshr_tag_replay.fill_err;
      slot_s0.buffered = !mshr_tag_replay.allocating;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (gnt_s0[SrcPort+port]) begin
          slot_s0.kind = SlotPort;
          slot_s0.port = port_idx_t'(port);
          slot_s0.hdr = xbar_slice_req[port].hdr;
          slot_data_s0.data = xbar_slice_req[port].data;
          slot_data_s0.strb = xbar_slice_req[port].strb;
        end
      end
    end
  end

  assign set_s0 = ram_addr_t'(set_idx(slot_s0.hdr.line_addr));
  assign tag_mshr_install_take_s0 = gnt_s0[SrcInstall];
  assign tag_mshr_replay_take_s0 = gnt_s0[SrcReplay];
  assign slice_xbar_req_issue = gnt_s0[SrcPort+:NumPorts];

  // A reject at S2 squashes the younger slots of its queue in S1 and S0
  assign squash_s0 = reject_s2 && is_port_s2 && (slot_s0.kind == SlotPort) &&
      (slot_s0.port == slot_s2_q.port);
  assign squash_s1 = reject_s2 && is_port_s2 && (slot_s1_q.kind == SlotPort) &&
      (slot_s1_q.port == slot_s2_q.port);

  // Write the tag of an install, read every way for other slots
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
      valid_s1_q <= issue_s0 && !squash_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_s0) begin
      slot_s1_q      <= slot_s0;
      slot_data_s1_q <= slot_data_s0;
    end
  end

  assign set_s1 = set_idx(slot_s1_q.hdr.line_addr);
  assign rsp_s1 = valid_s1_q && ((slot_s1_q.kind == SlotPort) ? !slot_s1_q.hdr.write :
      ((slot_s1_q.kind == SlotReplay) && !slot_s1_q.ack));

  // Forward the state written at S2 one cycle ago
  assign state_s1 = (fwd_valid_q && (fwd_set_q == set_s1)) ? fwd_state_q : state_ram_rdata_s1;

  // Compare tags
  always_comb begin
    hit_way_s1 = '0;
    for (int way = 0; way < NumWays; way++) begin
      hit_s1[way] = state_s1.valid[way] &&
          (tag_ram_rdata_s1[way].tag == tag_of(slot_s1_q.hdr.line_addr));
      if (hit_s1[way]) begin
        hit_way_s1 = way_idx_t'(way);
      end
    end
  end

  // Look up the MSHRs and the eviction buffer
  assign tag_mshr_lookup_addr_s1  = slot_s1_q.hdr.line_addr;
  assign tag_evict_lookup_addr_s1 = slot_s1_q.hdr.line_addr;

  // Drop a match on an entry that retires in this cycle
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

  // Choose the victim
  lnd_tag_pipe_victim u_victim (
      .state_victim_state_s1(state_s1),
      .req_victim_mask_s1   (slot_s1_q.hdr.mask),
      .victim_tag_found_s1  (victim_found_s1),
      .victim_tag_way_s1    (victim_way_s1),
      .victim_tag_dirty_s1  (victim_dirty_s1),
      .victim_tag_rrpv_s1   (victim_rrpv_s1)
  );

  // Register the lookup into S2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q && !squash_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      slot_s2_q         <= slot_s1_q;
      slot_data_s2_q    <= slot_data_s1_q;
      state_s2_q        <= state_s1;
      hit_s2_q          <= |hit_s1;
      hit_way_s2_q      <= hit_way_s1;
      mshr_match_s2_q   <= mshr_match_s1;
      evict_match_s2_q  <= evict_match_s1;
      victim_found_s2_q <= victim_found_s1;
      victim_way_s2_q   <= victim_way_s1;
      victim_dirty_s2_q <= victim_dirty_s1;
      victim_rrpv_s2_q  <= victim_rrpv_s1;
      victim_tag_s2_q   <= tag_ram_rdata_s1[victim_way_s1].tag;
    end
  end

  // Check again that the MSHR takes merges, because a failed fill sends it to
  // Replay without an install in the cycle after the S1 lookup
  always_comb begin
    mshr_match_s2 = mshr_match_s2_q;
    mshr_match_s2.open = mshr_match_s2_q.open && mshr_tag_open[mshr_match_s2_q.idx];
  end

  // Classify the S2 slot
  assign set_s2 = set_idx(slot_s2_q.hdr.line_addr);
  assign is_port_s2 = valid_s2_q && (slot_s2_q.kind == SlotPort);
  assign is_replay_s2 = valid_s2_q && (slot_s2_q.kind == SlotReplay);
  assign is_install_s2 = valid_s2_q && (slot_s2_q.kind == SlotInstall);
  assign write_s2 = is_port_s2 && slot_s2_q.hdr.write;
  assign read_s2 = (is_port_s2 && !slot_s2_q.hdr.write) || (is_replay_s2 && !slot_s2_q.ack);

  // Decide
  lnd_tag_pipe_decide u_decide (
      .is_port_s2(is_port_s2),
      .is_replay_s2(is_replay_s2),
      .is_install_s2(is_install_s2),
      .read_s2(read_s2),
      .write_s2(write_s2),
      .slot_s2(slot_s2_q),
      .strb_s2(slot_data_s2_q.strb),
      .set_s2(set_s2),
      .state_s2(state_s2_q),
      .hit_s2(hit_s2_q),
      .hit_way_s2(hit_way_s2_q),
      .mshr_match_s2(mshr_match_s2),
      .evict_match_s2(evict_match_s2_q),
      .victim_found_s2(victim_found_s2_q),
      .victim_way_s2(victim_way_s2_q),
      .victim_dirty_s2(victim_dirty_s2_q),
      .victim_rrpv_s2(victim_rrpv_s2_q),
      .victim_line_s2(line_of(victim_tag_s2_q, ram_addr_t'(set_s2))),
      .holder_valid(holder_valid_q),
      .holder_port(holder_port_q),
      .mshr_tag_free_count(mshr_tag_free_count),
      .mshr_tag_free_idx(mshr_tag_free_idx),
      .mshr_tag_read_dirty_s2(mshr_tag_read_dirty_s2),
      .mshr_tag_read_head_s2(mshr_tag_read_head_s2),
      .mshr_tag_read_last_s2(mshr_tag_read_last_s2),
      .mshr_tag_install_valid(mshr_tag_install_valid),
      .mshr_tag_install_idx(mshr_tag_install.idx),
      .evict_tag_free_count(evict_tag_free_count),
      .evict_tag_alloc_idx_s2(evict_tag_alloc_idx_s2),
      .evict_tag_retire_valid(evict_tag_retire_valid),
      .evict_tag_retire_idx(evict_tag_retire_idx),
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
      .tag_evict_alloc_s2(tag_evict_alloc_s2)
  );

  assign reject_s2 = valid_s2_q && !accept_s2;
  assign rsp_s2 = read_s2;

  // Read the line buffer for an install or a non-allocating replay
  assign tag_mshr_read_idx_s2 = slot_s2_q.mshr;
  assign tag_mshr_wdata_s2 = slot_data_s2_q.data;
  assign tag_mshr_wstrb_s2 = slot_data_s2_q.strb;

  always_comb begin
    data_s3_d = slot_data_s2_q;
    if (is_install_s2 || (is_replay_s2 && slot_s2_q.buffered)) begin
      data_s3_d.data = mshr_tag_read_data_s2;
    end
  end

  // Commit or rewind the queue of a port slot
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      slice_xbar_req_commit[port] = is_port_s2 && accept_s2 && (slot_s2_q.port == port_idx_t'(port));
      slice_xbar_req_rewind[port] = is_port_s2 && !accept_s2 && (slot_s2_q.port == port_idx_t'(port));
    end
  end

  // Wake queues rejected on a line hazard when an MSHR, a target or an eviction
  // entry frees up
  assign wake_s2 = (valid_s2_q && (pop_s2 || installed_s2)) || evict_tag_retire_valid;
  assign tag_mshr_wake = wake_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q <= 1'b0;
      blocked_q <= '0;
    end else begin
      wake_q <= wake_s2;
      for (int port = 0; port < NumPorts; port++) begin
        if (slice_xbar_req_rewind[port]) begin
          blocked_q[port] <= !pool_reject_s2 && !(wake_s2 || wake_q);
        end else if (wake_s2) begin
          blocked_q[port] <= 1'b0;
        end
      end
    end
  end

  // Hold a queue rejected for want of an MSHR or an eviction entry until the
  // pool has one it may take, so its retries do not spend the slots of others
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_mshr_q  <= '0;
      wait_evict_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (slice_xbar_req_rewind[port]) begin
          wait_mshr_q[port]  <= mshr_short_s2;
          wait_evict_q[port] <= evict_short_s2;
        end else if (slice_xbar_req_issue[port]) begin
          wait_mshr_q[port]  <= 1'b0;
          wait_evict_q[port] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic held_back;
      held_back = holder_valid_q && (holder_port_q != port_idx_t'(port));
      pool_ready[port] =
          (!wait_mshr_q[port] || (mshr_tag_free_count > MshrCountWidth'(held_back))) &&
          (!wait_evict_q[port] || (evict_tag_free_count > EvictCountWidth'(held_back)));
    end
  end

  // The oldest request rejected for want of an MSHR or eviction entry holds the
  // next one freed until it passes S2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_valid_q <= 1'b0;
      holder_port_q  <= '0;
    end else begin
      if (is_port_s2 && accept_s2 && holder_valid_q && (holder_port_q == slot_s2_q.port)) begin
        holder_valid_q <= 1'b0;
      end else if (is_port_s2 && pool_reject_s2 && !holder_valid_q) begin
        holder_valid_q <= 1'b1;
        holder_port_q  <= slot_s2_q.port;
      end
    end
  end

  // Response credits: taken at issue, returned by a slot that ends without a
  // response and by the response queue as it drains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        credit_q[port] <= credit_t'(RspQueueDepth);
      end
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        credit_t take;
        credit_t give;
        take = '0;
        give = credit_t'(xbar_slice_rsp_credit[port]);
        if (issue_s0 && !squash_s0 && (slot_s0.kind != SlotInstall) && !slot_s0.ack &&
            !((slot_s0.kind == SlotPort) && slot_s0.hdr.write) &&
            (slot_s0.port == port_idx_t'(port))) begin
          take = credit_t'(beats_of(slot_s0.hdr.halves));
        end
        if (valid_s1_q && squash_s1 && rsp_s1 && (slot_s1_q.port == port_idx_t'(port))) begin
          give = give + credit_t'(beats_of(slot_s1_q.hdr.halves));
        end
        if (rsp_s2 && !responds_s2 && (slot_s2_q.port == port_idx_t'(port))) begin
          give = give + credit_t'(beats_of(slot_s2_q.hdr.halves));
        end
        credit_q[port] <= credit_q[port] + give - take;
      end
    end
  end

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
      fwd_set_q   <= set_s2;
      fwd_state_q <= state_new_s2;
    end
  end

  // Track partial writes on their way to the S6 write
  assign rmw_valid[0] = valid_s1_q && (slot_s1_q.kind == SlotPort) && slot_s1_q.hdr.write &&
      slot_s1_q.hdr.partial;
  assign rmw_set[0] = set_s1;
  assign rmw_valid[1] = write_s2 && slot_s2_q.hdr.partial;
  assign rmw_set[1] = set_s2;
  assign rmw_valid[4:2] = rmw_late_valid;
  assign rmw_set[4:2] = rmw_late_set;

  // Run S3 to S6
  lnd_tag_pipe_data u_data (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pipe_data_valid_s2     (valid_s2_q && accept_s2),
      .pipe_data_op_s2        (data_op_s2),
      .pipe_data_line_s2      (data_s3_d),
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
      .tag_evict_data_valid_s6(tag_evict_data_valid_s6),
      .tag_evict_data_idx_s6  (tag_evict_data_idx_s6),
      .tag_evict_data_s6      (tag_evict_data_s6),
      .tag_evict_strb_s6      (tag_evict_strb_s6),
      .data_pipe_rmw_valid    (rmw_late_valid),
      .data_pipe_rmw_set      (rmw_late_set)
  );

endmodule
