// Maintenance walker checker

module lnd_maint_walk_chk
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             maint_walk_start,
    input maint_cmd_t                       maint_walk_cmd,
    input logic                             walk_maint_done,
    input logic                             walk_tag_valid,
    input walk_slot_t                       walk_tag_slot,
    input maint_cmd_t                       walk_tag_cmd,
    input logic                             tag_walk_take_s0,
    input logic                             tag_walk_rsp_valid,
    input walk_rsp_t                        tag_walk_rsp,
    input logic                             tag_walk_busy,
    input logic       [EvictCountWidth-1:0] evict_walk_free_count,
    input logic       [       NumEvict-1:0] evict_walk_live,
    input logic                             evict_walk_retire_valid,
    input evict_idx_t                       evict_walk_retire_idx,
    input logic                             walk_idle,
    input logic                             queue_push,
    input logic                             queue_full
);

  localparam int RspDelay = 3;
  localparam int MaxLater = 3;
  localparam int SetCountWidth = $clog2(SetsPerSlice + 1);
  localparam logic [SetCountWidth-1:0] AllSets = SetCountWidth'(SetsPerSlice);

  typedef logic [NumEvict-1:0] evict_vec_t;

  // Slot taken, as remembered until its result
  typedef struct packed {
    logic       valid;
    walk_slot_t slot;
  } taken_t;

  taken_t     [     RspDelay-1:0] taken_q;
  logic       [SetCountWidth-1:0] first_count_q;
  logic       [ SetsPerSlice-1:0] left_valid_q;
  way_mask_t                      left_q          [SetsPerSlice];
  logic       [SetCountWidth-1:0] dirty_sets_q;
  logic       [ SetsPerSlice-1:0] visit_out_q;
  int                             later_out;
  int                             later_before;
  logic                           walking_q;
  logic                           complete_q;
  logic       [SetCountWidth-1:0] dirty_sets_next;
  logic                           last_rsp;
  logic                           results_in_q;
  logic                           all_in;
  evict_vec_t                     snapshot_q;
  maint_cmd_t                     cmd_q;
  evict_vec_t                     retire_vec;
  logic                           rsp_left;
  logic                           set_was_left;
  set_idx_t                       rsp_set;

  assign retire_vec = evict_walk_retire_valid ? (evict_vec_t'(1) << evict_walk_retire_idx) : '0;
  assign rsp_set = tag_walk_rsp.set;
  assign rsp_left = tag_walk_rsp.dirty_left != '0;
  assign set_was_left = left_valid_q[rsp_set];

  // Slots in flight, oldest in the last stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= {taken_q[RspDelay-2:0], taken_t'{valid: tag_walk_take_s0, slot: walk_tag_slot}};
    end
  end

  // Walk progress as seen at the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q     <= 1'b0;
      first_count_q <= '0;
      dirty_sets_q  <= '0;
      cmd_q         <= '0;
    end else begin
      if (maint_walk_start) begin
        walking_q     <= 1'b1;
        first_count_q <= '0;
        cmd_q         <= maint_walk_cmd;
      end else if (walk_maint_done) begin
        walking_q <= 1'b0;
      end
      if (tag_walk_take_s0 && !walk_tag_slot.again) begin
        first_count_q <= first_count_q + 1'b1;
      end
      dirty_sets_q <= dirty_sets_next;
    end
  end

  // Sets with a visit between its take and its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_out_q <= '0;
    end else begin
      if (tag_walk_rsp_valid) begin
        visit_out_q[rsp_set] <= 1'b0;
      end
      if (tag_walk_take_s0) begin
        visit_out_q[walk_tag_slot.set] <= 1'b1;
      end
    end
  end

  // Later visits offered or in the pipeline, with the one whose result
  // arrives now, and those a load in this cycle must count
  always_comb begin
    later_out = (walk_tag_valid && walk_tag_slot.again) ? 1 : 0;
    later_before = (walk_tag_valid && walk_tag_slot.again && tag_walk_take_s0) ? 1 : 0;
    for (int stage = 0; stage < RspDelay; stage++) begin
      if (taken_q[stage].valid && taken_q[stage].slot.again) begin
        later_out++;
        if (stage < RspDelay - 1) begin
          later_before++;
        end
      end
    end
  end

  // Dirty ways left per set from its last result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= '0;
    end else if (tag_walk_rsp_valid) begin
      left_valid_q[rsp_set] <= rsp_left;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_walk_rsp_valid) begin
      left_q[rsp_set] <= tag_walk_rsp.dirty_left;
    end
  end

  // Own snapshot of the entries live when the last result arrives
  always_comb begin
    dirty_sets_next = dirty_sets_q;
    if (tag_walk_rsp_valid && rsp_left && !set_was_left) begin
      dirty_sets_next = dirty_sets_q + 1'b1;
    end else if (tag_walk_rsp_valid && !rsp_left && set_was_left) begin
      dirty_sets_next = dirty_sets_q - 1'b1;
    end
  end

  assign last_rsp = walking_q && tag_walk_rsp_valid && (first_count_q == AllSets)
      && !taken_q[0].valid && !taken_q[1].valid && !tag_walk_take_s0 && (dirty_sets_next == '0);

  // The walk is complete once the last result is in and no read-out waits for its entry
  assign all_in = (last_rsp || results_in_q) && !tag_walk_busy && !complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q   <= 1'b0;
      results_in_q <= 1'b0;
      snapshot_q   <= '0;
    end else begin
      if (maint_walk_start) begin
        complete_q   <= 1'b0;
        results_in_q <= 1'b0;
      end else begin
        if (last_rsp) begin
          results_in_q <= 1'b1;
        end
        if (all_in) begin
          complete_q <= 1'b1;
        end
      end
      if (all_in) begin
        snapshot_q <= evict_walk_live & ~retire_vec;
      end else begin
        snapshot_q <= snapshot_q & ~retire_vec;
      end
    end
  end

  // Offer and take
  assert property (@(posedge clk) disable iff (!rst_n) tag_walk_take_s0 |-> walk_tag_valid)
  else $error("lnd_maint_walk: slot taken while none was offered");
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && !tag_walk_take_s0 |=> walk_tag_valid && $stable(
      walk_tag_slot
  ))
  else $error("lnd_maint_walk: offer changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> !walk_tag_valid)
  else $error("lnd_maint_walk: slot offered while idle");
  assert property (@(posedge clk) disable iff (!rst_n) walk_tag_valid |-> walk_tag_cmd == cmd_q)
  else $error("lnd_maint_walk: walk command differs from the command at start");

  // One result per taken slot, three cycles after its take, in take order
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_walk_rsp_valid == taken_q[RspDelay-1].valid)
  else $error("lnd_maint_walk: result not three cycles after a taken slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_walk_rsp_valid |-> rsp_set == taken_q[RspDelay-1].slot.set)
  else $error("lnd_maint_walk: result for another set than the slot taken");

  // First visits in set order, each set once
  assert property (@(posedge clk) disable iff (!rst_n) tag_walk_take_s0 && !walk_tag_slot.again
      |-> first_count_q < AllSets && SetCountWidth'(walk_tag_slot.set) == first_count_q
      && walk_tag_slot.ways == '1)
  else $error("lnd_maint_walk: first visit out of set order or not of every way");

  // Later visits only for dirty ways left, at most three, each loaded while more
  // entries are free than later visits are in flight, one visit per set at a time
  assert property (@(posedge clk) disable iff (!rst_n) tag_walk_take_s0 && walk_tag_slot.again
      |-> left_valid_q[walk_tag_slot.set] && walk_tag_slot.ways == left_q[walk_tag_slot.set])
  else $error("lnd_maint_walk: later visit differs from the dirty ways left");
  assert property (@(posedge clk) disable iff (!rst_n) later_out <= MaxLater)
  else $error("lnd_maint_walk: more than three later visits in flight");
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && walk_tag_slot.again && !$past(
      walk_tag_valid && !tag_walk_take_s0
  ) |-> $past(
      int'(evict_walk_free_count) > later_before
  ))
  else $error("lnd_maint_walk: later visit loaded without a free entry beyond those in flight");
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_walk_take_s0 |-> !visit_out_q[walk_tag_slot.set])
  else $error("lnd_maint_walk: second visit to a set in flight");

  // Queue of dirty sets
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && queue_full))
  else $error("lnd_maint_walk: dirty-set queue overflow");

  // Start and done
  assert property (@(posedge clk) disable iff (!rst_n) maint_walk_start |-> walk_idle)
  else $error("lnd_maint_walk: start while a walk runs");
  assert property (@(posedge clk) disable iff (!rst_n) !walk_idle |-> $stable(maint_walk_cmd))
  else $error("lnd_maint_walk: command changed during the walk");
  assert property (@(posedge clk) disable iff (!rst_n) tag_walk_take_s0 |-> !results_in_q)
  else $error("lnd_maint_walk: slot taken after the walk was complete");
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_maint_done |-> walking_q && complete_q && (snapshot_q == '0))
  else $error("lnd_maint_walk: done before every entry live after the last result retired");
  assert property (@(posedge clk) disable iff (!rst_n) walk_maint_done |=> !walk_maint_done)
  else $error("lnd_maint_walk: done longer than one cycle");

endmodule
