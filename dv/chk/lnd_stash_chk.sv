// Stash prefill engine checker

module lnd_stash_chk
  import lnd_pkg::*;
#(
    parameter int PtrWidth = 3
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      clear_done,
    input logic                                      desc_valid,
    input pf_desc_t                                  desc,
    input part_masks_t                               masks,
    input logic                                      full,
    input logic                                      busy,
    input logic                                      done,
    input logic                                      err,
    input logic        [NumSlices-1:0]               pf_valid,
    input pf_req_t     [NumSlices-1:0]               pf,
    input logic        [NumSlices-1:0]               pf_ready,
    input logic        [NumSlices-1:0]               pf_done_valid,
    input logic        [NumSlices-1:0][PtrWidth-1:0] desc_ptr
);

  localparam int QueueDepth = 1 << (PtrWidth - 1);
  localparam int MaxOpenLines = 8;
  localparam int CountWidth = $clog2(QueueDepth + 1);
  localparam int OpenWidth = $clog2(MaxOpenLines + 2);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [PtrWidth-2:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [OpenWidth-1:0] open_t;

  // Shadow of the queued descriptors
  count_t                      count_q;
  ptr_t                        head_q;
  ptr_t                        tail_q;
  line_addr_t [QueueDepth-1:0] first_q;
  line_addr_t [QueueDepth-1:0] last_q;
  part_id_t   [QueueDepth-1:0] part_q;

  // Lines each slice holds, and the last line it was sent while its cursor stayed on that
  // descriptor
  open_t      [ NumSlices-1:0] open_q;
  logic       [ NumSlices-1:0] sent_any_q;
  logic       [ NumSlices-1:0] sent_same_q;
  ptr_t       [ NumSlices-1:0] sent_ptr_q;
  line_addr_t [ NumSlices-1:0] sent_line_q;

  logic       [ NumSlices-1:0] in_queue;
  logic       [ NumSlices-1:0] in_range;
  logic       [ NumSlices-1:0] right_part;
  logic       [ NumSlices-1:0] head_open;

  // Track the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      first_q <= '0;
      last_q  <= '0;
      part_q  <= '0;
    end else begin
      if (desc_valid && !full) begin
        first_q[slot_t'(tail_q)] <= desc.base;
        last_q[slot_t'(tail_q)]  <= desc.base + line_addr_t'(desc.lines) - line_addr_t'(1);
        part_q[slot_t'(tail_q)]  <= desc.part;
        tail_q                   <= tail_q + 1'b1;
      end
      if (done) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + count_t'(desc_valid && !full) - count_t'(done);
    end
  end

  // Track the lines of each slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      sent_any_q  <= '0;
      sent_same_q <= '0;
      sent_ptr_q  <= '0;
      sent_line_q <= '0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        open_q[s] <= open_q[s] + open_t'(pf_valid[s]) - open_t'(pf_done_valid[s]);
        if (pf_valid[s]) begin
          sent_any_q[s]  <= 1'b1;
          sent_same_q[s] <= 1'b1;
          sent_ptr_q[s]  <= desc_ptr[s];
          sent_line_q[s] <= pf[s].line_addr;
        end else if (desc_ptr[s] != sent_ptr_q[s]) begin
          sent_same_q[s] <= 1'b0;
        end
      end
    end
  end

  // Place each line sent in the descriptor its cursor stands on
  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      in_queue[s] = count_t'(ptr_t'(desc_ptr[s] - head_q)) < count_q;
      in_range[s] = (pf[s].line_addr >= first_q[slot_t'(desc_ptr[s])]) &&
          (pf[s].line_addr <= last_q[slot_t'(desc_ptr[s])]);
      right_part[s] = (pf[s].part == part_q[slot_t'(desc_ptr[s])]);
      head_open[s] = sent_same_q[s] && (sent_ptr_q[s] == head_q) && (open_q[s] != '0);
    end
  end

  // Queue flags and refused writes
  assert property (@(posedge clk) disable iff (!rst_n) busy == (count_q != '0))
  else $error("lnd_stash: busy does not match the queued descriptors");
  assert property (@(posedge clk) disable iff (!rst_n) full == (count_q == count_t'(QueueDepth)))
  else $error("lnd_stash: full does not match the queued descriptors");
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> (!full && (desc.lines != '0)))
  else $error("lnd_stash: descriptor queued while full or without lines");

  // Done in queue order, once every line of the oldest descriptor has finished
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (count_q != '0))
  else $error("lnd_stash: done without a queued descriptor");
  assert property (@(posedge clk) disable iff (!rst_n) err |-> done)
  else $error("lnd_stash: error flag without done");
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (head_open == '0))
  else $error("lnd_stash: descriptor done while a slice holds one of its lines");

  // Sends: one slice a cycle, none before the clear, only with ready
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pf_valid))
  else $error("lnd_stash: more than one line sent in a cycle");
  assert property (@(posedge clk) disable iff (!rst_n) !clear_done |-> (pf_valid == '0))
  else $error("lnd_stash: line sent before the clear");
  assert property (@(posedge clk) disable iff (!rst_n) (pf_valid & ~pf_ready) == '0)
  else $error("lnd_stash: line offered to a full prefill queue");

  // Each send, checked per slice
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assert property (@(posedge clk) disable iff (!rst_n) pf_valid[s] |-> (slice_of(
        pf[s].line_addr
    ) == slice_idx_t'(s)))
    else $error("lnd_stash: line sent to the wrong slice");
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[s] |-> ((pf[s].mask == masks[pf[s].part]) && (pf[s].mask != '0)))
    else $error("lnd_stash: line sent without the active mask of its partition");
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[s] |-> (in_queue[s] && in_range[s] && right_part[s]))
    else $error("lnd_stash: line sent outside its descriptor");
    assert property (@(posedge clk) disable iff (!rst_n)
        (pf_valid[s] && sent_same_q[s] && (desc_ptr[s] == sent_ptr_q[s])) |->
        (pf[s].line_addr > sent_line_q[s]))
    else $error("lnd_stash: line of a descriptor sent twice or out of order");
    assert property (@(posedge clk) disable iff (!rst_n)
        (pf_valid[s] && sent_any_q[s] && !(sent_same_q[s] && (desc_ptr[s] == sent_ptr_q[s]))) |->
        (open_q[s] == '0))
    else $error("lnd_stash: slice holds lines of two descriptors");

    // At most eight lines unfinished in the slice
    assert property (@(posedge clk) disable iff (!rst_n)
        pf_valid[s] |-> (open_q[s] < open_t'(MaxOpenLines)))
    else $error("lnd_stash: line sent to a slice at its limit");
    assert property (@(posedge clk) disable iff (!rst_n) open_q[s] <= open_t'(MaxOpenLines))
    else $error("lnd_stash: slice holds more than eight lines");
    assert property (@(posedge clk) disable iff (!rst_n) pf_done_valid[s] |-> (open_q[s] != '0))
    else $error("lnd_stash: finish from a slice that holds no line");
  end

endmodule
