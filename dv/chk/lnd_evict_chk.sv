// Eviction buffer checker

module lnd_evict_chk
  import lnd_pkg::*;
#(
    parameter int SliceIndex = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    // ports
    input logic         [  EvictIdxWidth:0] evict_tag_free_count,
    input logic                             tag_evict_alloc_valid_s2,
    // Only the line address of an allocation is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input evict_alloc_t                     tag_evict_alloc_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [EvictIdxWidth-1:0] evict_tag_alloc_idx_s2,
    input logic         [  EvictIdxWidth:0] tag_evict_reserve_s2,
    input logic                             tag_evict_out_alloc_valid,
    input line_addr_t                       tag_evict_out_alloc_line,
    input logic         [EvictIdxWidth-1:0] evict_tag_out_alloc_idx,
    input logic         [  EvictIdxWidth:0] reserved_q,
    input logic                             tag_evict_data_valid_s6,
    input logic         [EvictIdxWidth-1:0] tag_evict_data_idx_s6,
    input line_data_t                       tag_evict_data_s6,
    input line_strb_t                       data_strb,
    input logic                             evict_tag_retire_valid,
    input logic         [EvictIdxWidth-1:0] evict_tag_retire_idx,
    input logic         [     NumEvict-1:0] evict_live,
    input logic                             mshr_evict_pin_valid,
    input logic         [EvictIdxWidth-1:0] mshr_evict_pin_idx,
    input logic                             mshr_evict_copy_valid,
    input logic         [EvictIdxWidth-1:0] mshr_evict_copy_idx,
    input logic                             copy_read,
    input logic         [EvictIdxWidth-1:0] copy_read_idx,
    input logic                             evict_mshr_copy_valid,
    input line_data_t                       evict_mshr_copy_data,
    input logic                             m_axi_awvalid,
    input logic                             m_axi_awready,
    input logic         [   MemIdWidth-1:0] m_axi_awid,
    input logic         [    AddrWidth-1:0] m_axi_awaddr,
    input logic         [              7:0] m_axi_awlen,
    input logic         [              2:0] m_axi_awsize,
    input logic         [              1:0] m_axi_awburst,
    input logic         [              3:0] m_axi_awcache,
    input logic         [              2:0] m_axi_awprot,
    input logic                             m_axi_wvalid,
    input logic                             m_axi_wready,
    input logic         [    DataWidth-1:0] m_axi_wdata,
    input logic         [    StrbWidth-1:0] m_axi_wstrb,
    input logic                             m_axi_wlast,
    input logic                             m_axi_bready,
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic         [   MemIdWidth-1:0] m_axi_arid,
    input logic         [    AddrWidth-1:0] m_axi_araddr,
    input logic         [              7:0] m_axi_arlen,
    input logic         [              2:0] m_axi_arsize,
    input logic         [              1:0] m_axi_arburst,
    input logic         [              3:0] m_axi_arcache,
    input logic         [              2:0] m_axi_arprot,
    input logic                             m_axi_rready,
    // internal state
    input logic         [     NumEvict-1:0] live_q,
    input logic         [     NumEvict-1:0] partial_q,
    input logic         [     NumEvict-1:0] has_data_q,
    input logic         [     NumEvict-1:0] b_done_q,
    input logic         [     NumEvict-1:0] pinned_q,
    input logic         [     NumEvict-1:0] copy_pending_q,
    input logic         [     NumEvict-1:0] aw_loaded_q,
    input logic         [     NumEvict-1:0] order_wait_q,
    input logic         [     NumEvict-1:0] aw_ready_q,
    input logic         [     NumEvict-1:0] lookup_match,
    input logic                             b_valid_q,
    input logic         [     NumEvict-1:0] b_target,
    input logic         [EvictIdxWidth-1:0] aw_entry_q
);

  localparam logic [7:0] MemBurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] MemBurstSize = 3'($clog2(StrbWidth));
  localparam logic [3:0] MemCache = 4'b0011;

  typedef logic [MemIdWidth-1:0] mem_id_t;

  function automatic mem_id_t line_hash(line_addr_t line_addr);
    mem_id_t folded;
    folded = '0;
    for (int chunk = 0; chunk < LineAddrWidth; chunk += MemIdWidth) begin
      folded ^= mem_id_t'(line_addr >> chunk);
    end
    return folded;
  endfunction

  logic                       aw_fire;
  logic                       w_fire;
  logic                       w_beat_q;

  // Shadow of allocation order, kept apart from the design's own chaining
  int unsigned                alloc_seq_q;
  int unsigned                entry_seq_q      [NumEvict];
  line_addr_t                 entry_line_q     [NumEvict];
  logic        [NumEvict-1:0] entry_live_q;
  logic        [NumEvict-1:0] entry_aw_done_q;
  logic        [NumEvict-1:0] entry_data_in_q;
  logic                       older_aw_pending;
  line_addr_t                 aw_line;
  line_data_t                 entry_data_q     [NumEvict];
  line_data_t                 copy_expect_q;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign aw_line = m_axi_awaddr[AddrWidth-1:LineOffsetBits];

  // Shadow of each entry's line data, and the data a copy read should return
  always_ff @(posedge clk) begin
    if (tag_evict_data_valid_s6) begin
      for (int b = 0; b < LineBytes; b++) begin
        if (data_strb[b]) begin
          entry_data_q[tag_evict_data_idx_s6][b*8+:8] <= tag_evict_data_s6[b*8+:8];
        end
      end
    end
    if (copy_read) begin
      copy_expect_q <= entry_data_q[copy_read_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq_q     <= 0;
      entry_live_q    <= '0;
      entry_aw_done_q <= '0;
      entry_data_in_q <= '0;
      w_beat_q        <= 1'b0;
    end else begin
      if (w_fire) begin
        w_beat_q <= !w_beat_q;
      end
      if (evict_tag_retire_valid) begin
        entry_live_q[evict_tag_retire_idx] <= 1'b0;
      end
      if (aw_fire) begin
        entry_aw_done_q[aw_entry_q] <= 1'b1;
      end
      if (tag_evict_data_valid_s6) begin
        entry_data_in_q[tag_evict_data_idx_s6] <= 1'b1;
      end
      if (tag_evict_alloc_valid_s2) begin
        entry_live_q[evict_tag_alloc_idx_s2] <= 1'b1;
        entry_aw_done_q[evict_tag_alloc_idx_s2] <= 1'b0;
        entry_data_in_q[evict_tag_alloc_idx_s2] <= 1'b0;
        entry_seq_q[evict_tag_alloc_idx_s2] <= alloc_seq_q;
        entry_line_q[evict_tag_alloc_idx_s2] <= tag_evict_alloc_s2.line_addr;
      end
      if (tag_evict_out_alloc_valid) begin
        entry_live_q[evict_tag_out_alloc_idx] <= 1'b1;
        entry_aw_done_q[evict_tag_out_alloc_idx] <= 1'b0;
        entry_data_in_q[evict_tag_out_alloc_idx] <= 1'b0;
        entry_seq_q[evict_tag_out_alloc_idx] <= alloc_seq_q;
        entry_line_q[evict_tag_out_alloc_idx] <= tag_evict_out_alloc_line;
      end
      if (tag_evict_alloc_valid_s2 || tag_evict_out_alloc_valid) begin
        alloc_seq_q <= alloc_seq_q + 1;
      end
    end
  end

  always_comb begin
    older_aw_pending = 1'b0;
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (entry_live_q[entry] && !entry_aw_done_q[entry]
          && (entry_line_q[entry] == entry_line_q[aw_entry_q])
          && (entry_seq_q[entry] < entry_seq_q[aw_entry_q])) begin
        older_aw_pending = 1'b1;
      end
    end
  end

  // Outputs quiet in reset. The first edge is skipped, because a reset that is
  // low from time zero has no falling edge.
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
                   && !m_axi_bready && !m_axi_rready)
  else $error("lnd_evict: valid or ready high in reset");

  // AW channel
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid)
  else $error("lnd_evict: AWVALID dropped before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else $error("lnd_evict: AW payload changed before AWREADY");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   m_axi_awlen == MemBurstLen && m_axi_awsize == MemBurstSize
                   && m_axi_awburst == BurstIncr && m_axi_awcache == MemCache
                   && m_axi_awprot == '0 && m_axi_awaddr[LineOffsetBits-1:0] == '0)
  else $error("lnd_evict: AW burst is not one aligned line");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid == line_hash(
      aw_line
  ) && slice_of(
      aw_line
  ) == slice_idx_t'(SliceIndex))
  else $error("lnd_evict: AWID is not the line hash, or the line is another slice's");

  // Same-line write-backs leave in allocation order
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |->
                   entry_live_q[aw_entry_q] && entry_line_q[aw_entry_q] == aw_line)
  else $error("lnd_evict: AW for a line that its entry does not hold");
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !older_aw_pending)
  else $error("lnd_evict: AW sent while an older entry of the line has not sent AW");

  // W channel
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid)
  else $error("lnd_evict: WVALID dropped before WREADY");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("lnd_evict: W payload changed before WREADY");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == w_beat_q)
  else $error("lnd_evict: WLAST not on the second beat");

  // AR channel
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid)
  else $error("lnd_evict: ARVALID dropped before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      }
  ))
  else $error("lnd_evict: AR payload changed before ARREADY");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   m_axi_arlen == MemBurstLen && m_axi_arsize == MemBurstSize
                   && m_axi_arburst == BurstIncr && m_axi_arcache == MemCache
                   && m_axi_arprot == '0 && m_axi_araddr[LineOffsetBits-1:0] == '0
                   && int'(m_axi_arid) < NumMshrs)
  else $error("lnd_evict: AR burst is not one aligned line of an MSHR");

  // Allocation and free count
  assert property (@(posedge clk) disable iff (!rst_n) tag_evict_alloc_valid_s2 |->
                   !live_q[evict_tag_alloc_idx_s2] && evict_tag_free_count != '0)
  else $error("lnd_evict: allocation of a live entry");
  assert property (@(posedge clk) disable iff (!rst_n) tag_evict_alloc_valid_s2 |-> slice_of(
      tag_evict_alloc_s2.line_addr
  ) == slice_idx_t'(SliceIndex))
  else $error("lnd_evict: allocation for another slice's line");
  assert property (@(posedge clk) disable iff (!rst_n) int'(evict_tag_free_count) +
                   int'(reserved_q) + $countones(
      live_q
  ) == NumEvict)
  else $error("lnd_evict: free and reserved counts differ from the live entries");

  // Reservations come out of the free entries, and each read-out takes a reserved one
  assert property (@(posedge clk) disable iff (!rst_n) int'(tag_evict_reserve_s2) +
                   int'(tag_evict_alloc_valid_s2) <= int'(evict_tag_free_count))
  else $error("lnd_evict: more entries reserved and allocated than are free");
  assert property (@(posedge clk) disable iff (!rst_n) tag_evict_out_alloc_valid |->
                   !live_q[evict_tag_out_alloc_idx] && reserved_q != '0)
  else $error("lnd_evict: read-out allocation of a live entry or without a reservation");
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tag_evict_out_alloc_valid && tag_evict_alloc_valid_s2) |->
                   evict_tag_out_alloc_idx != evict_tag_alloc_idx_s2)
  else $error("lnd_evict: read-out and S2 allocations of one entry");
  assert property (@(posedge clk) disable iff (!rst_n) tag_evict_out_alloc_valid |-> slice_of(
      tag_evict_out_alloc_line
  ) == slice_idx_t'(SliceIndex))
  else $error("lnd_evict: read-out allocation for another slice's line");

  // An entry sends AW only once its line data is in, by the checker's own record
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> entry_data_in_q[aw_entry_q])
  else $error("lnd_evict: AW of an entry whose line data is not in");
  assert property (@(posedge clk) disable iff (!rst_n) evict_live == entry_live_q)
  else $error("lnd_evict: live entries differ from allocations less retirements");

  // Data, pin and copy
  assert property (@(posedge clk) disable iff (!rst_n) tag_evict_data_valid_s6 |->
                   live_q[tag_evict_data_idx_s6] && !has_data_q[tag_evict_data_idx_s6])
  else $error("lnd_evict: line data for a free entry or one that has its data");
  assert property (@(posedge clk) disable iff (!rst_n) mshr_evict_pin_valid |->
                   live_q[mshr_evict_pin_idx] && !partial_q[mshr_evict_pin_idx]
                   && !pinned_q[mshr_evict_pin_idx])
  else $error("lnd_evict: pin of a free, partial or pinned entry");
  assert property (@(posedge clk) disable iff (!rst_n) mshr_evict_copy_valid |->
                   (pinned_q[mshr_evict_copy_idx] || (mshr_evict_pin_valid
                   && mshr_evict_pin_idx == mshr_evict_copy_idx))
                   && !copy_pending_q[mshr_evict_copy_idx])
  else $error("lnd_evict: copy from an entry that is not pinned");

  // A copy returns the line data of the entry it read
  assert property (@(posedge clk) disable iff (!rst_n) copy_read |->
                   (live_q[copy_read_idx] && has_data_q[copy_read_idx]
                   && !partial_q[copy_read_idx]))
  else $error("lnd_evict: copy read of an entry without its full line");
  assert property (@(posedge clk) disable iff (!rst_n) evict_mshr_copy_valid |->
                   evict_mshr_copy_data == copy_expect_q)
  else $error("lnd_evict: copy data differ from the entry's line");

  // Retirement
  assert property (@(posedge clk) disable iff (!rst_n) evict_tag_retire_valid |->
                   live_q[evict_tag_retire_idx] && b_done_q[evict_tag_retire_idx]
                   && !pinned_q[evict_tag_retire_idx])
  else $error("lnd_evict: retirement of an entry pinned or without its B");
  assert property (@(posedge clk) disable iff (!rst_n) evict_tag_retire_valid |->
                   !copy_pending_q[evict_tag_retire_idx])
  else $error("lnd_evict: retirement of an entry with a copy pending");
  assert property (@(posedge clk) disable iff (!rst_n) evict_tag_retire_valid |->
                   !(mshr_evict_pin_valid && mshr_evict_pin_idx == evict_tag_retire_idx))
  else $error("lnd_evict: pin of an entry that retires in the same cycle");

  // AW readiness, registered from the next state, matches the entry flags
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_ready_q == (live_q & has_data_q & ~aw_loaded_q & ~order_wait_q))
  else $error("lnd_evict: AW readiness differs from the entry flags");

  // Lookup and B matching
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_match))
  else $error("lnd_evict: several youngest entries of one line");
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_q |-> $onehot(b_target))
  else $error("lnd_evict: B matches no pending write-back");

  // An entry matched by the lookup does not retire in the cycle of the match or the next one, so
  // the tag pipeline need not look at retirements at S1 or S2
  logic [NumEvict-1:0] retire_vec;
  assign retire_vec = evict_tag_retire_valid ? (NumEvict'(1) << evict_tag_retire_idx) : '0;

  assert property (@(posedge clk) disable iff (!rst_n) (retire_vec & (lookup_match | $past(
      lookup_match
  ))) == '0)
  else $error("lnd_evict: retirement of an entry the lookup matched in this or the last cycle");

endmodule
