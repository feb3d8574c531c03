// Slice checker

module lnd_slice_chk
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024
) (
    input logic clk,
    input logic rst_n,
    // MSHRs
    input logic [NumMshrs-1:0] mshr_valid,
    input logic [NumMshrs-1:0] mshr_allocating,
    input line_addr_t [NumMshrs-1:0] mshr_line_addr,
    input way_idx_t [NumMshrs-1:0] mshr_way,
    input logic mshr_op_valid,
    input mshr_op_t mshr_op,
    input logic [NumPorts-1:0] mshr_read_ports[NumMshrs],
    // port slot served as a hit at S2
    input logic hit_served_s2,
    input port_idx_t hit_port_s2,
    input line_addr_t hit_line_s2,
    // eviction buffer
    input logic [NumEvict-1:0] evict_live,
    input logic [EvictCountWidth-1:0] evict_free_count,
    input logic [EvictCountWidth-1:0] evict_reserved,
    input logic [NumEvict-1:0] evict_b_done,
    input logic [NumEvict-1:0][LineAddrWidth-1:SliceIdxWidth] evict_key,
    // prefill queue
    input logic pf_pop,
    input logic [1:0] pf_count,
    input logic pf_done_valid,
    // crossbar
    input logic [NumPorts-1:0] req_valid,
    input logic [NumPorts-1:0] req_issue,
    // AXI4 master
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [MemIdWidth-1:0] m_axi_awid,
    input logic [AddrWidth-1:0] m_axi_awaddr,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [DataWidth-1:0] m_axi_wdata,
    input logic [StrbWidth-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [MemIdWidth-1:0] m_axi_arid,
    input logic [AddrWidth-1:0] m_axi_araddr
);

  localparam int SetBits = $clog2(SetsPerSlice);

  logic shared_way;
  logic victim_held;
  logic write_back_open;
  logic hit_reader;

  // Two allocating MSHRs holding one way of one set
  always_comb begin
    shared_way = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      for (int j = i + 1; j < NumMshrs; j++) begin
        if (mshr_valid[i] && mshr_valid[j] && mshr_allocating[i] && mshr_allocating[j] &&
            (mshr_way[i] == mshr_way[j]) &&
            (set_of(
                mshr_line_addr[i], SetBits
            ) == set_of(
                mshr_line_addr[j], SetBits
            ))) begin
          shared_way = 1'b1;
        end
      end
    end
  end

  // At most one live allocation per way
  assert property (@(posedge clk) disable iff (!rst_n) !shared_way)
  else $error("lnd_slice: two MSHRs hold one way");

  // Way of a new allocation held by a live MSHR, whose targets wait for it
  always_comb begin
    victim_held = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (mshr_valid[i] && mshr_allocating[i] && (mshr_way[i] == mshr_op.way) && (set_of(
              mshr_line_addr[i], SetBits
          ) == set_of(
              mshr_op.line_addr, SetBits
          ))) begin
        victim_held = 1'b1;
      end
    end
  end

  // A way whose MSHR still has targets to serve is never taken as a victim
  assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_op_valid && (mshr_op.op == MshrOpAlloc) && mshr_op.allocating) |-> !victim_held)
  else $error("lnd_slice: victim way still held by a live MSHR");

  // Read target of the hit's port in a live MSHR of its line
  always_comb begin
    hit_reader = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (mshr_valid[i] && (mshr_line_addr[i] == hit_line_s2) &&
          mshr_read_ports[i][hit_port_s2]) begin
        hit_reader = 1'b1;
      end
    end
  end

  // A port whose read waits in an MSHR of the line never hits it, or its reads could go backwards
  assert property (@(posedge clk) disable iff (!rst_n) hit_served_s2 |-> !hit_reader)
  else $error("lnd_slice: hit on a line where the same port has a read target in its MSHR");

  // Live eviction entries of the line a fill reads whose write-back has no B yet
  always_comb begin
    write_back_open = 1'b0;
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (evict_live[entry] && !evict_b_done[entry] &&
          (evict_key[entry] == m_axi_araddr[AddrWidth-1:LineOffsetBits+SliceIdxWidth])) begin
        write_back_open = 1'b1;
      end
    end
  end

  // A line whose write-back has no B yet is never read from DRAM
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_arvalid && m_axi_arready) |->
                   !write_back_open)
  else $error("lnd_slice: DRAM read of a line whose write-back has no B yet");

  // Eviction entries are either free or live
  assert property (@(posedge clk) disable iff (!rst_n) (32'(evict_free_count) +
                   32'(evict_reserved) + $countones(
      evict_live
  )) == NumEvict)
  else $error("lnd_slice: eviction free count out of step");

  // The tag pipeline pops only a queued prefill line and reports one line at a time
  assert property (@(posedge clk) disable iff (!rst_n) pf_pop |-> (pf_count != '0))
  else $error("lnd_slice: prefill queue popped while empty");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pf_done_valid))
  else $error("lnd_slice: prefill done unknown");

  // Issue only from a queue with an entry
  assert property (@(posedge clk) disable iff (!rst_n) (req_issue & ~req_valid) == '0)
  else $error("lnd_slice: issue from an empty queue");

  // AXI4 master channels hold until accepted
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_awvalid && !m_axi_awready) |=>
      (m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  )))
  else $error("lnd_slice: AW changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_wvalid && !m_axi_wready) |=>
      (m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  )))
  else $error("lnd_slice: W changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_arvalid && !m_axi_arready) |=>
      (m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  )))
  else $error("lnd_slice: AR changed before it was accepted");

endmodule
