// Tag pipeline S1 lookup

module lnd_tag_pipe_lookup
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024,
    localparam int SetBits = $clog2(SetsPerSlice),
    localparam int TagWidth = LineAddrWidth - 2 - SetBits
) (
    // slot in S1
    input  line_addr_t                             pipe_lookup_line_s1,
    input  way_mask_t                              pipe_lookup_mask_s1,
    input  logic                                   pipe_lookup_walk_s1,
    input  way_mask_t                              pipe_lookup_skip_s1,
    input  logic                                   pipe_lookup_low_ge_s1,
    input  logic                                   pipe_lookup_low_le_s1,
    // The clean and invalidate bits act at S2, and the set part of the range at S0
    /* verilator lint_off UNUSEDSIGNAL */
    input  maint_cmd_t                             walk_lookup_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    // state RAM, forward register and tag RAMs
    input  set_state_t                             ram_lookup_state_s1,
    input  set_state_t                             fwd_lookup_state,
    input  logic                                   fwd_lookup_use_s1,
    input  logic       [NumWays-1:0][TagWidth-1:0] ram_lookup_tag_s1,
    input  part_id_t   [NumWays-1:0]               ram_lookup_owner_s1,
    // results
    output set_state_t                             lookup_pipe_state_s1,
    output way_mask_t                              lookup_pipe_hit_s1,
    output way_idx_t                               lookup_pipe_hit_way_s1,
    output way_mask_t                              lookup_pipe_walk_match_s1,
    output way_mask_t                              lookup_pipe_walk_dirty_s1,
    output way_mask_t                              lookup_pipe_walk_pick_s1,
    output way_idx_t                               lookup_pipe_walk_way_s1,
    output logic                                   lookup_pipe_victim_found_s1,
    output way_idx_t                               lookup_pipe_victim_way_s1,
    output logic                                   lookup_pipe_victim_dirty_s1,
    output rrpv_vec_t                              lookup_pipe_victim_rrpv_s1,
    output way_mask_t                              lookup_pipe_evict_sel_s1
);

  typedef logic [TagWidth-1:0] tag_t;

  set_state_t state_s1;
  tag_t       tag_s1;
  tag_t       lo_tag;
  tag_t       hi_tag;
  way_mask_t  walk_dirty_s1;
  way_mask_t  walk_pick_s1;
  logic       victim_ram_found_s1;
  way_mask_t  victim_ram_pick_s1;
  way_idx_t   victim_ram_way_s1;
  logic       victim_ram_dirty_s1;
  rrpv_vec_t  victim_ram_rrpv_s1;
  logic       victim_fwd_found_s1;
  way_mask_t  victim_fwd_pick_s1;
  way_idx_t   victim_fwd_way_s1;
  logic       victim_fwd_dirty_s1;
  rrpv_vec_t  victim_fwd_rrpv_s1;
  way_mask_t  victim_pick_s1;
  way_mask_t  victim_mask_s1;

  assign tag_s1 = tag_t'(pipe_lookup_line_s1 >> (LineAddrWidth - TagWidth));
  assign lo_tag = tag_t'(walk_lookup_cmd.lo >> (LineAddrWidth - TagWidth));
  assign hi_tag = tag_t'(walk_lookup_cmd.hi >> (LineAddrWidth - TagWidth));

  // Take the state written at S2 one cycle ago
  assign state_s1 = fwd_lookup_use_s1 ? fwd_lookup_state : ram_lookup_state_s1;
  assign lookup_pipe_state_s1 = state_s1;

  // Compare tags
  always_comb begin
    lookup_pipe_hit_way_s1 = '0;
    for (int way = 0; way < NumWays; way++) begin
      lookup_pipe_hit_s1[way] = state_s1.valid[way] && (ram_lookup_tag_s1[way] == tag_s1);
      if (lookup_pipe_hit_s1[way]) begin
        lookup_pipe_hit_way_s1 = way_idx_t'(way);
      end
    end
  end

  // Find the lines a walk slot covers, and the lowest dirty one among them. A
  // line address is its tag above its set, and the set part was compared with
  // the range at S0.
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      logic in_scope;
      logic above_lo;
      logic below_hi;
      tag_t tag;
      part_id_t owner;
      owner = ram_lookup_owner_s1[way];
      tag = ram_lookup_tag_s1[way];
      above_lo = (tag > lo_tag) || ((tag == lo_tag) && pipe_lookup_low_ge_s1);
      below_hi = (tag < hi_tag) || ((tag == hi_tag) && pipe_lookup_low_le_s1);
      case (walk_lookup_cmd.match)
        MatchPart: in_scope = owner == walk_lookup_cmd.part;
        MatchRange: in_scope = above_lo && below_hi;
        MatchReclaim: in_scope = walk_lookup_cmd.reclaim_ways[owner][way];
        default: in_scope = 1'b0;
      endcase
      lookup_pipe_walk_match_s1[way] = state_s1.valid[way] && pipe_lookup_mask_s1[way] && in_scope;
    end
    walk_dirty_s1 = lookup_pipe_walk_match_s1 & state_s1.dirty;
    walk_pick_s1 = walk_dirty_s1 & ~(walk_dirty_s1 - 1'b1);
    lookup_pipe_walk_way_s1 = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (walk_pick_s1[way]) begin
        lookup_pipe_walk_way_s1 = way_idx_t'(way);
      end
    end
  end

  assign lookup_pipe_walk_dirty_s1 = walk_dirty_s1;
  assign lookup_pipe_walk_pick_s1 = walk_pick_s1;

  // Leave out the ways whose lines wait in the read-out lane
  assign victim_mask_s1 = pipe_lookup_mask_s1 & ~pipe_lookup_skip_s1;

  // Choose the victim from both the RAM state and the forwarded state, so that
  // the forward select comes last
  lnd_tag_pipe_victim u_victim_ram (
      .state_victim_state_s1(ram_lookup_state_s1),
      .req_victim_mask_s1   (victim_mask_s1),
      .victim_tag_found_s1  (victim_ram_found_s1),
      .victim_tag_pick_s1   (victim_ram_pick_s1),
      .victim_tag_way_s1    (victim_ram_way_s1),
      .victim_tag_dirty_s1  (victim_ram_dirty_s1),
      .victim_tag_rrpv_s1   (victim_ram_rrpv_s1)
  );

  lnd_tag_pipe_victim u_victim_fwd (
      .state_victim_state_s1(fwd_lookup_state),
      .req_victim_mask_s1   (victim_mask_s1),
      .victim_tag_found_s1  (victim_fwd_found_s1),
      .victim_tag_pick_s1   (victim_fwd_pick_s1),
      .victim_tag_way_s1    (victim_fwd_way_s1),
      .victim_tag_dirty_s1  (victim_fwd_dirty_s1),
      .victim_tag_rrpv_s1   (victim_fwd_rrpv_s1)
  );

  assign lookup_pipe_victim_found_s1 = fwd_lookup_use_s1 ? victim_fwd_found_s1 :
      victim_ram_found_s1;
  assign victim_pick_s1 = fwd_lookup_use_s1 ? victim_fwd_pick_s1 : victim_ram_pick_s1;
  assign lookup_pipe_victim_way_s1 = fwd_lookup_use_s1 ? victim_fwd_way_s1 : victim_ram_way_s1;
  assign lookup_pipe_victim_dirty_s1 = fwd_lookup_use_s1 ? victim_fwd_dirty_s1 :
      victim_ram_dirty_s1;
  assign lookup_pipe_victim_rrpv_s1 = fwd_lookup_use_s1 ? victim_fwd_rrpv_s1 : victim_ram_rrpv_s1;

  // Pick the way whose line may go to the eviction buffer
  assign lookup_pipe_evict_sel_s1 = pipe_lookup_walk_s1 ? walk_pick_s1 : victim_pick_s1;

endmodule
