// Maintenance walker

module lnd_maint_walk
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024,
    parameter int QueueDepth   = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // maintenance engine
    input  logic                             maint_walk_start,
    input  maint_cmd_t                       maint_walk_cmd,
    output logic                             walk_maint_done,
    // tag pipeline
    output logic                             walk_tag_valid,
    output walk_slot_t                       walk_tag_slot,
    output maint_cmd_t                       walk_tag_cmd,
    input  logic                             tag_walk_take_s0,
    input  logic                             tag_walk_rsp_valid,
    input  walk_rsp_t                        tag_walk_rsp,
    input  logic                             tag_walk_busy,
    // eviction buffer
    input  logic       [EvictCountWidth-1:0] evict_walk_free_count,
    input  logic       [       NumEvict-1:0] evict_walk_live,
    input  logic                             evict_walk_retire_valid,
    input  evict_idx_t                       evict_walk_retire_idx
);

  localparam set_idx_t LastSet = set_idx_t'(SetsPerSlice - 1);
  localparam int ReserveWidth = $clog2(QueueDepth + 1);
  localparam logic [ReserveWidth-1:0] ReserveLimit = ReserveWidth'(QueueDepth);
  localparam int MaxLater = 3;
  localparam int LaterWidth = $clog2(MaxLater + 1);
  localparam logic [LaterWidth-1:0] LaterLimit = LaterWidth'(MaxLater);
  localparam logic [EvictCountWidth-1:0] FirstFree = EvictCountWidth'(4);
  localparam int PaceWidth = 4;
  localparam logic [PaceWidth-1:0] PaceWait = '1;

  typedef logic [NumEvict-1:0] evict_vec_t;

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkRun   = 2'd1,
    WalkDrain = 2'd2
  } walk_state_e;

  walk_state_e                    state_q;
  maint_cmd_t                     cmd_q;
  logic                           done_q;

  // Offer to the tag pipeline
  logic                           offer_valid_q;
  walk_slot_t                     offer_slot_q;
  logic                           offer_free;
  logic                           load_first;
  logic                           load_later;
  logic                           first_ok;
  logic                           first_due;
  logic                           first_room;
  logic        [   PaceWidth-1:0] pace_q;
  logic                           pacing_q;
  logic                           later_ok;
  set_idx_t                       first_set;

  // First visits
  set_idx_t                       cursor_q;
  logic                           cursor_done_q;

  // Slots offered, in flight or queued, each owning one queue place
  logic        [ReserveWidth-1:0] reserved_q;
  logic                           rsp_in;
  logic                           rsp_dirty;
  logic                           rsp_clean;

  // Later visits in flight
  logic                           offer_later;
  logic                           later_s1_q;
  logic                           later_s2_q;
  logic        [  LaterWidth-1:0] later_count;

  // Sets with dirty ways left. A queued set always found dirty lines.
  /* verilator lint_off UNUSEDSIGNAL */
  walk_rsp_t                      queue_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           queue_empty;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           queue_full;
  logic        [ReserveWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write-backs still owed at the end of the walk
  evict_vec_t                     retire_vec;
  evict_vec_t                     snapshot_q;
  evict_vec_t                     snapshot_left;
  logic                           walk_start;
  logic                           walk_end;

  assign walk_start = maint_walk_start && (state_q == WalkIdle);

  // Take results of walk slots
  assign rsp_in = tag_walk_rsp_valid && (state_q == WalkRun);
  assign rsp_dirty = rsp_in && (tag_walk_rsp.dirty_left != '0);
  assign rsp_clean = rsp_in && (tag_walk_rsp.dirty_left == '0);

  // Count later visits in the offer, at S1 and at S2. One whose result
  // arrives in this cycle no longer counts.
  assign offer_later = offer_valid_q && offer_slot_q.again;
  assign later_count = LaterWidth'(offer_later) + LaterWidth'(later_s1_q) + LaterWidth'(later_s2_q);

  // Choose the next offer, a later visit first. Each later visit in flight
  // may still take a free entry at its S2, so another one is loaded only
  // while more entries are free than that.
  assign offer_free = !offer_valid_q || tag_walk_take_s0;
  assign later_ok = (state_q == WalkRun) && !queue_empty && (later_count < LaterLimit)
      && (evict_walk_free_count > EvictCountWidth'(later_count));
  assign first_due = (state_q == WalkRun) && !cursor_done_q && (reserved_q < ReserveLimit);
  assign first_room = !tag_walk_busy &&
      (evict_walk_free_count >= (EvictCountWidth'(later_count) + FirstFree));
  assign first_ok = first_due && (!pacing_q || first_room || (pace_q == PaceWait));
  assign load_later = offer_free && later_ok;
  assign load_first = walk_start || (offer_free && !later_ok && first_ok);
  assign first_set = walk_start ? '0 : cursor_q;

  // Hold the offer until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
    end else if (offer_free) begin
      offer_valid_q <= load_first || load_later;
      if (load_later) begin
        offer_slot_q <= '{set: queue_head.set, ways: queue_head.dirty_left, again: 1'b1};
      end else if (load_first) begin
        offer_slot_q <= '{set: first_set, ways: '1, again: 1'b0};
      end
    end
  end

  // Pace first visits while sets have dirty lines to write back. A slot writes back as
  // many dirty lines as entries are free and hands the further ones to the read-out
  // lane, so the walker then waits for a few free entries and an empty lane to spend
  // fewer slots, but never long, because the next set may have nothing to write back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pacing_q <= 1'b0;
    end else if (walk_start) begin
      pacing_q <= 1'b0;
    end else if (rsp_in) begin
      pacing_q <= tag_walk_rsp.found;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_q <= '0;
    end else if (load_first || !first_due) begin
      pace_q <= '0;
    end else if (offer_free && !later_ok && (pace_q != PaceWait)) begin
      pace_q <= pace_q + 1'b1;
    end
  end

  // Step the first-visit cursor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q      <= '0;
      cursor_done_q <= 1'b0;
    end else if (load_first) begin
      cursor_q      <= first_set + 1'b1;
      cursor_done_q <= (first_set == LastSet);
    end
  end

  // Count reserved queue places. A result with dirty ways left keeps its
  // place as a queue entry, so the queue never overflows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (load_first != rsp_clean) begin
      reserved_q <= load_first ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  // Track later visits through S1 and S2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      later_s1_q <= 1'b0;
      later_s2_q <= 1'b0;
    end else begin
      later_s1_q <= tag_walk_take_s0 && offer_later;
      later_s2_q <= later_s1_q;
    end
  end

  // Queue sets with dirty ways left
  lnd_fifo #(
      .Width($bits(walk_rsp_t)),
      .Depth(QueueDepth)
  ) u_dirty_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rsp_dirty),
      .push_data(tag_walk_rsp),
      .pop      (load_later),
      .head_data(queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  // Snapshot the live entries once every result is in
  assign walk_end = (state_q == WalkRun) && cursor_done_q && (reserved_q == '0) && !tag_walk_busy;
  assign retire_vec = evict_walk_retire_valid ? (evict_vec_t'(1) << evict_walk_retire_idx) : '0;
  assign snapshot_left = snapshot_q & ~retire_vec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (walk_end) begin
      snapshot_q <= evict_walk_live & ~retire_vec;
    end else if (state_q == WalkDrain) begin
      snapshot_q <= snapshot_left;
    end
  end

  // Step the walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WalkIdle;
      done_q  <= 1'b0;
    end else begin
      done_q <= (state_q == WalkDrain) && (snapshot_left == '0);
      case (state_q)
        WalkIdle: begin
          if (walk_start) begin
            state_q <= WalkRun;
          end
        end
        WalkRun: begin
          if (walk_end) begin
            state_q <= WalkDrain;
          end
        end
        WalkDrain: begin
          if (snapshot_left == '0) begin
            state_q <= WalkIdle;
          end
        end
        default: begin
          state_q <= WalkIdle;
        end
      endcase
    end
  end

  // Hold the command for the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (walk_start) begin
      cmd_q <= maint_walk_cmd;
    end
  end

  assign walk_tag_valid = offer_valid_q;
  assign walk_tag_slot = offer_slot_q;
  assign walk_tag_cmd = cmd_q;
  assign walk_maint_done = done_q;

endmodule
