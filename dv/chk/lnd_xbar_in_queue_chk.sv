// Crossbar input queue checker

module lnd_xbar_in_queue_chk
  import lnd_pkg::*;
#(
    parameter int Depth = 16,
    parameter int DataDepth = 4,
    localparam int IdxWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountWidth = $clog2(Depth + 1),
    localparam int DataIdxWidth = (DataDepth > 1) ? $clog2(DataDepth) : 1,
    localparam int DataCountWidth = $clog2(DataDepth + 1)
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             link_queue_reserve,
    input logic                                             queue_link_space,
    input logic                                             link_queue_push,
    input line_req_t                                        link_queue_req,
    input logic                                             xbar_slice_req_valid,
    input line_req_t                                        xbar_slice_req,
    input logic                                             slice_xbar_req_issue,
    input logic                                             slice_xbar_req_commit,
    input logic                                             slice_xbar_req_rewind,
    input logic                                             write_phase,
    input logic      [    IdxWidth-1:0]                     write_idx,
    input logic                                             issue_phase,
    input logic      [    IdxWidth-1:0]                     issue_idx,
    input logic                                             commit_phase,
    input logic      [    IdxWidth-1:0]                     commit_idx,
    input logic      [  CountWidth-1:0]                     reserved,
    // write data slots, one store for each half
    input logic      [BeatsPerLine-1:0]                     link_queue_reserve_halves,
    input logic      [BeatsPerLine-1:0]                     queue_link_data_space,
    input logic      [BeatsPerLine-1:0]                     push_halves,
    input logic      [       Depth-1:0][  BeatsPerLine-1:0] entry_halves,
    input logic      [BeatsPerLine-1:0][    DataIdxWidth:0] data_write_ptr,
    input logic      [BeatsPerLine-1:0][    DataIdxWidth:0] data_issue_ptr,
    input logic      [BeatsPerLine-1:0][    DataIdxWidth:0] data_commit_ptr,
    input logic      [BeatsPerLine-1:0][DataCountWidth-1:0] data_reserved
);

  localparam logic [CountWidth:0] DepthCount = (CountWidth + 1)'(Depth);

  localparam logic [DataCountWidth:0] DataDepthCount = (DataCountWidth + 1)'(DataDepth);

  logic [CountWidth:0] held;
  logic [CountWidth:0] issued;

  // Entries between two pointers
  function automatic logic [CountWidth:0] span(logic from_phase, logic [IdxWidth-1:0] from_idx,
                                               logic to_phase, logic [IdxWidth-1:0] to_idx);
    if (from_phase == to_phase) begin
      return (CountWidth + 1)'(to_idx) - (CountWidth + 1)'(from_idx);
    end
    return DepthCount - (CountWidth + 1)'(from_idx) + (CountWidth + 1)'(to_idx);
  endfunction

  // Slots between two data pointers, each {phase, index}
  function automatic logic [DataCountWidth:0] data_span(logic [DataIdxWidth:0] from_ptr,
                                                        logic [DataIdxWidth:0] to_ptr);
    if (from_ptr[DataIdxWidth] == to_ptr[DataIdxWidth]) begin
      return (DataCountWidth + 1)'(to_ptr[DataIdxWidth-1:0]) -
          (DataCountWidth + 1)'(from_ptr[DataIdxWidth-1:0]);
    end
    return DataDepthCount - (DataCountWidth + 1)'(from_ptr[DataIdxWidth-1:0]) +
        (DataCountWidth + 1)'(to_ptr[DataIdxWidth-1:0]);
  endfunction

  assign held   = span(commit_phase, commit_idx, write_phase, write_idx);
  assign issued = span(commit_phase, commit_idx, issue_phase, issue_idx);

  // Pointers stay in order and in range
  assert property (@(posedge clk) disable iff (!rst_n) held <= DepthCount)
  else $error("lnd_xbar_in_queue: more entries held than the depth");
  assert property (@(posedge clk) disable iff (!rst_n) issued <= held)
  else $error("lnd_xbar_in_queue: issue pointer beyond the write pointer");

  // Link reservations cover every held entry and the flit in the link register
  assert property (@(posedge clk) disable iff (!rst_n)
      (CountWidth + 1)'(reserved) == held + (CountWidth + 1)'(link_queue_push))
  else $error("lnd_xbar_in_queue: reservations differ from held and arriving entries");
  assert property (@(posedge clk) disable iff (!rst_n) link_queue_reserve |-> queue_link_space)
  else $error("lnd_xbar_in_queue: reservation without space");

  // No overflow
  assert property (@(posedge clk) disable iff (!rst_n) link_queue_push |-> held < DepthCount)
  else $error("lnd_xbar_in_queue: push into a full queue");

  // Issue only a presented entry; commit and rewind only issued ones
  assert property (@(posedge clk) disable iff (!rst_n) slice_xbar_req_issue |-> xbar_slice_req_valid)
  else $error("lnd_xbar_in_queue: issue without a valid entry");
  assert property (@(posedge clk) disable iff (!rst_n) slice_xbar_req_commit |-> issued != '0)
  else $error("lnd_xbar_in_queue: commit without an issued entry");
  assert property (@(posedge clk) disable iff (!rst_n) slice_xbar_req_rewind |-> issued != '0)
  else $error("lnd_xbar_in_queue: rewind without an issued entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slice_xbar_req_commit && slice_xbar_req_rewind))
  else $error("lnd_xbar_in_queue: commit and rewind in one cycle");

  // A presented entry stays until it is issued or the queue rewinds
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_slice_req_valid && !slice_xbar_req_issue && !slice_xbar_req_rewind
      |=> xbar_slice_req_valid && $stable(
      xbar_slice_req
  ))
  else $error("lnd_xbar_in_queue: presented entry changed before issue");

  // Each held write owns one slot for each half it writes, and reads own none
  for (genvar half = 0; half < BeatsPerLine; half++) begin : g_half
    logic [DataCountWidth:0] data_held;
    logic [DataCountWidth:0] data_issued;
    logic [CountWidth:0] writes_held;
    logic [CountWidth:0] writes_issued;

    assign data_held   = data_span(data_commit_ptr[half], data_write_ptr[half]);
    assign data_issued = data_span(data_commit_ptr[half], data_issue_ptr[half]);

    // Count the entries that write this half among the held and the issued ones
    always_comb begin
      writes_held   = '0;
      writes_issued = '0;
      for (int offset = 0; offset < Depth; offset++) begin
        automatic int entry = (int'(commit_idx) + offset) % Depth;
        if ((CountWidth + 1)'(offset) < held && entry_halves[entry][half]) begin
          writes_held = writes_held + 1'b1;
        end
        if ((CountWidth + 1)'(offset) < issued && entry_halves[entry][half]) begin
          writes_issued = writes_issued + 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) data_held <= DataDepthCount)
    else $error("lnd_xbar_in_queue: more data slots of half %0d held than the depth", half);
    assert property (@(posedge clk) disable iff (!rst_n)
        (CountWidth + 1)'(data_held) == writes_held)
    else $error("lnd_xbar_in_queue: data slots of half %0d differ from the writes held", half);
    assert property (@(posedge clk) disable iff (!rst_n)
        (CountWidth + 1)'(data_issued) == writes_issued)
    else $error("lnd_xbar_in_queue: data issue pointer of half %0d out of step", half);

    // Reservations cover every held write and a write in the link register
    assert property (@(posedge clk) disable iff (!rst_n)
        (DataCountWidth + 1)'(data_reserved[half]) ==
        data_held + (DataCountWidth + 1)'(push_halves[half]))
    else $error("lnd_xbar_in_queue: data reservations of half %0d differ from the writes", half);
    assert property (@(posedge clk) disable iff (!rst_n)
        link_queue_reserve && link_queue_reserve_halves[half] |-> queue_link_data_space[half])
    else $error("lnd_xbar_in_queue: write of half %0d reserved without a data slot", half);
    assert property (@(posedge clk) disable iff (!rst_n)
        push_halves[half] |-> data_held < DataDepthCount)
    else $error("lnd_xbar_in_queue: write of half %0d pushed with every slot held", half);

    // A presented request carries data only in the halves it writes
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_slice_req_valid && !(xbar_slice_req.hdr.write && xbar_slice_req.hdr.halves[half]) |->
        xbar_slice_req.data[half*DataWidth+:DataWidth] == '0 &&
        xbar_slice_req.strb[half*StrbWidth+:StrbWidth] == '0)
    else $error("lnd_xbar_in_queue: presented request carries data in half %0d", half);

    // A rewind also returns the data issue pointer to the oldest slot
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_xbar_req_rewind |=> data_issue_ptr[half] == data_commit_ptr[half])
    else $error("lnd_xbar_in_queue: rewind did not return the data of half %0d", half);
  end

  // Reference queue of the pushed requests; the issue position returns to the oldest on a
  // rewind, and a commit removes the oldest
  line_req_t model_q[$];
  int unsigned model_issued;
  logic model_waiting;
  line_req_t model_next;

  // A half that the request does not write carries no data
  function automatic line_req_t shown(line_req_t req);
    line_req_t result;
    result = req;
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (!(req.hdr.write && req.hdr.halves[half])) begin
        result.data[half*DataWidth+:DataWidth] = '0;
        result.strb[half*StrbWidth+:StrbWidth] = '0;
      end
    end
    return result;
  endfunction

  always_comb begin
    model_waiting = model_issued < model_q.size();
    model_next = shown(model_waiting ? model_q[model_issued] : link_queue_req);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      model_issued <= 0;
    end else begin
      if (slice_xbar_req_rewind) begin
        model_issued <= 0;
      end else if (slice_xbar_req_issue && xbar_slice_req_valid) begin
        model_issued <= model_issued + 1 - 32'(slice_xbar_req_commit);
      end else if (slice_xbar_req_commit) begin
        model_issued <= model_issued - 1;
      end
      if (slice_xbar_req_commit && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (link_queue_push) begin
        model_q.push_back(link_queue_req);
      end
    end
  end

  // Every pushed request is presented whole, in push order, until the slice commits it. Bytes
  // without strobe may be unknown, so the compare takes them as they are.
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_slice_req_valid |-> (model_waiting || link_queue_push) && xbar_slice_req === model_next)
  else $error("lnd_xbar_in_queue: presented request differs from the next one due");
  assert property (@(posedge clk) disable iff (!rst_n) model_waiting |-> xbar_slice_req_valid)
  else $error("lnd_xbar_in_queue: a held request that is not issued is not presented");

  // After a rewind the oldest held entry is presented
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_xbar_req_rewind |=> issue_phase == commit_phase && issue_idx == commit_idx)
  else $error("lnd_xbar_in_queue: rewind did not return to the oldest entry");

endmodule
