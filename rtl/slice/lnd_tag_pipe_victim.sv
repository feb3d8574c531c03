// RRIP victim choice

module lnd_tag_pipe_victim
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input  set_state_t state_victim_state_s1,
    input  way_mask_t  req_victim_mask_s1,
    output logic       victim_tag_found_s1,
    output way_mask_t  victim_tag_pick_s1,
    output way_idx_t   victim_tag_way_s1,
    output logic       victim_tag_dirty_s1,
    output rrpv_vec_t  victim_tag_rrpv_s1
);

  localparam int NumLevels = 1 << RrpvWidth;
  localparam logic [RrpvWidth-1:0] RrpvMax = '1;

  way_mask_t                 candidates;
  way_mask_t                 invalid_candidates;
  way_mask_t [NumLevels-1:0] level_candidates;
  way_mask_t                 invalid_first;
  way_mask_t [NumLevels-1:0] level_first;
  logic      [NumLevels-1:0] level_any;
  logic      [RrpvWidth-1:0] max_rrpv;
  logic      [RrpvWidth-1:0] age_step;

  // Lowest set bit, by a prefix OR of log depth
  function automatic way_mask_t lowest(way_mask_t ways);
    way_mask_t below;
    below = ways << 1;
    for (int shift = 1; shift < NumWays; shift *= 2) begin
      below = below | (below << shift);
    end
    return ways & ~below;
  endfunction

  // Keep the ways of the mask that are not waiting for a fill
  assign candidates = req_victim_mask_s1 & ~state_victim_state_s1.reserved;
  assign invalid_candidates = candidates & ~state_victim_state_s1.valid;

  // Sort the candidates by RRPV and find the lowest way of each group at once
  always_comb begin
    for (int level = 0; level < NumLevels; level++) begin
      for (int way = 0; way < NumWays; way++) begin
        level_candidates[level][way] = candidates[way] &&
            (state_victim_state_s1.rrpv[way] == RrpvWidth'(unsigned'(level)));
      end
      level_first[level] = lowest(level_candidates[level]);
      level_any[level]   = |level_candidates[level];
    end
  end

  assign invalid_first = lowest(invalid_candidates);

  // Find the highest RRPV among them
  always_comb begin
    max_rrpv = '0;
    for (int level = 1; level < NumLevels; level++) begin
      if (level_any[level]) begin
        max_rrpv = RrpvWidth'(unsigned'(level));
      end
    end
  end

  // Pick an invalid way first, then the lowest way at the highest RRPV
  assign victim_tag_pick_s1 = (|invalid_candidates) ? invalid_first : level_first[max_rrpv];
  assign age_step = (|invalid_candidates) ? '0 : RrpvMax - max_rrpv;

  // Age only the candidates, so other partitions' lines keep their RRPV
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      victim_tag_rrpv_s1[way] = state_victim_state_s1.rrpv[way] + (candidates[way] ? age_step : '0);
    end
  end

  always_comb begin
    victim_tag_way_s1 = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (victim_tag_pick_s1[way]) begin
        victim_tag_way_s1 = victim_tag_way_s1 | way_idx_t'(way);
      end
    end
  end

  assign victim_tag_found_s1 = |candidates;
  assign victim_tag_dirty_s1 = |(victim_tag_pick_s1 & state_victim_state_s1.valid &
                                 state_victim_state_s1.dirty);

endmodule
