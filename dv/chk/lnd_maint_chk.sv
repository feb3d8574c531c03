// Maintenance engine checker

module lnd_maint_chk
  import lnd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ctrl_clear_done,
    input logic                        ctrl_maint_cmd_valid,
    input maint_cmd_t                  ctrl_maint_cmd,
    input logic                        ctrl_maint_reclaim_valid,
    input part_masks_t                 ctrl_maint_reclaim_ways,
    input part_masks_t                 ctrl_maint_masks,
    input logic                        maint_ctrl_busy,
    input logic                        maint_ctrl_done,
    input logic                        maint_ctrl_reclaim_done,
    input logic                        maint_ctrl_err,
    input logic                        maint_slice_start,
    input maint_cmd_t                  maint_slice_cmd,
    input logic        [NumSlices-1:0] slice_maint_done
);

  logic                        running_q;
  logic                        reclaim_q;
  logic        [NumSlices-1:0] seen_q;
  part_masks_t                 pend_q;
  part_masks_t                 pend_now;
  part_masks_t                 pend_left;
  part_masks_t                 left_q;
  part_masks_t                 pulse_ways;
  part_masks_t                 pulse_prev_q;
  part_masks_t                 masks_prev_q;
  part_masks_t                 walk_active;
  logic                        reclaim_start;
  logic                        cmd_start;
  logic                        cmd_pending_q;
  logic                        finished;

  assign finished = maint_ctrl_done || maint_ctrl_reclaim_done;

  // Walk in progress and the walkers' done pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      reclaim_q <= 1'b0;
      seen_q    <= '0;
    end else begin
      if (maint_slice_start) begin
        running_q <= 1'b1;
        reclaim_q <= (maint_slice_cmd.match == MatchReclaim);
        seen_q    <= '0;
      end else if (finished) begin
        running_q <= 1'b0;
      end else begin
        seen_q <= seen_q | slice_maint_done;
      end
    end
  end

  // Reclaimed ways queued and not yet started. A queued way drops out in
  // every cycle its partition has it in the active mask, while the ways of
  // a new reclaim join unmasked. A walk takes the ways left in the cycle
  // before its start pulse, and a reclaim of that cycle waits for the next
  // walk.
  assign reclaim_start = maint_slice_start && (maint_slice_cmd.match == MatchReclaim);
  assign cmd_start = maint_slice_start && (maint_slice_cmd.match != MatchReclaim);
  assign pulse_ways = ctrl_maint_reclaim_valid ? ctrl_maint_reclaim_ways : '0;
  assign pend_now = reclaim_start ? pulse_prev_q : pend_q;

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      pend_left[part] = pend_now[part] & ~ctrl_maint_masks[part];
    end
  end

  // Active masks of the cycle before the start pulse, on the walk's ways
  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      walk_active[part] = maint_slice_cmd.reclaim_ways[part] & masks_prev_q[part];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q        <= '0;
      left_q        <= '0;
      pulse_prev_q  <= '0;
      masks_prev_q  <= '0;
      cmd_pending_q <= 1'b0;
    end else begin
      masks_prev_q <= ctrl_maint_masks;
      pend_q       <= part_masks_t'(pend_left | pulse_ways);
      left_q       <= pend_left;
      pulse_prev_q <= pulse_ways;
      if (ctrl_maint_cmd_valid) begin
        cmd_pending_q <= 1'b1;
      end else if (cmd_start) begin
        cmd_pending_q <= 1'b0;
      end
    end
  end

  // Requests from the registers
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_maint_cmd_valid |-> !maint_ctrl_busy)
  else $error("lnd_maint: command while busy");
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_maint_cmd_valid |-> ctrl_maint_cmd.match != MatchReclaim)
  else $error("lnd_maint: command with the reclaim match");
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_maint_reclaim_valid |-> ctrl_maint_reclaim_ways != '0)
  else $error("lnd_maint: reclaim without ways");

  // Start only when idle, after the clear, and a queued reclaim first
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_slice_start |-> !running_q && ctrl_clear_done)
  else $error("lnd_maint: start while a walk runs or before the clear");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> left_q == '0)
  else $error("lnd_maint: command started ahead of a queued reclaim");
  assert property (@(posedge clk) disable iff (!rst_n)
      reclaim_start |-> left_q != '0 && maint_slice_cmd.reclaim_ways == left_q)
  else $error("lnd_maint: reclaim walk ways differ from the ways left queued");
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_start |-> walk_active == '0)
  else $error("lnd_maint: reclaim walk takes a way back in its partition's active mask");
  assert property (@(posedge clk) disable iff (!rst_n) maint_slice_start |=> !maint_slice_start)
  else $error("lnd_maint: start longer than one cycle");

  // Command held for the walk
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> $stable(maint_slice_cmd))
  else $error("lnd_maint: walk command changed while the walk runs");

  // Busy exactly while anything is queued or running
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && !finished || pend_now != '0 || cmd_pending_q |-> maint_ctrl_busy)
  else $error("lnd_maint: not busy while a walk is queued or running");
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_ctrl_busy |-> running_q || pend_now != '0 || cmd_pending_q || maint_slice_start)
  else $error("lnd_maint: busy with nothing queued or running");

  // Done once every walker is done, of the kind started, err only with it
  assert property (@(posedge clk) disable iff (!rst_n) slice_maint_done != '0 |-> running_q)
  else $error("lnd_maint: walker done while no walk runs");
  assert property (@(posedge clk) disable iff (!rst_n) finished |-> running_q && seen_q == '1)
  else $error("lnd_maint: done before every walker was done");
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_ctrl_done |-> !reclaim_q && !maint_ctrl_reclaim_done)
  else $error("lnd_maint: command done for a reclaim walk");
  assert property (@(posedge clk) disable iff (!rst_n) maint_ctrl_reclaim_done |-> reclaim_q)
  else $error("lnd_maint: reclaim done for a command walk");
  assert property (@(posedge clk) disable iff (!rst_n) maint_ctrl_err |-> finished)
  else $error("lnd_maint: err without a done pulse");

endmodule
