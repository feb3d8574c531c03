// Per-ID order lists

module lnd_port_order #(
    parameter  int Entries  = 64,
    localparam int IdxWidth = $clog2(Entries)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              alloc_valid,
    input  logic [lnd_pkg::IdWidth-1:0]                       alloc_id,
    output logic                                              alloc_ready,
    output logic [        IdxWidth-1:0]                       alloc_idx,
    input  logic                                              release_valid,
    input  logic [        IdxWidth-1:0]                       release_idx,
    output logic [         Entries-1:0]                       entry_valid,
    output logic [         Entries-1:0]                       entry_head,
    output logic [         Entries-1:0][lnd_pkg::IdWidth-1:0] entry_id
);

  import lnd_pkg::*;

  localparam logic [Entries-1:0] FirstEntryHot = 1;
  localparam int GroupSize = (Entries >= 16) ? 8 : Entries / 2;
  localparam int Groups = Entries / GroupSize;
  localparam int MemberIdxWidth = $clog2(GroupSize);
  localparam int GroupIdxWidth = $clog2(Groups);

  // Free entry found by a search
  typedef struct packed {
    logic found;
    logic [IdxWidth-1:0] idx;
    logic [Entries-1:0] hot;
  } free_pick_t;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] head_q;
  logic [Entries-1:0] tail_q;
  logic [Entries-1:0][IdxWidth-1:0] prev_q;
  logic [Entries-1:0][IdWidth-1:0] id_q;
  logic [Entries-1:0] id_tail;
  logic [Entries-1:0] tail_match;
  logic [IdxWidth-1:0] tail_idx;
  logic pred_exists;
  logic [Entries-1:0] promote_hot;
  logic free_valid_q;
  logic [IdxWidth-1:0] free_idx_q;
  logic [Entries-1:0] free_hot_q;
  logic [Entries-1:0] free_other;
  free_pick_t lowest_free;
  free_pick_t lowest_other;
  logic [Entries-1:0] alloc_hot;

  // Find the lowest set bit in two levels, inside each group of entries and over the groups,
  // so neither level is a long chain
  function automatic free_pick_t lowest_set(logic [Entries-1:0] free);
    logic [Groups-1:0] group_any;
    logic [Groups-1:0] group_hot;
    logic [Groups-1:0][GroupSize-1:0] member_hot;
    logic [Groups-1:0][MemberIdxWidth-1:0] member_idx;
    logic [GroupIdxWidth-1:0] group_idx;
    logic [MemberIdxWidth-1:0] pick_member;
    logic below;
    free_pick_t pick;

    for (int g = 0; g < Groups; g++) begin
      group_any[g] = |free[g*GroupSize+:GroupSize];
      below = 1'b0;
      member_idx[g] = '0;
      for (int m = 0; m < GroupSize; m++) begin
        member_hot[g][m] = free[g*GroupSize+m] && !below;
        below = below || free[g*GroupSize+m];
        if (member_hot[g][m]) begin
          member_idx[g] = member_idx[g] | MemberIdxWidth'(unsigned'(m));
        end
      end
    end

    below = 1'b0;
    group_idx = '0;
    pick_member = '0;
    for (int g = 0; g < Groups; g++) begin
      group_hot[g] = group_any[g] && !below;
      below = below || group_any[g];
      if (group_hot[g]) begin
        group_idx   = group_idx | GroupIdxWidth'(unsigned'(g));
        pick_member = pick_member | member_idx[g];
      end
    end

    pick.found = |group_any;
    pick.idx   = {group_idx, pick_member};
    for (int g = 0; g < Groups; g++) begin
      pick.hot[g*GroupSize+:GroupSize] = group_hot[g] ? member_hot[g] : '0;
    end
    return pick;
  endfunction

  // Find the lowest free entry, and the lowest but for the one offered now
  assign free_other   = ~valid_q & ~free_hot_q;
  assign lowest_free  = lowest_set(~valid_q);
  assign lowest_other = lowest_set(free_other);

  // Offer a free entry from registers, so the allocation only selects a search result and its
  // decode starts from flops. A released entry can be taken two cycles after its release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b1;
      free_idx_q   <= '0;
      free_hot_q   <= FirstEntryHot;
    end else if (alloc_valid) begin
      free_valid_q <= lowest_other.found;
      free_idx_q   <= lowest_other.idx;
      free_hot_q   <= lowest_other.hot;
    end else begin
      free_valid_q <= lowest_free.found;
      free_idx_q   <= lowest_free.idx;
      free_hot_q   <= lowest_free.hot;
    end
  end

  assign alloc_ready = free_valid_q;
  assign alloc_idx   = free_idx_q;
  assign alloc_hot   = alloc_valid ? free_hot_q : '0;

  // Find the youngest entry of the same ID; one leaving this cycle does not count
  always_comb begin
    tail_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      id_tail[i] = valid_q[i] && tail_q[i] && (id_q[i] == alloc_id);
      tail_match[i] = id_tail[i] && !(release_valid && (release_idx == IdxWidth'(unsigned'(i))));
      if (id_tail[i]) begin
        tail_idx = tail_idx | IdxWidth'(unsigned'(i));
      end
    end
  end
  assign pred_exists = |tail_match;

  // Promote the entry behind a leaving one. Each entry keeps the index of the entry ahead of it
  // and compares it with the leaving index, so the late index meets one compare per entry
  // instead of a select by that index. The kept index holds only while the entry is valid and
  // not yet a head.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      promote_hot[i] = valid_q[i] && !head_q[i] && (prev_q[i] == release_idx);
    end
  end

  // Update the lists. A leaving entry only drops its valid bit; its other flags are read
  // together with the valid bit and are set again when it is allocated, which keeps the late
  // release off most of the flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      prev_q <= '0;
      id_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (alloc_hot[i]) begin
          valid_q[i] <= 1'b1;
          head_q[i] <= !pred_exists;
          tail_q[i] <= 1'b1;
          prev_q[i] <= tail_idx;
          id_q[i] <= alloc_id;
        end else begin
          if (release_valid && (release_idx == IdxWidth'(unsigned'(i)))) begin
            valid_q[i] <= 1'b0;
          end
          if (alloc_valid && tail_match[i]) begin
            tail_q[i] <= 1'b0;
          end
          if (release_valid && promote_hot[i]) begin
            head_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  assign entry_valid = valid_q;
  assign entry_head = head_q;
  assign entry_id = id_q;

endmodule
