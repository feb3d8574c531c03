// Crossbar input queue

module lnd_xbar_in_queue
  import lnd_pkg::*;
#(
    parameter int Depth = 16,
    parameter int DataDepth = 4,
    localparam int IdxWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountWidth = $clog2(Depth + 1),
    localparam int DataIdxWidth = (DataDepth > 1) ? $clog2(DataDepth) : 1,
    localparam int DataCountWidth = $clog2(DataDepth + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // space for the link
    input  logic                         link_queue_reserve,
    input  logic      [BeatsPerLine-1:0] link_queue_reserve_halves,
    output logic                         queue_link_space,
    output logic      [BeatsPerLine-1:0] queue_link_data_space,
    // whole line request from the link register
    input  logic                         link_queue_push,
    input  line_req_t                    link_queue_req,
    input  req_hdr_t                     link_queue_hdr_prev,
    // slice side
    output logic                         xbar_slice_req_valid,
    output line_req_t                    xbar_slice_req,
    input  logic                         slice_xbar_req_issue,
    input  logic                         slice_xbar_req_commit,
    input  logic                         slice_xbar_req_rewind
);

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] DepthCount = CountWidth'(Depth);
  localparam logic [DataIdxWidth-1:0] DataLastIdx = DataIdxWidth'(DataDepth - 1);
  localparam logic [DataCountWidth-1:0] DataDepthCount = DataCountWidth'(DataDepth);

  typedef struct packed {
    logic                phase;
    logic [IdxWidth-1:0] idx;
  } queue_ptr_t;

  typedef struct packed {
    logic                    phase;
    logic [DataIdxWidth-1:0] idx;
  } data_ptr_t;

  // Write data of one 32-byte half
  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
  } half_wdata_t;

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
  req_hdr_t head_hdr_q;
  req_hdr_t presented_hdr;
  logic waiting_none;
  logic issue_take;
  req_hdr_t store_hdr;

  logic [Depth-1:0][BeatsPerLine-1:0] entry_halves_q;
  logic [BeatsPerLine-1:0] push_halves;
  logic [BeatsPerLine-1:0] presented_halves;
  logic [BeatsPerLine-1:0] commit_halves;
  data_ptr_t [BeatsPerLine-1:0] data_write_ptr_q;
  data_ptr_t [BeatsPerLine-1:0] data_issue_ptr_q;
  data_ptr_t [BeatsPerLine-1:0] data_commit_ptr_q;
  logic [BeatsPerLine-1:0][DataCountWidth-1:0] data_reserved_q;
  half_wdata_t [BeatsPerLine-1:0] presented_wdata;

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

  function automatic data_ptr_t step_data(data_ptr_t ptr);
    data_ptr_t next;
    if (ptr.idx == DataLastIdx) begin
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
      presented_hdr = link_queue_req.hdr;
    end else if (source_q == SourceLastPush) begin
      presented_hdr = link_queue_hdr_prev;
    end else if (source_q == SourceStore) begin
      presented_hdr = store_hdr;
    end else begin
      presented_hdr = head_hdr_q;
    end
  end

  // A half that the request does not write carries no data; its slot may hold stale data
  assign presented_halves = presented_hdr.write ? presented_hdr.halves : '0;

  always_comb begin
    xbar_slice_req.hdr = presented_hdr;
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (presented_halves[half]) begin
        xbar_slice_req.data[half*DataWidth+:DataWidth] = presented_wdata[half].data;
        xbar_slice_req.strb[half*StrbWidth+:StrbWidth] = presented_wdata[half].strb;
      end else begin
        xbar_slice_req.data[half*DataWidth+:DataWidth] = '0;
        xbar_slice_req.strb[half*StrbWidth+:StrbWidth] = '0;
      end
    end
  end

  // Keep the presented header for a cycle without issue. The enable is taken from the source
  // alone, not the valid, which is late; a header copied while none is valid is never shown.
  always_ff @(posedge clk) begin
    if (source_q != SourceHead) begin
      head_hdr_q <= presented_hdr;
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

  // Present the read next cycle only if the pointer moves. The header RAM returns the old
  // header for a slot written in the read cycle, so that header is taken from the link's copy
  // of the last pushed header instead.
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

  // Store the headers
  lnd_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(req_hdr_t))
  ) u_hdr_store (
      .clk    (clk),
      .wr_en  (link_queue_push),
      .wr_addr(write_ptr_q.idx),
      .wr_data(link_queue_req.hdr),
      .rd_en  (read_en),
      .rd_addr(read_idx),
      .rd_data(store_hdr)
  );

  // Mark the halves each entry writes, which own a data slot each
  assign push_halves = (link_queue_push && link_queue_req.hdr.write) ?
      link_queue_req.hdr.halves : '0;
  assign commit_halves = slice_xbar_req_commit ? entry_halves_q[commit_ptr_q.idx] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_halves_q <= '0;
    end else if (link_queue_push) begin
      entry_halves_q[write_ptr_q.idx] <= link_queue_req.hdr.write ? link_queue_req.hdr.halves : '0;
    end
  end

  // One data store for each half, so that a write of one half takes one slot
  for (genvar half = 0; half < BeatsPerLine; half++) begin : g_half
    logic reserve;
    data_ptr_t slot_step;
    half_wdata_t arrival_wdata;
    half_wdata_t slot_q[DataDepth];

    // Reserve a slot for a write of this half, free it when the write commits
    assign reserve = link_queue_reserve && link_queue_reserve_halves[half];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_reserved_q[half] <= '0;
      end else if (reserve != commit_halves[half]) begin
        data_reserved_q[half] <= reserve ? data_reserved_q[half] + 1'b1 :
            data_reserved_q[half] - 1'b1;
      end
    end

    assign queue_link_data_space[half] = (data_reserved_q[half] < DataDepthCount);

    // Move the data pointers with the entries that write this half. The issue pointer names
    // the slot of the first such entry at or after the queue's issue pointer.
    assign slot_step = step_data(data_issue_ptr_q[half]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_write_ptr_q[half]  <= '0;
        data_issue_ptr_q[half]  <= '0;
        data_commit_ptr_q[half] <= '0;
      end else begin
        if (push_halves[half]) begin
          data_write_ptr_q[half] <= step_data(data_write_ptr_q[half]);
        end
        if (slice_xbar_req_rewind) begin
          data_issue_ptr_q[half] <= data_commit_ptr_q[half];
        end else if (issue_take && presented_halves[half]) begin
          data_issue_ptr_q[half] <= slot_step;
        end
        if (commit_halves[half]) begin
          data_commit_ptr_q[half] <= step_data(data_commit_ptr_q[half]);
        end
      end
    end

    // Store the write data of this half
    assign arrival_wdata = '{
            data: link_queue_req.data[half*DataWidth+:DataWidth],
            strb: link_queue_req.strb[half*StrbWidth+:StrbWidth]
        };

    always_ff @(posedge clk) begin
      if (push_halves[half]) begin
        slot_q[data_write_ptr_q[half].idx] <= arrival_wdata;
      end
    end

    // Show a held entry's data straight from its slot, which the data issue pointer names. A
    // slot written in the cycle before is already readable, so only an arriving entry needs
    // the link's copy.
    assign presented_wdata[half] = waiting_none ? arrival_wdata :
        slot_q[data_issue_ptr_q[half].idx];
  end

endmodule
