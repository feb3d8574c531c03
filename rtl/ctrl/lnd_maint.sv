// Maintenance engine

module lnd_maint
  import lnd_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ctrl_clear_done,
    // commands and reclaims from the registers
    input  logic                        ctrl_maint_cmd_valid,
    input  maint_cmd_t                  ctrl_maint_cmd,
    input  logic                        ctrl_maint_reclaim_valid,
    input  part_masks_t                 ctrl_maint_reclaim_ways,
    input  part_masks_t                 ctrl_maint_masks,
    output logic                        maint_ctrl_busy,
    output logic                        maint_ctrl_done,
    output logic                        maint_ctrl_reclaim_done,
    output logic                        maint_ctrl_err,
    // slices
    input  logic        [NumSlices-1:0] slice_maint_wb_err_valid,
    output logic                        maint_slice_start,
    output maint_cmd_t                  maint_slice_cmd,
    input  logic        [NumSlices-1:0] slice_maint_done
);

  typedef enum logic [1:0] {
    MaintIdle    = 2'd0,
    MaintCommand = 2'd1,
    MaintReclaim = 2'd2
  } maint_state_e;

  maint_state_e                 state_q;
  logic                         wb_err_any;

  // Queued command
  logic                         cmd_pending_q;
  maint_cmd_t                   cmd_q;
  logic                         cmd_err_q;
  logic                         cmd_accept;

  // Queued reclaim, merged over commits
  logic                         reclaim_pending_q;
  part_masks_t                  reclaim_ways_q;
  part_masks_t                  reclaim_left;
  part_masks_t                  reclaim_ways_next;
  logic                         reclaim_live;
  logic                         reclaim_err_q;
  maint_cmd_t                   reclaim_cmd;

  // Running walk
  logic                         start_cmd;
  logic                         start_reclaim;
  logic                         start_q;
  maint_cmd_t                   walk_cmd_q;
  logic                         run_err_q;
  logic         [NumSlices-1:0] done_seen_q;
  logic         [NumSlices-1:0] done_seen;
  logic                         finish;

  // Done pulses
  logic                         done_q;
  logic                         reclaim_done_q;
  logic                         err_q;

  assign wb_err_any = |slice_maint_wb_err_valid;

  // Accept a command. The registers refuse a write while busy, so a
  // command never meets another one queued.
  assign cmd_accept = ctrl_maint_cmd_valid && !cmd_pending_q;

  // Drop the queued ways that their partition has back in its active mask
  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      reclaim_left[part] = reclaim_ways_q[part] & ~ctrl_maint_masks[part];
    end
  end
  assign reclaim_live = reclaim_pending_q && (reclaim_left != '0);

  // Start a queued reclaim ahead of a queued command
  assign start_reclaim = (state_q == MaintIdle) && ctrl_clear_done && reclaim_live;
  assign start_cmd = (state_q == MaintIdle) && ctrl_clear_done && !reclaim_live && cmd_pending_q;

  // Queue the command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q <= 1'b0;
    end else if (cmd_accept || start_cmd) begin
      cmd_pending_q <= cmd_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_accept) begin
      cmd_q <= ctrl_maint_cmd;
    end
  end

  // Note write-back errors from the acceptance of the command on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_err_q <= 1'b0;
    end else if (cmd_accept || cmd_pending_q) begin
      cmd_err_q <= (cmd_pending_q && cmd_err_q) || wb_err_any;
    end
  end

  // Merge reclaims until their walk starts. The ways of a new reclaim are
  // not masked, because the active masks of its cycle are still the old
  // ones. A reclaim of the start cycle goes into the next walk.
  assign reclaim_ways_next = part_masks_t'((start_reclaim ? '0 : reclaim_left)
      | (ctrl_maint_reclaim_valid ? ctrl_maint_reclaim_ways : '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_pending_q <= 1'b0;
      reclaim_ways_q    <= '0;
      reclaim_err_q     <= 1'b0;
    end else if (ctrl_maint_reclaim_valid || reclaim_pending_q) begin
      reclaim_pending_q <= (reclaim_ways_next != '0);
      reclaim_ways_q    <= reclaim_ways_next;
      reclaim_err_q     <= (reclaim_live && !start_reclaim && reclaim_err_q) || wb_err_any;
    end
  end

  // Build the walk command of the merged reclaim
  assign reclaim_cmd = '{
          clean: 1'b1,
          invalidate: 1'b1,
          match: MatchReclaim,
          part: '0,
          lo: '0,
          hi: '0,
          reclaim_ways: reclaim_left
      };

  // Start all four walkers with the command held for the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_cmd || start_reclaim;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_cmd_q <= '0;
    end else if (start_cmd || start_reclaim) begin
      walk_cmd_q <= start_reclaim ? reclaim_cmd : cmd_q;
    end
  end

  // Collect the walkers' done pulses
  assign done_seen = done_seen_q | slice_maint_done;
  assign finish = (state_q != MaintIdle) && (done_seen == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= '0;
    end else if (state_q != MaintIdle) begin
      done_seen_q <= finish ? '0 : done_seen;
    end
  end

  // Note write-back errors of the running walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_err_q <= 1'b0;
    end else if (start_cmd || start_reclaim || (state_q != MaintIdle)) begin
      if (start_reclaim) begin
        run_err_q <= reclaim_err_q || wb_err_any;
      end else if (start_cmd) begin
        run_err_q <= cmd_err_q || wb_err_any;
      end else begin
        run_err_q <= run_err_q || wb_err_any;
      end
    end
  end

  // Step the walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MaintIdle;
    end else begin
      case (state_q)
        MaintIdle: begin
          if (start_reclaim) begin
            state_q <= MaintReclaim;
          end else if (start_cmd) begin
            state_q <= MaintCommand;
          end
        end
        MaintCommand, MaintReclaim: begin
          if (finish) begin
            state_q <= MaintIdle;
          end
        end
        default: begin
          state_q <= MaintIdle;
        end
      endcase
    end
  end

  // Pulse done with the error of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q         <= 1'b0;
      reclaim_done_q <= 1'b0;
      err_q          <= 1'b0;
    end else begin
      done_q         <= finish && (state_q == MaintCommand);
      reclaim_done_q <= finish && (state_q == MaintReclaim);
      err_q          <= finish && (run_err_q || wb_err_any);
    end
  end

  assign maint_ctrl_busy = cmd_pending_q || reclaim_pending_q || (state_q != MaintIdle);
  assign maint_ctrl_done = done_q;
  assign maint_ctrl_reclaim_done = reclaim_done_q;
  assign maint_ctrl_err = err_q;
  assign maint_slice_start = start_q;
  assign maint_slice_cmd = walk_cmd_q;

endmodule
