// Tag pipeline checker

module lnd_tag_pipe_chk
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int RspQueueDepth = 16,
    parameter int CreditWidth = 6,
    parameter int SetsPerSlice = 1024,
    localparam int SetBits = $clog2(SetsPerSlice),
    localparam int TagWidth = LineAddrWidth - 2 - SetBits
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                clear_done,
    input logic                                                issue_s0,
    input logic         [       NumPorts-1:0]                  req_valid,
    input logic         [       NumPorts-1:0]                  req_issue,
    input logic         [       NumPorts-1:0]                  req_commit,
    input logic         [       NumPorts-1:0]                  req_rewind,
    input logic         [       NumPorts-1:0]                  wait_mshr,
    input logic         [       NumPorts-1:0]                  wait_evict,
    input logic                                                holder_valid,
    input port_idx_t                                           holder_port,
    input logic         [ MshrCountWidth-1:0]                  mshr_free_count,
    input logic         [EvictCountWidth-1:0]                  evict_free_count,
    input logic         [       NumPorts-1:0][CreditWidth-1:0] credit,
    input logic                                                valid_s1,
    input set_idx_t                                            set_s1,
    input set_idx_t                                            issue_set_s1,
    input logic                                                kind_install_s1,
    input way_mask_t                                           hit_s1,
    input logic                                                valid_s2,
    input set_idx_t                                            set_s2,
    input set_idx_t                                            issue_set_s2,
    input slot_t                                               slot_s2,
    input set_state_t                                          state_s2,
    input logic                                                hit_s2,
    input way_idx_t                                            hit_way_s2,
    input logic                                                victim_dirty_s2,
    input way_idx_t                                            victim_way_s2,
    input logic                                                op_valid_s2,
    input mshr_op_t                                            op_s2,
    input logic                                                evict_alloc_valid_s2,
    input logic                                                da_req_valid_s3,
    input da_req_t                                             da_req_s3,
    input logic                                                da_wr_valid_s6,
    input da_req_t                                             da_wr_s6,
    input logic         [                2:0]                  rmw_late_valid,
    input set_idx_t     [                2:0]                  rmw_late_set,
    input logic                                                rsp_first_valid_s6,
    input port_idx_t                                           rsp_first_port_s6,
    input logic                                                rsp_second_valid,
    input port_idx_t                                           rsp_second_port,
    // walk slots
    input logic                                                walk_valid,
    input logic                                                walk_take,
    input logic                                                walk_rsp_valid,
    input logic                                                accept_s2,
    input logic                                                state_we_s2,
    input set_state_t                                          state_new_s2,
    input data_op_t                                            data_op_s2,
    // prefill slots
    input logic                                                pf_take,
    input logic                                                pf_pop,
    input slot_t                                               slot_s1,
    // counters and credits
    input logic                                                count_inc_s2,
    input way_mask_t                                           count_dec_s2,
    input logic         [       NumPorts-1:0]                  credit_ok,
    // slot candidates and grant at S0
    input logic         [     NumSources-1:0]                  src_valid,
    input set_idx_t     [     NumSources-1:0]                  src_set,
    input logic         [     NumSources-1:0]                  src_rsp,
    input halves_t      [     NumSources-1:0]                  src_halves,
    input logic         [     NumSources-1:0]                  src_partial,
    input logic         [     NumSources-1:0]                  src_gnt,
    // urgent port turn
    input logic         [       NumPorts-1:0]                  urgent,
    input set_idx_t                                            urgent_set,
    // read-out lane
    input way_mask_t                                           walk_pick_s2,
    input logic                                                out_push_s2,
    input way_mask_t                                           out_ways_s2,
    input logic         [EvictCountWidth-1:0]                  reserve_s2,
    input logic                                                out_launch,
    input set_idx_t                                            out_set,
    input way_idx_t                                            out_way,
    input logic                                                evict_s3,
    input logic                                                evict_data_valid_s6,
    input logic                                                out_data_valid,
    input logic                                                out_offer,
    input set_idx_t                                            out_lane_set,
    input logic                                                out_gnt,
    input logic                                                out_head_valid,
    input way_mask_t                                           out_pend_ways,
    input way_mask_t                                           out_skip_s1,
    input logic                                                out_match_s1,
    input logic                                                out_alloc_valid,
    input line_addr_t                                          out_alloc_line,
    input evict_idx_t                                          out_alloc_idx,
    input evict_match_t                                        evict_match_s1,
    input logic         [        NumWays-1:0][   TagWidth-1:0] tags_s2
);

  // Slot bounds proved on the arbiter, counted in cycles an offer waits without a grant
  localparam int WalkBound = 9;
  localparam int PortBound = 13;
  localparam int ContendedBound = 43;
  localparam int WaitWidth = 6;

  // A chosen way waits for its offer, for the grant of an offer the maintenance source has
  // waiting, for its own grant and for its slot to reach S3
  localparam int OutWayBound = OutOfferWait + 2 * WalkBound + 3;
  localparam int OutStages = 3;

  logic alloc_s2;
  logic [NumPorts-1:0] waiting_q;
  logic replay_served_s2;
  logic walk_s2;
  logic prefill_s1;
  logic prefill_s2;
  way_mask_t dirty_cleared_s2;
  way_mask_t valid_cleared_s2;
  way_mask_t valid_set_s2;

  assign alloc_s2 = op_valid_s2 && (op_s2.op == MshrOpAlloc) && op_s2.allocating;
  assign replay_served_s2 = valid_s2 && (slot_s2.kind == SlotReplay) && hit_s2 &&
      !slot_s2.buffered && !slot_s2.fill_err && !slot_s2.ack;

  assign walk_s2 = valid_s2 && (slot_s2.kind == SlotWalk);
  assign prefill_s1 = valid_s1 && (slot_s1.kind == SlotPrefill);
  assign prefill_s2 = valid_s2 && (slot_s2.kind == SlotPrefill);
  assign dirty_cleared_s2 = state_we_s2 ? (state_s2.dirty & ~state_new_s2.dirty) : '0;
  assign valid_cleared_s2 = state_we_s2 ? (state_s2.valid & ~state_new_s2.valid) : '0;
  assign valid_set_s2 = state_we_s2 ? (state_new_s2.valid & ~state_s2.valid) : '0;

  // Only a valid line is dirty
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s2 |-> ((state_s2.dirty & ~state_s2.valid) == '0))
  else $error("lnd_tag_pipe_chk: a dirty way is not valid");

  // No slot before the state clear ends
  assert property (@(posedge clk) disable iff (!rst_n) issue_s0 |-> clear_done)
  else $error("lnd_tag_pipe: slot issued before the state clear ended");

  // Queue protocol
  for (genvar port = 0; port < NumPorts; port++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n) req_issue[port] |-> req_valid[port])
    else $error("lnd_tag_pipe: issue from an empty queue %0d", port);
    assert property (@(posedge clk) disable iff (!rst_n) !(req_commit[port] && req_rewind[port]))
    else $error("lnd_tag_pipe: commit and rewind together on queue %0d", port);
    assert property (@(posedge clk) disable iff (!rst_n)
        credit[port] <= CreditWidth'(RspQueueDepth))
    else $error("lnd_tag_pipe: response credits of port %0d out of range", port);

    // A queue rejected for want of a pool retries only once the pool has an entry for it
    assert property (@(posedge clk) disable iff (!rst_n) (req_issue[port] && wait_mshr[port]) |->
        (mshr_free_count > MshrCountWidth'(holder_valid && (holder_port != port_idx_t'(port)))))
    else $error("lnd_tag_pipe: queue %0d retried with no MSHR it may take", port);
    assert property (@(posedge clk) disable iff (!rst_n) (req_issue[port] && wait_evict[port]) |->
        (evict_free_count > EvictCountWidth'(holder_valid && (holder_port != port_idx_t'(port)))))
    else $error("lnd_tag_pipe: queue %0d retried with no eviction entry it may take", port);
  end

  // The claim on the next free entry passes only to a queue that waited for a pool
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= wait_mshr | wait_evict;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (holder_valid && $past(
      holder_valid
  ) && (holder_port != $past(
      holder_port
  ))) |-> waiting_q[holder_port])
  else $error("lnd_tag_pipe: claim handed to queue %0d, which did not wait", holder_port);

  // The S0 compares see the sets of the slots in S1 and S2
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> (issue_set_s1 == set_s1))
  else $error("lnd_tag_pipe: S0 copy of the S1 set differs from the slot");
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> (issue_set_s2 == set_s2))
  else $error("lnd_tag_pipe: S0 copy of the S2 set differs from the slot");

  // Same-set slots are two cycles apart
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s1 && valid_s2) |-> (set_s1 != set_s2))
  else $error("lnd_tag_pipe: same set in S1 and S2");

  // A line hits in one way at most
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s1 && !kind_install_s1) |-> $onehot0(
      hit_s1
  ))
  else $error("lnd_tag_pipe: line hits in two ways");

  // Victim inside the request's mask, never reserved
  assert property (@(posedge clk) disable iff (!rst_n) alloc_s2 |-> slot_s2.hdr.mask[victim_way_s2])
  else $error("lnd_tag_pipe: victim outside the request's mask");
  assert property (@(posedge clk) disable iff (!rst_n) alloc_s2 |-> !state_s2.reserved[victim_way_s2])
  else $error("lnd_tag_pipe: reserved way chosen as victim");
  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_s2 && victim_dirty_s2) |-> evict_alloc_valid_s2)
  else $error("lnd_tag_pipe: dirty victim without an eviction entry");

  // An install fills its own reserved, invalid way
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s2 && (slot_s2.kind == SlotInstall)) |->
      (state_s2.reserved[slot_s2.way] && !state_s2.valid[slot_s2.way]))
  else $error("lnd_tag_pipe: install into a way it does not hold");

  // A replay hits in its MSHR's way, and a re-armed MSHR refills its own empty way
  assert property (@(posedge clk) disable iff (!rst_n) replay_served_s2 |->
      (hit_way_s2 == slot_s2.way))
  else $error("lnd_tag_pipe: replay hit outside its MSHR's way");
  assert property (@(posedge clk) disable iff (!rst_n) (op_valid_s2 && (op_s2.op == MshrOpRearm)) |->
      (state_s2.reserved[slot_s2.way] && !state_s2.valid[slot_s2.way]))
  else $error("lnd_tag_pipe: re-armed MSHR whose way is in use");

  // The S3 access and the S6 write never share a bank
  assert property (@(posedge clk) disable iff (!rst_n) (da_req_valid_s3 && da_wr_valid_s6) |->
      (bank_of(
      da_req_s3.set
  ) != bank_of(
      da_wr_s6.set
  )))
  else $error("lnd_tag_pipe: S3 access and S6 write in one bank");

  // No access to the set of a partial write before its S6 write
  for (genvar stage = 1; stage < 3; stage++) begin : g_rmw
    assert property (@(posedge clk) disable iff (!rst_n) (da_req_valid_s3 && rmw_late_valid[stage])
        |-> (da_req_s3.set != rmw_late_set[stage]))
    else $error("lnd_tag_pipe: access to a set with a partial write pending");
  end

  // One response beat per port and cycle
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_first_valid_s6 && rsp_second_valid) |->
      (rsp_first_port_s6 != rsp_second_port))
  else $error("lnd_tag_pipe: two response beats for one port in a cycle");

  // A walk slot is offered, never rejected, and returns one result three cycles after its take
  assert property (@(posedge clk) disable iff (!rst_n) walk_take |-> walk_valid)
  else $error("lnd_tag_pipe: walk slot taken while none is offered");
  assert property (@(posedge clk) disable iff (!rst_n) walk_s2 |-> accept_s2)
  else $error("lnd_tag_pipe: walk slot rejected");
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid == $past(walk_take, 3))
  else $error("lnd_tag_pipe: walk result out of step with the taken slots");

  // Sets with ways still to read out, as handed over at S2 and taken by each read-out
  logic [SetsPerSlice-1:0][NumWays-1:0] out_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending_q <= '0;
    end else begin
      if (out_launch) begin
        out_pending_q[out_set][out_way] <= 1'b0;
      end
      if (out_push_s2) begin
        out_pending_q[set_s2] <= out_ways_s2;
      end
    end
  end

  // A walk slot hands over only lines it took with their reserved entries, and the slot
  // clears dirty exactly on the line it reads at S3 and those it hands over
  assert property (@(posedge clk) disable iff (!rst_n) out_push_s2 |->
      (walk_s2 && tag_evict_alloc_ok(
      evict_alloc_valid_s2, data_op_s2
  ) && ((out_ways_s2 & walk_pick_s2) == '0) && (out_pending_q[set_s2] == '0)))
  else $error("lnd_tag_pipe: read-out handed over without the slot's own write-back");
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserve_s2) == (out_push_s2 ? $countones(
      out_ways_s2
  ) : 0))
  else $error("lnd_tag_pipe: reserved entries differ from the ways handed over");
  assert property (@(posedge clk) disable iff (!rst_n) (walk_s2 && (dirty_cleared_s2 != '0)) |->
      (tag_evict_alloc_ok(
      evict_alloc_valid_s2, data_op_s2
  ) && (dirty_cleared_s2 == (way_mask_t'(1 << data_op_s2.way) | (out_push_s2 ? out_ways_s2 : '0)))))
  else $error("lnd_tag_pipe: walk cleared a dirty way without a write-back");

  // A read-out reads a handed-over way in a bank that no other access uses, and its line
  // meets no other line at the eviction buffer
  assert property (@(posedge clk) disable iff (!rst_n) out_launch |-> out_pending_q[out_set][out_way])
  else $error("lnd_tag_pipe: read-out of a way not handed over");
  assert property (@(posedge clk) disable iff (!rst_n) out_launch |->
      (!(da_req_valid_s3 && (bank_of(
      da_req_s3.set
  ) == bank_of(
      out_set
  ))) && !(da_wr_valid_s6 && (bank_of(
      da_wr_s6.set
  ) == bank_of(
      out_set
  ))) && !evict_s3))
  else $error("lnd_tag_pipe: read-out while its bank or the eviction buffer port is in use");
  assert property (@(posedge clk) disable iff (!rst_n) !(evict_data_valid_s6 && out_data_valid))
  else $error("lnd_tag_pipe: read-out line and pipeline line into the eviction buffer at once");

  // Lines handed over and not yet live in the eviction buffer, with their set and tags
  typedef logic [TagWidth-1:0] tag_t;

  way_mask_t               hand_ways_q;
  set_idx_t                hand_set_q;
  tag_t      [NumWays-1:0] hand_tags_q;
  logic                    hand_launch_q;
  way_idx_t                hand_launch_way_q;
  way_mask_t               hand_clear;
  way_mask_t               hand_skip_s1;
  logic                    hand_hit_s1;
  way_mask_t               hand_skip_s2_q;
  logic                    hand_hit_s2_q;
  tag_t                    tag_s1;

  // Take a way off in the cycle after its allocation, when its entry is live
  assign hand_clear = hand_launch_q ? way_mask_t'(1 << hand_launch_way_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_ways_q   <= '0;
      hand_launch_q <= 1'b0;
    end else begin
      hand_launch_q <= out_launch;
      if (out_push_s2) begin
        hand_ways_q <= out_ways_s2;
      end else begin
        hand_ways_q <= hand_ways_q & ~hand_clear;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_launch) begin
      hand_launch_way_q <= out_way;
    end
    if (out_push_s2) begin
      hand_set_q  <= set_s2;
      hand_tags_q <= tags_s2;
    end
  end

  // Find the handed-over ways of the S1 slot's set, and whether its line is one of them
  assign tag_s1 = tag_t'(slot_s1.hdr.line_addr >> (LineAddrWidth - TagWidth));
  assign hand_skip_s1 = (set_s1 == hand_set_q) ? hand_ways_q : '0;

  always_comb begin
    hand_hit_s1 = 1'b0;
    for (int way = 0; way < NumWays; way++) begin
      if (hand_skip_s1[way] && (hand_tags_q[way] == tag_s1)) begin
        hand_hit_s1 = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_skip_s2_q <= '0;
      hand_hit_s2_q  <= 1'b0;
    end else begin
      hand_skip_s2_q <= valid_s1 ? hand_skip_s1 : '0;
      hand_hit_s2_q  <= valid_s1 && hand_hit_s1;
    end
  end

  // The lane takes a set only once the lines of the last one are live
  assert property (@(posedge clk) disable iff (!rst_n) out_push_s2 |-> ((hand_ways_q & ~hand_clear) == '0))
  else $error("lnd_tag_pipe: read-out lane took a set while lines of the last one were pending");

  // Every handed-over line is pending in what S1 sees until its entry is live, and a slot
  // of its line is marked
  assert property (@(posedge clk) disable iff (!rst_n) (hand_ways_q & ~out_pend_ways) == '0)
  else
    $error(
        "lnd_tag_pipe: handed-over way %0h left the pending mask early",
        hand_ways_q & ~out_pend_ways
    );
  assert property (@(posedge clk) disable iff (!rst_n) (hand_ways_q != '0) |-> (out_lane_set == hand_set_q))
  else $error("lnd_tag_pipe: read-out lane set differs from the handed-over set");
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> ((hand_skip_s1 & ~out_skip_s1) == '0))
  else $error("lnd_tag_pipe: S1 slot sees a handed-over way as not pending");
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s1 && hand_hit_s1) |-> out_match_s1)
  else $error("lnd_tag_pipe: S1 slot of a pending line not marked");

  // The read-out allocates the line of the way it read, and the lookup finds the entry from
  // the next cycle on
  assert property (@(posedge clk) disable iff (!rst_n) out_alloc_valid |-> ($past(
      out_launch
  ) && hand_ways_q[hand_launch_way_q] &&
      (out_alloc_line[LineAddrWidth-1-:TagWidth] == hand_tags_q[hand_launch_way_q]) && (set_of(
      out_alloc_line, SetBits
  ) == hand_set_q)))
  else $error("lnd_tag_pipe: read-out allocated another line than the way it read");

  logic       [OutStages-2:0] live_valid_q;
  line_addr_t [OutStages-2:0] live_line_q;
  evict_idx_t [OutStages-2:0] live_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_valid_q <= '0;
    end else begin
      live_valid_q <= {live_valid_q[OutStages-3:0], out_alloc_valid};
    end
  end

  always_ff @(posedge clk) begin
    live_line_q <= {live_line_q[OutStages-3:0], out_alloc_line};
    live_idx_q  <= {live_idx_q[OutStages-3:0], out_alloc_idx};
  end

  for (genvar age = 0; age < OutStages - 1; age++) begin : g_out_live
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_s1 && live_valid_q[age] && (slot_s1.hdr.line_addr == live_line_q[age])) |->
        ((evict_match_s1.hit_full || evict_match_s1.hit_partial) &&
         (evict_match_s1.idx == live_idx_q[age])))
    else
      $error(
          "lnd_tag_pipe: eviction lookup missed a read-out line allocated %0d cycles ago", age + 1
      );
  end

  // No victim, install or walk write-back in a pending way, and no allocation, write around,
  // re-arm or DRAM read for a slot of a pending line that does not hit
  assert property (@(posedge clk) disable iff (!rst_n) alloc_s2 |-> !hand_skip_s2_q[victim_way_s2])
  else $error("lnd_tag_pipe: victim in pending way %0d", victim_way_s2);
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s2 && (slot_s2.kind == SlotInstall)) |->
      !hand_skip_s2_q[slot_s2.way])
  else $error("lnd_tag_pipe: install into pending way %0d", slot_s2.way);
  assert property (@(posedge clk) disable iff (!rst_n) (walk_s2 && (dirty_cleared_s2 != '0)) |->
      ((dirty_cleared_s2 & hand_skip_s2_q) == '0))
  else $error("lnd_tag_pipe: walk slot wrote back a pending way");
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_s2 && hand_hit_s2_q && !hit_s2 && (slot_s2.kind != SlotWalk)) |->
      (!evict_alloc_valid_s2 && !(op_valid_s2 &&
      ((op_s2.op == MshrOpAlloc) || (op_s2.op == MshrOpRearm)))))
  else $error("lnd_tag_pipe: slot of a pending line allocated, wrote around or re-armed");
  assert property (@(posedge clk) disable iff (!rst_n)
      (valid_s2 && hand_hit_s2_q && ((slot_s2.kind == SlotPrefill) ||
      ((slot_s2.kind == SlotPort) && (slot_s2.hdr.write || !hit_s2)))) |-> !accept_s2)
  else $error("lnd_tag_pipe: write, miss or prefill of a pending line accepted");

  // A granted lane slot enters no stage, and in its S3 cycle the lane reads its chosen way
  // unless it read one out since the grant
  logic [OutStages-1:0] out_gnt_q;
  logic [OutStages-1:0] out_launch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_gnt_q    <= '0;
      out_launch_q <= '0;
    end else begin
      out_gnt_q    <= {out_gnt_q[OutStages-2:0], out_gnt};
      out_launch_q <= {out_launch_q[OutStages-2:0], out_launch};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_gnt |-> (src_gnt[SrcWalk] && out_offer && !walk_take))
  else $error("lnd_tag_pipe: lane slot granted without its offer, or told to the walker");

  // The maintenance source keeps every offer and its set until the grant, the lane raises its
  // offer only when the source has none waiting, and no set is handed over while it offers
  assert property (@(posedge clk) disable iff (!rst_n) (src_valid[SrcWalk] && !src_gnt[SrcWalk]) |=>
      (src_valid[SrcWalk] && (src_set[SrcWalk] == $past(
      src_set[SrcWalk]
  ))))
  else $error("lnd_tag_pipe: maintenance offer withdrawn or changed before its grant");
  assert property (@(posedge clk) disable iff (!rst_n) (out_offer && !$past(
      out_offer
  )) |-> !$past(
      src_valid[SrcWalk] && !src_gnt[SrcWalk]
  ))
  else $error("lnd_tag_pipe: lane offer raised over a waiting maintenance offer");
  assert property (@(posedge clk) disable iff (!rst_n) out_push_s2 |-> !out_offer)
  else $error("lnd_tag_pipe: set handed to the read-out lane while it offers a slot");
  assert property (@(posedge clk) disable iff (!rst_n) out_gnt_q[0] |-> !valid_s1)
  else $error("lnd_tag_pipe: lane slot entered S1");
  assert property (@(posedge clk) disable iff (!rst_n) out_gnt_q[OutStages-1] |->
      (!da_req_valid_s3 && !evict_s3 && !(da_wr_valid_s6 && (bank_of(
      da_wr_s6.set
  ) == bank_of(
      out_lane_set
  )))))
  else $error("lnd_tag_pipe: lane slot's S3 cycle leaves the bank or the line port in use");
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_gnt_q[OutStages-1] && (out_launch_q == '0) && out_head_valid) |-> out_launch)
  else $error("lnd_tag_pipe: lane slot reached S3 and the chosen way was not read");

  // Each chosen way is read out within OutWayBound cycles
  logic [WaitWidth-1:0] out_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wait_q <= '0;
    end else if (!out_head_valid || out_launch) begin
      out_wait_q <= '0;
    end else if (out_wait_q != '1) begin
      out_wait_q <= out_wait_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_wait_q < WaitWidth'(OutWayBound))
  else $error("lnd_tag_pipe: chosen way waited %0d cycles for its read-out", out_wait_q);

  // One prefill slot in flight, popped only by an accepted prefill slot
  assert property (@(posedge clk) disable iff (!rst_n) pf_take |-> (!prefill_s1 && !prefill_s2))
  else $error("lnd_tag_pipe: second prefill slot in flight");
  assert property (@(posedge clk) disable iff (!rst_n) pf_pop |-> (prefill_s2 && accept_s2))
  else $error("lnd_tag_pipe: prefill queue popped without an accepted prefill slot");
  assert property (@(posedge clk) disable iff (!rst_n) (prefill_s2 && op_valid_s2) |->
      ((op_s2.op == MshrOpAlloc) && op_s2.target.prefill && op_s2.allocating))
  else $error("lnd_tag_pipe: prefill slot made another MSHR update than an allocation");

  // Occupancy events are exactly the valid bits the state write clears and sets
  assert property (@(posedge clk) disable iff (!rst_n) count_dec_s2 == (valid_s2 ? valid_cleared_s2 : '0))
  else $error("lnd_tag_pipe: occupancy decrements differ from the lines that left");
  assert property (@(posedge clk) disable iff (!rst_n)
      count_inc_s2 == (valid_s2 && (valid_set_s2 != '0)))
  else $error("lnd_tag_pipe: occupancy increment differs from the lines installed");
  assert property (@(posedge clk) disable iff (!rst_n) count_inc_s2 |->
      ((slot_s2.kind == SlotInstall) && (valid_set_s2 == way_mask_t'(1 << slot_s2.way))))
  else $error("lnd_tag_pipe: a line became valid outside its install");

  // The MSHRs see credit for a two-beat read exactly when the counter holds it
  for (genvar port = 0; port < NumPorts; port++) begin : g_credit_ok
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_ok[port] == (credit[port] >= CreditWidth'(BeatsPerLine)))
    else $error("lnd_tag_pipe: credit flag of port %0d out of step", port);
  end

  // The walker waits fewer than WalkBound cycles for a slot, whatever else is offered
  logic [WaitWidth-1:0] walk_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_wait_q <= '0;
    end else if (!clear_done || !src_valid[SrcWalk] || src_gnt[SrcWalk]) begin
      walk_wait_q <= '0;
    end else if (walk_wait_q != '1) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) walk_wait_q < WaitWidth'(WalkBound))
  else $error("lnd_tag_pipe: walk slot waited %0d cycles", walk_wait_q);

  // A port request with credit, with no install, replay or prefill offered and no other
  // candidate in its bank, waits fewer than PortBound cycles
  for (genvar port = 0; port < NumPorts; port++) begin : g_port_wait
    logic free;
    logic [WaitWidth-1:0] wait_q;

    always_comb begin
      free = !src_valid[SrcInstall] && !src_valid[SrcReplay] && !src_valid[SrcPrefill] &&
          !(src_rsp[SrcPort+port] &&
            credit[port] < CreditWidth'(beats_of(src_halves[SrcPort+port])));
      for (int src = 0; src < NumSources; src++) begin
        if (src != SrcPort + port && src_valid[src] && bank_of(
                src_set[src]
            ) == bank_of(
                src_set[SrcPort+port]
            )) begin
          free = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!clear_done || !src_valid[SrcPort+port] || src_gnt[SrcPort+port] || !free) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) wait_q < WaitWidth'(PortBound))
    else $error("lnd_tag_pipe: request of port %0d waited %0d cycles for a slot", port, wait_q);

    // Other ports may use its bank and set; the request then waits fewer than ContendedBound
    // cycles
    logic credit_short;
    logic contended_free;
    logic [WaitWidth-1:0] contended_wait_q;

    assign credit_short = src_rsp[SrcPort+port] && (credit[port] < CreditWidth'(beats_of(
        src_halves[SrcPort+port]
    )));
    assign contended_free = !src_valid[SrcInstall] && !src_valid[SrcReplay] &&
        !src_valid[SrcPrefill] && !credit_short;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        contended_wait_q <= '0;
      end else if (!clear_done || !src_valid[SrcPort+port] || src_gnt[SrcPort+port] ||
          !contended_free) begin
        contended_wait_q <= '0;
      end else if (contended_wait_q != '1) begin
        contended_wait_q <= contended_wait_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        contended_wait_q < WaitWidth'(ContendedBound))
    else
      $error(
          "lnd_tag_pipe: request of port %0d waited %0d cycles for a slot under contention",
          port,
          contended_wait_q
      );
  end

  // While a port is urgent, no other port is granted its set, nor a partial write in its bank
  for (genvar port = 0; port < NumPorts; port++) begin : g_urgent
    logic other_turn;
    logic same_set;
    logic same_bank;

    assign other_turn = (urgent != '0) && !urgent[port];
    assign same_set   = src_set[SrcPort+port] == urgent_set;
    assign same_bank  = bank_of(src_set[SrcPort+port]) == bank_of(urgent_set);

    assert property (@(posedge clk) disable iff (!rst_n)
        (src_gnt[SrcPort+port] && other_turn) |->
        !(same_set || (src_partial[SrcPort+port] && same_bank)))
    else $error("lnd_tag_pipe: port %0d granted against the urgent turn", port);
  end

  function automatic bit tag_evict_alloc_ok(logic alloc_valid, data_op_t op);
    return alloc_valid && op.evict && op.evict_victim && op.da_valid && !op.da_write;
  endfunction

endmodule
