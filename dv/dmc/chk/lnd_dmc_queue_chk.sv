// Channel queue checker

module lnd_dmc_queue_chk
  import lnd_dmc_pkg::*;
#(
    parameter int ChannelIndex = 0
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  disp_queue_rd_valid,
    input logic                                                  queue_disp_rd_ready,
    input logic                                                  disp_queue_wr_valid,
    input logic                                                  queue_disp_wr_ready,
    input logic       [ ReadQueueDepth-1:0]                      rd_alloc_vec,
    input logic       [WriteQueueDepth-1:0]                      wr_alloc_vec,
    input logic       [WriteQueueDepth-1:0]                      wr_busy,
    input q_view_t    [ ReadQueueDepth-1:0]                      queue_sched_rd_view,
    input q_view_t    [WriteQueueDepth-1:0]                      queue_sched_wr_view,
    input logic       [ ReadQueueDepth-1:0][ ReadQueueDepth-1:0] queue_sched_rd_older,
    input logic       [WriteQueueDepth-1:0][WriteQueueDepth-1:0] queue_sched_wr_older,
    input logic       [     ReadIdxWidth:0]                      queue_sched_rd_count,
    input logic       [    WriteIdxWidth:0]                      queue_sched_wr_count,
    input logic                                                  queue_seq_empty,
    input logic                                                  sched_queue_issue_valid,
    input q_issue_t                                              sched_queue_issue,
    input logic                                                  dfi_queue_wdb_rd_en,
    input write_idx_t                                            dfi_queue_wdb_rd_index,
    input logic                                                  dfi_queue_wdb_release_valid,
    input write_idx_t                                            dfi_queue_wdb_release_index
);

  // Loop bounds set at run time, which keeps the loops rolled up in Verilator's build
  int rd_depth;
  int wr_depth;

  initial begin
    rd_depth = ReadQueueDepth;
    wr_depth = WriteQueueDepth;
  end

  // Allocation order of every entry, numbered here and not taken from the queue
  longint unsigned rd_seq_q[ReadQueueDepth];
  longint unsigned wr_seq_q[WriteQueueDepth];
  longint unsigned next_seq_q;

  logic rd_alloc;
  logic wr_alloc;
  logic issue_rd;
  logic issue_wr;
  logic issue_known;
  logic issue_ready;
  logic issue_hazard_free;
  logic issue_half_ok;
  logic counts_ok;
  logic empty_ok;
  logic order_ok;
  logic ready_ok;
  logic urgent_ok;
  logic alloc_free;
  logic release_ok;
  logic wdb_read_ok;
  int rd_valid_count;
  int wr_valid_count;

  assign rd_alloc = disp_queue_rd_valid && queue_disp_rd_ready;
  assign wr_alloc = disp_queue_wr_valid && queue_disp_wr_ready;
  assign issue_rd = sched_queue_issue_valid && !sched_queue_issue.write;
  assign issue_wr = sched_queue_issue_valid && sched_queue_issue.write;

  // Number the new entries, a write ahead of a read of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= 1;
    end else begin
      for (int entry = 0; entry < wr_depth; entry++) begin
        if (wr_alloc && wr_alloc_vec[entry]) begin
          wr_seq_q[entry] <= next_seq_q;
        end
      end
      for (int entry = 0; entry < rd_depth; entry++) begin
        if (rd_alloc && rd_alloc_vec[entry]) begin
          rd_seq_q[entry] <= next_seq_q + longint'(wr_alloc);
        end
      end
      next_seq_q <= next_seq_q + longint'(wr_alloc) + longint'(rd_alloc);
    end
  end

  // Does an older queued entry still forbid this one
  function automatic logic rd_after_write(int entry);
    for (int other = 0; other < wr_depth; other++) begin
      if (queue_sched_wr_view[other].valid &&
          queue_sched_wr_view[other].loc == queue_sched_rd_view[entry].loc &&
          wr_seq_q[other] < rd_seq_q[entry]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic rd_after_id(int entry);
    for (int other = 0; other < rd_depth; other++) begin
      if (queue_sched_rd_view[other].valid &&
          queue_sched_rd_view[other].port == queue_sched_rd_view[entry].port &&
          queue_sched_rd_view[other].id == queue_sched_rd_view[entry].id &&
          rd_seq_q[other] < rd_seq_q[entry]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic wr_blocked(int entry);
    for (int other = 0; other < wr_depth; other++) begin
      if (queue_sched_wr_view[other].valid &&
          queue_sched_wr_view[other].loc == queue_sched_wr_view[entry].loc &&
          wr_seq_q[other] < wr_seq_q[entry]) begin
        return 1'b1;
      end
    end
    for (int other = 0; other < rd_depth; other++) begin
      if (queue_sched_rd_view[other].valid &&
          queue_sched_rd_view[other].loc == queue_sched_wr_view[entry].loc &&
          rd_seq_q[other] < wr_seq_q[entry]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A write is urgent exactly while a younger queued read of its line waits
  function automatic logic wr_waited_on(int entry);
    for (int other = 0; other < rd_depth; other++) begin
      if (queue_sched_rd_view[other].valid &&
          queue_sched_rd_view[other].loc == queue_sched_wr_view[entry].loc &&
          wr_seq_q[entry] < rd_seq_q[other]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Cycle checks on the view
  always_comb begin
    rd_valid_count = 0;
    wr_valid_count = 0;
    ready_ok = 1'b1;
    urgent_ok = 1'b1;
    order_ok = 1'b1;
    for (int entry = 0; entry < rd_depth; entry++) begin
      if (queue_sched_rd_view[entry].valid) begin
        rd_valid_count++;
        ready_ok &= queue_sched_rd_view[entry].ready == !(rd_after_write(
            entry
        ) || rd_after_id(
            entry
        ));
        for (int other = 0; other < rd_depth; other++) begin
          if (other != entry && queue_sched_rd_view[other].valid) begin
            order_ok &= queue_sched_rd_older[entry][other] == (rd_seq_q[other] < rd_seq_q[entry]);
          end else begin
            order_ok &= !queue_sched_rd_older[entry][other];
          end
        end
      end else begin
        ready_ok &= !queue_sched_rd_view[entry].ready;
        order_ok &= queue_sched_rd_older[entry] == '0;
      end
    end
    for (int entry = 0; entry < wr_depth; entry++) begin
      if (queue_sched_wr_view[entry].valid) begin
        wr_valid_count++;
        ready_ok &= queue_sched_wr_view[entry].ready == !wr_blocked(entry);
        urgent_ok &= queue_sched_wr_view[entry].urgent == wr_waited_on(entry);
        for (int other = 0; other < wr_depth; other++) begin
          if (other != entry && queue_sched_wr_view[other].valid) begin
            order_ok &= queue_sched_wr_older[entry][other] == (wr_seq_q[other] < wr_seq_q[entry]);
          end else begin
            order_ok &= !queue_sched_wr_older[entry][other];
          end
        end
      end else begin
        ready_ok &= !queue_sched_wr_view[entry].ready;
        order_ok &= queue_sched_wr_older[entry] == '0;
        urgent_ok &= !queue_sched_wr_view[entry].urgent;
      end
    end
    counts_ok = (int'(queue_sched_rd_count) == rd_valid_count) &&
        (int'(queue_sched_wr_count) == wr_valid_count);
    empty_ok = queue_seq_empty == ((rd_valid_count == 0) && !(|wr_busy));
  end

  // Checks of the issue report
  always_comb begin
    issue_known = 1'b1;
    issue_ready = 1'b1;
    issue_hazard_free = 1'b1;
    issue_half_ok = 1'b1;
    if (issue_rd) begin
      issue_known = queue_sched_rd_view[sched_queue_issue.index].valid && sched_queue_issue.last;
      issue_hazard_free = !rd_after_id(int'(sched_queue_issue.index));
    end
    if (issue_wr) begin
      issue_known = queue_sched_wr_view[sched_queue_issue.index].valid;
      issue_ready = queue_sched_wr_view[sched_queue_issue.index].ready;
      issue_hazard_free = !wr_blocked(int'(sched_queue_issue.index));
      if (!sched_queue_issue.last) begin
        issue_half_ok =
            queue_sched_wr_view[sched_queue_issue.index].halves[sched_queue_issue.half] !=
            HalfNone &&
            queue_sched_wr_view[sched_queue_issue.index].halves[!sched_queue_issue.half] !=
            HalfNone;
      end
    end
  end

  // Allocation and buffer slots
  always_comb begin
    alloc_free = 1'b1;
    for (int entry = 0; entry < rd_depth; entry++) begin
      if (rd_alloc && rd_alloc_vec[entry]) begin
        alloc_free &= !queue_sched_rd_view[entry].valid;
      end
    end
    for (int entry = 0; entry < wr_depth; entry++) begin
      if (wr_alloc && wr_alloc_vec[entry]) begin
        alloc_free &= !wr_busy[entry];
      end
    end
    release_ok = !dfi_queue_wdb_release_valid ||
        (wr_busy[dfi_queue_wdb_release_index] &&
         !queue_sched_wr_view[dfi_queue_wdb_release_index].valid);
    wdb_read_ok = !dfi_queue_wdb_rd_en || wr_busy[dfi_queue_wdb_rd_index];
  end

  // Allocation goes to a free entry, one entry each
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free)
  else $error("lnd_dmc_queue %0d: allocation into a taken entry", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc |-> $onehot(rd_alloc_vec))
  else $error("lnd_dmc_queue %0d: read allocation not to one entry", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc |-> $onehot(wr_alloc_vec))
  else $error("lnd_dmc_queue %0d: write allocation not to one entry", ChannelIndex);

  // One queued entry per issue report, never a write that waits. A read may leave unready as a
  // drop, so RD commands are held to the ready bit by the command checker, which sees the kind
  assert property (@(posedge clk) disable iff (!rst_n) issue_known)
  else $error("lnd_dmc_queue %0d: issue of an entry that is not queued", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) issue_ready)
  else $error("lnd_dmc_queue %0d: write issued while not ready", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) issue_half_ok)
  else $error("lnd_dmc_queue %0d: write half issued twice or last half not marked", ChannelIndex);

  // Hazards never passed: a write after an older entry of its line, a read or drop after an
  // older read of its port and ID
  assert property (@(posedge clk) disable iff (!rst_n) issue_hazard_free)
  else $error("lnd_dmc_queue %0d: issue passes an older entry it must follow", ChannelIndex);

  // View against the allocation order
  assert property (@(posedge clk) disable iff (!rst_n) ready_ok)
  else $error("lnd_dmc_queue %0d: ready bit disagrees with the queued entries", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) urgent_ok)
  else $error("lnd_dmc_queue %0d: urgent bit disagrees with the waiting reads", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("lnd_dmc_queue %0d: age matrix disagrees with the allocation order", ChannelIndex);

  // Counts within their limits and equal to the queued entries
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok)
  else $error("lnd_dmc_queue %0d: count differs from the queued entries", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_sched_rd_count <= (ReadIdxWidth + 1)'(ReadQueueDepth) &&
                   queue_sched_wr_count <= (WriteIdxWidth + 1)'(WriteQueueDepth))
  else $error("lnd_dmc_queue %0d: count above the queue depth", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) empty_ok)
  else $error("lnd_dmc_queue %0d: empty flag wrong", ChannelIndex);

  // Allocation ready only with a free entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   queue_disp_rd_ready |-> rd_valid_count < ReadQueueDepth)
  else $error("lnd_dmc_queue %0d: read ready with the queue full", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) queue_disp_wr_ready |-> !(&wr_busy))
  else $error("lnd_dmc_queue %0d: write ready with every slot taken", ChannelIndex);

  // Write data buffer slots are read and released only while held
  assert property (@(posedge clk) disable iff (!rst_n) release_ok)
  else $error("lnd_dmc_queue %0d: release of a slot not held by an issued write", ChannelIndex);
  assert property (@(posedge clk) disable iff (!rst_n) wdb_read_ok)
  else $error("lnd_dmc_queue %0d: write data read from a free slot", ChannelIndex);

endmodule
