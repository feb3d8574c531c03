// Crossbar input queue

module lnd_xbar_in_queue
  import lnd_pkg::*;
#(
    parameter int Depth = 16,
    localparam int IdxWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic      clk,
    input  logic      rst_n,
    // space for the link
    input  logic      link_queue_reserve,
    output logic      queue_link_space,
    // whole line request from the link register
    input  logic      link_queue_push,
    input  line_req_t link_queue_req,
    input  line_req_t link_queue_req_prev,
    // slice side
    output logic      xbar_slice_req_valid,
    output line_req_t xbar_slice_req,
    input  logic      slice_xbar_req_issue,
    input  logic      slice_xbar_req_commit,
    input  logic      slice_xbar_req_rewind
);

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] DepthCount = CountWidth'(Depth);

  typedef struct packed {
    logic                phase;
    logic [IdxWidth-1:0] idx;
  } queue_ptr_t;

  // Where the presented entry comes from
  typedef enum logic [1:0] {
    SourceArrival,
    SourceLastPush,
    SourceStore,
    SourceHead
  } source_e;

  queue_ptr_t write_ptr_q;
  queue_ptr_t issue_ptr_q;
  queue_ptr_t commit_ptr_q;
  queue_ptr_t write_ptr_next;
  queue_ptr_t issue_ptr_next;
  queue_ptr_t issue_ptr_step;
  logic [IdxWidth-1:0] read_idx;
  logic read_en;
  logic [CountWidth-1:0] reserved_q;
  source_e source_q;
  source_e source_d;
  line_req_t head_q;
  logic waiting_none;
  logic issue_take;
  line_req_t store_req;

  // Step a pointer, wrapping at a depth that need not be a power of two
  function automatic queue_ptr_t step(queue_ptr_t ptr);
    queue_ptr_t next;
    if (ptr.idx == LastIdx) begin
      next.idx   = '0;
      next.phase = !ptr.phase;
    end else begin
      next.idx   = ptr.idx + 1'b1;
      next.phase = ptr.phase;
    end
    return next;
  endfunction

  // Reserve at the link handshake, free at commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (link_queue_reserve != slice_xbar_req_commit) begin
      reserved_q <= link_queue_reserve ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  assign queue_link_space = (reserved_q < DepthCount);

  // Present the entry at the issue pointer, or the arriving one when none waits. The
  // source is chosen a cycle ahead, so that only the valid waits for the link.
  assign waiting_none = (source_q == SourceArrival);
  assign xbar_slice_req_valid = !waiting_none || link_queue_push;

  always_comb begin
    if (source_q == SourceArrival) begin
      xbar_slice_req = link_queue_req;
    end else if (source_q == SourceLastPush) begin
      xbar_slice_req = link_queue_req_prev;
    end else if (source_q == SourceStore) begin
      xbar_slice_req = store_req;
    end else begin
      xbar_slice_req = head_q;
    end
  end

  // Keep the presented entry for a cycle without issue. The enable is taken from the source
  // alone, not the valid, which is late; an entry copied while none is valid is never shown.
  always_ff @(posedge clk) begin
    if (source_q != SourceHead) begin
      head_q <= xbar_slice_req;
    end
  end

  // Let a rewind win over an issue in the same cycle
  assign issue_take = slice_xbar_req_issue && xbar_slice_req_valid;
  assign write_ptr_next = link_queue_push ? step(write_ptr_q) : write_ptr_q;
  assign issue_ptr_step = step(issue_ptr_q);

  always_comb begin
    if (slice_xbar_req_rewind) begin
      issue_ptr_next = commit_ptr_q;
    end else if (issue_take) begin
      issue_ptr_next = issue_ptr_step;
    end else begin
      issue_ptr_next = issue_ptr_q;
    end
  end

  // Update the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= '0;
      issue_ptr_q  <= '0;
      commit_ptr_q <= '0;
    end else begin
      if (link_queue_push) begin
        write_ptr_q <= write_ptr_next;
      end
      if (slice_xbar_req_rewind || issue_take) begin
        issue_ptr_q <= issue_ptr_next;
      end
      if (slice_xbar_req_commit) begin
        commit_ptr_q <= step(commit_ptr_q);
      end
    end
  end

  // Read the entry after the issue pointer, or the oldest one on a rewind, so that the
  // issue never reaches the RAM in its own cycle
  assign read_idx = slice_xbar_req_rewind ? commit_ptr_q.idx : issue_ptr_step.idx;
  assign read_en  = slice_xbar_req_rewind || (!waiting_none && (issue_ptr_step != write_ptr_next));

  // Present the read next cycle only if the pointer moves. The RAM returns old data for a
  // slot written in the read cycle, so that slot is taken from the link's copy of the last
  // pushed request instead.
  always_comb begin
    if (issue_ptr_next == write_ptr_next) begin
      source_d = SourceArrival;
    end else if (slice_xbar_req_rewind || issue_take) begin
      source_d = (link_queue_push && (read_idx == write_ptr_q.idx)) ? SourceLastPush : SourceStore;
    end else begin
      source_d = SourceHead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= SourceArrival;
    end else begin
      source_q <= source_d;
    end
  end

  // Store the entries
  lnd_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(line_req_t))
  ) u_store (
      .clk    (clk),
      .wr_en  (link_queue_push),
      .wr_addr(write_ptr_q.idx),
      .wr_data(link_queue_req),
      .rd_en  (read_en),
      .rd_addr(read_idx),
      .rd_data(store_req)
  );

endmodule
