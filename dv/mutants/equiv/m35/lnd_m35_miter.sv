// Maintenance walker mutant m35 miter

module lnd_m35_miter
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024,
    parameter int QueueDepth   = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             maint_walk_start,
    input maint_cmd_t                       maint_walk_cmd,
    input logic                             tag_walk_take_s0,
    input logic                             tag_walk_rsp_valid,
    input walk_rsp_t                        tag_walk_rsp,
    input logic                             tag_walk_busy,
    input logic       [EvictCountWidth-1:0] evict_walk_free_count,
    input logic       [       NumEvict-1:0] evict_walk_live,
    input logic                             evict_walk_retire_valid,
    input evict_idx_t                       evict_walk_retire_idx
);

  // Collect what the slice and the bound checker see of one walker
  typedef struct packed {
    logic       done;
    logic       valid;
    walk_slot_t slot;
    maint_cmd_t cmd;
    logic [1:0] state;
    logic       queue_push;
    logic       queue_full;
  } seen_t;

  // Name the idle encoding of the walker state
  localparam logic [1:0] WalkIdle = 2'd0;

  seen_t original;
  seen_t mutant;

  // Start in reset, then leave the reset free
  logic  started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (started_q || !rst_n);

  // Run the shipped walker and its mutant on the same inputs
  lnd_maint_walk #(
      .SetsPerSlice(SetsPerSlice),
      .QueueDepth  (QueueDepth)
  ) u_original (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .maint_walk_start       (maint_walk_start),
      .maint_walk_cmd         (maint_walk_cmd),
      .walk_maint_done        (original.done),
      .walk_tag_valid         (original.valid),
      .walk_tag_slot          (original.slot),
      .walk_tag_cmd           (original.cmd),
      .tag_walk_take_s0       (tag_walk_take_s0),
      .tag_walk_rsp_valid     (tag_walk_rsp_valid),
      .tag_walk_rsp           (tag_walk_rsp),
      .tag_walk_busy          (tag_walk_busy),
      .evict_walk_free_count  (evict_walk_free_count),
      .evict_walk_live        (evict_walk_live),
      .evict_walk_retire_valid(evict_walk_retire_valid),
      .evict_walk_retire_idx  (evict_walk_retire_idx)
  );

  lnd_maint_walk_m35 #(
      .SetsPerSlice(SetsPerSlice),
      .QueueDepth  (QueueDepth)
  ) u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .maint_walk_start       (maint_walk_start),
      .maint_walk_cmd         (maint_walk_cmd),
      .walk_maint_done        (mutant.done),
      .walk_tag_valid         (mutant.valid),
      .walk_tag_slot          (mutant.slot),
      .walk_tag_cmd           (mutant.cmd),
      .tag_walk_take_s0       (tag_walk_take_s0),
      .tag_walk_rsp_valid     (tag_walk_rsp_valid),
      .tag_walk_rsp           (tag_walk_rsp),
      .tag_walk_busy          (tag_walk_busy),
      .evict_walk_free_count  (evict_walk_free_count),
      .evict_walk_live        (evict_walk_live),
      .evict_walk_retire_valid(evict_walk_retire_valid),
      .evict_walk_retire_idx  (evict_walk_retire_idx)
  );

  // Read the signals the bound checker takes from inside the walker
  assign original.state = u_original.state_q;
  assign original.queue_push = u_original.rsp_dirty;
  assign original.queue_full = u_original.queue_full;
  assign mutant.state = u_mutant.state_q;
  assign mutant.queue_push = u_mutant.rsp_dirty;
  assign mutant.queue_full = u_mutant.queue_full;

  // Compare what the two walkers show
  always_comb assert (original == mutant);

  // Match every other flop of the two walkers, which makes the proof inductive. The cursor-done
  // flags may differ only while the walkers are idle, because a walk start loads both.
  always_comb begin
    assert (u_original.state_q == u_mutant.state_q);
    assert (u_original.cmd_q == u_mutant.cmd_q);
    assert (u_original.done_q == u_mutant.done_q);
    assert (u_original.offer_valid_q == u_mutant.offer_valid_q);
    assert (u_original.offer_slot_q == u_mutant.offer_slot_q);
    assert (u_original.cursor_q == u_mutant.cursor_q);
    assert (u_original.state_q == WalkIdle || u_original.cursor_done_q == u_mutant.cursor_done_q);
    assert (u_original.reserved_q == u_mutant.reserved_q);
    assert (u_original.later_s1_q == u_mutant.later_s1_q);
    assert (u_original.later_s2_q == u_mutant.later_s2_q);
    assert (u_original.snapshot_q == u_mutant.snapshot_q);
    assert (u_original.pace_q == u_mutant.pace_q);
    assert (u_original.pacing_q == u_mutant.pacing_q);
    assert (u_original.u_dirty_queue.write_ptr_q == u_mutant.u_dirty_queue.write_ptr_q);
    assert (u_original.u_dirty_queue.read_ptr_q == u_mutant.u_dirty_queue.read_ptr_q);
    assert (u_original.u_dirty_queue.count_q == u_mutant.u_dirty_queue.count_q);
  end

  // Give the queue storage, which has no reset, the same start contents in both walkers
  for (genvar i = 0; i < QueueDepth; i++) begin : g_store
    always_comb begin
      if (!started_q) begin
        assume (u_original.u_dirty_queue.store_q[i] == u_mutant.u_dirty_queue.store_q[i]);
      end
      assert (u_original.u_dirty_queue.store_q[i] == u_mutant.u_dirty_queue.store_q[i]);
    end
  end

endmodule
