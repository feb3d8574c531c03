// Stash prefill engine

module lnd_stash
  import lnd_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ctrl_clear_done,
    // descriptors from the registers
    input  logic                        ctrl_stash_desc_valid,
    input  pf_desc_t                    ctrl_stash_desc,
    input  part_masks_t                 ctrl_stash_masks,
    output logic                        stash_ctrl_full,
    output logic                        stash_ctrl_busy,
    output logic                        stash_ctrl_done,
    output logic                        stash_ctrl_err,
    // prefill lines to the slices
    output logic        [NumSlices-1:0] stash_slice_pf_valid,
    output pf_req_t     [NumSlices-1:0] stash_slice_pf,
    input  logic        [NumSlices-1:0] slice_stash_pf_ready,
    input  logic        [NumSlices-1:0] slice_stash_pf_done_valid,
    input  logic        [NumSlices-1:0] slice_stash_pf_done_err
);

  localparam int QueueDepth = 4;
  localparam int SlotIdxWidth = $clog2(QueueDepth);
  localparam int MaxOpenLines = 8;
  localparam int OpenWidth = $clog2(MaxOpenLines + 1);
  localparam int GroupWidth = LineAddrWidth - SliceIdxWidth;

  // A queue pointer carries a wrap bit above the slot index
  typedef logic [SlotIdxWidth:0] queue_ptr_t;
  typedef logic [OpenWidth-1:0] open_count_t;
  // A group is four consecutive aligned lines, one of them in each slice. The extra top bit
  // keeps a cursor that steps past the last group of the address space out of every range.
  typedef logic [GroupWidth:0] group_t;
  typedef logic [LineAddrWidth:0] wide_line_t;

  typedef struct packed {
    line_addr_t first;
    line_addr_t last;
    part_id_t   part;
  } range_t;

  // Descriptor queue
  range_t      [QueueDepth-1:0] range_q;
  logic        [QueueDepth-1:0] err_q;
  queue_ptr_t                   head_q;
  queue_ptr_t                   tail_q;
  logic                         push;
  logic                         pop;
  logic                         queue_empty;
  logic                         queue_full;

  // Slice cursors
  queue_ptr_t  [ NumSlices-1:0] desc_ptr_q;
  logic        [ NumSlices-1:0] loaded_q;
  group_t      [ NumSlices-1:0] group_q;
  open_count_t [ NumSlices-1:0] open_q;
  range_t      [ NumSlices-1:0] held_range_q;
  range_t      [ NumSlices-1:0] slot_range;
  range_t      [ NumSlices-1:0] cursor_range;
  wide_line_t  [ NumSlices-1:0] cursor_line;
  way_mask_t   [ NumSlices-1:0] cursor_mask;
  logic        [ NumSlices-1:0] has_desc;
  logic        [ NumSlices-1:0] below;
  logic        [ NumSlices-1:0] above;
  logic        [ NumSlices-1:0] pending;
  logic        [ NumSlices-1:0] drained;
  logic        [ NumSlices-1:0] eligible;
  logic        [ NumSlices-1:0] take;
  logic        [ NumSlices-1:0] send;
  logic        [ NumSlices-1:0] passed_head;

  // Line of a slice in a group
  function automatic wide_line_t line_in_group(group_t group, slice_idx_t slice);
    slice_idx_t low;
    low = slice ^ group[1:0] ^ group[3:2] ^ group[5:4];
    return {group, low};
  endfunction

  // Queue the descriptors
  assign queue_empty = (head_q == tail_q);
  assign queue_full = (head_q[SlotIdxWidth-1:0] == tail_q[SlotIdxWidth-1:0]) &&
      (head_q[SlotIdxWidth] != tail_q[SlotIdxWidth]);
  assign push = ctrl_stash_desc_valid && !queue_full;

  // The ranges need no reset; a cursor reads only slots between the head and the tail
  always_ff @(posedge clk) begin
    if (push) begin
      range_q[tail_q[SlotIdxWidth-1:0]].first <= ctrl_stash_desc.base;
      range_q[tail_q[SlotIdxWidth-1:0]].last <= ctrl_stash_desc.base +
          line_addr_t'(ctrl_stash_desc.lines) - line_addr_t'(1);
      range_q[tail_q[SlotIdxWidth-1:0]].part <= ctrl_stash_desc.part;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Find the line each cursor stands on. A loaded cursor compares against its own copy of the
  // range, so that the slot select stays off the path from the compare to the cursor step.
  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      slot_range[s] = range_q[desc_ptr_q[s][SlotIdxWidth-1:0]];
      cursor_range[s] = held_range_q[s];
      cursor_line[s] = line_in_group(group_q[s], slice_idx_t'(s));
      cursor_mask[s] = ctrl_stash_masks[cursor_range[s].part];
      has_desc[s] = (desc_ptr_q[s] != tail_q);
      below[s] = cursor_line[s] < {1'b0, cursor_range[s].first};
      above[s] = cursor_line[s] > {1'b0, cursor_range[s].last};
      pending[s] = loaded_q[s] && !below[s] && !above[s];
      drained[s] = loaded_q[s] && above[s] && (open_q[s] == '0);
      eligible[s] = ctrl_clear_done && pending[s] && slice_stash_pf_ready[s] &&
          (open_q[s] != open_count_t'(MaxOpenLines));
    end
  end

  // Pick one slice a cycle
  lnd_arb_rr #(
      .NumReq(NumSlices)
  ) u_slice_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(1'b1),
      .gnt    (take)
  );

  // Send the picked line with the mask of this cycle; a line whose mask is empty is finished
  // here
  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      send[s] = take[s] && (|cursor_mask[s]);
      stash_slice_pf[s].line_addr = cursor_line[s][LineAddrWidth-1:0];
      stash_slice_pf[s].part = cursor_range[s].part;
      stash_slice_pf[s].mask = cursor_mask[s];
    end
  end

  assign stash_slice_pf_valid = send;

  // Step the cursors. A slice starts the next descriptor only once every line it holds has
  // finished, because a finish does not say which descriptor it belongs to.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_ptr_q   <= '0;
      loaded_q     <= '0;
      group_q      <= '0;
      held_range_q <= '0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        if (!loaded_q[s] && has_desc[s]) begin
          loaded_q[s]     <= 1'b1;
          group_q[s]      <= {1'b0, slot_range[s].first[LineAddrWidth-1:SliceIdxWidth]};
          held_range_q[s] <= slot_range[s];
        end else if (loaded_q[s] && (below[s] || take[s])) begin
          group_q[s] <= group_q[s] + 1'b1;
        end else if (drained[s]) begin
          loaded_q[s]   <= 1'b0;
          desc_ptr_q[s] <= desc_ptr_q[s] + 1'b1;
        end
      end
    end
  end

  // Count the lines each slice holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        if (send[s] != slice_stash_pf_done_valid[s]) begin
          open_q[s] <= send[s] ? open_q[s] + 1'b1 : open_q[s] - 1'b1;
        end
      end
    end
  end

  // Collect fill errors; the lines a slice holds belong to the descriptor of its cursor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      if (push) begin
        err_q[tail_q[SlotIdxWidth-1:0]] <= 1'b0;
      end
      for (int s = 0; s < NumSlices; s++) begin
        if (slice_stash_pf_done_valid[s] && slice_stash_pf_done_err[s]) begin
          err_q[desc_ptr_q[s][SlotIdxWidth-1:0]] <= 1'b1;
        end
      end
    end
  end

  // Retire the oldest descriptor once every cursor has left it
  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      passed_head[s] = (desc_ptr_q[s] != head_q);
    end
  end

  assign pop = !queue_empty && (&passed_head);

  assign stash_ctrl_done = pop;
  assign stash_ctrl_err = pop && err_q[head_q[SlotIdxWidth-1:0]];
  assign stash_ctrl_full = queue_full;
  assign stash_ctrl_busy = !queue_empty;

endmodule
