// Eviction buffer hazard proof harness

module lnd_evict_formal
  import lnd_pkg::*;
(
    input logic                           clk,
    // allocation at S2 and line data at S6
    input logic                           alloc_valid,
    input line_addr_t                     alloc_line,
    input logic                           alloc_partial,
    input logic                           data_valid,
    input logic       [EvictIdxWidth-1:0] data_idx,
    input line_data_t                     data,
    input line_strb_t                     strb,
    // lookup at S1, and the miss it leads to at S2
    input line_addr_t                     lookup_line,
    input logic                           pin_go,
    input logic       [ MshrIdxWidth-1:0] pin_mshr,
    input logic                           fetch_go,
    input logic                           copy_go,
    input logic       [ MshrIdxWidth-1:0] copy_mshr,
    // memory
    input logic                           awready,
    input logic                           wready,
    input logic                           bvalid,
    input logic       [   MemIdWidth-1:0] bid,
    input logic       [              1:0] bresp,
    input logic                           arready,
    input logic                           rvalid,
    input logic       [   MemIdWidth-1:0] rid,
    input logic       [    DataWidth-1:0] rdata,
    input logic       [              1:0] rresp,
    input logic                           rlast
);

  localparam int SliceIndex = 0;
  localparam int NumIds = 1 << MemIdWidth;
  localparam int FillDepth = 2;

  typedef logic [EvictIdxWidth-1:0] evict_idx_t;
  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;

  logic                                            rst_n;
  logic                                            reset_done_q = 1'b0;

  // Unit ports
  evict_match_t                                    match_s1;
  logic         [EvictIdxWidth:0]                  free_count;
  evict_idx_t                                      alloc_idx;
  logic                                            retire_valid;
  evict_idx_t                                      retire_idx;
  logic         [   NumEvict-1:0]                  live;
  logic                                            pin_valid;
  evict_idx_t                                      pin_idx;
  logic                                            copy_req_valid;
  evict_idx_t                                      copy_req_idx;
  logic                                            copy_out_valid;
  mshr_idx_t                                       copy_out_mshr;
  line_data_t                                      copy_out_data;
  logic                                            fill_ar_ready;
  logic                                            awvalid;
  logic         [ MemIdWidth-1:0]                  awid;
  logic         [  AddrWidth-1:0]                  awaddr;
  logic                                            wvalid;
  logic                                            wlast;
  logic                                            bready;
  logic                                            arvalid;
  logic         [  AddrWidth-1:0]                  araddr;

  // Lookup result as the tag pipeline takes it at S1, and its S2 copy
  logic                                            hit_s1;
  logic                                            full_s1;
  logic                                            s2_valid_q;
  logic                                            s2_hit_q;
  logic                                            s2_full_q;
  evict_idx_t                                      s2_idx_q;
  line_addr_t                                      s2_line_q;

  // Fill read on its way to memory
  logic                                            fill_valid_q;
  line_addr_t                                      fill_line_q;
  line_addr_t   [  FillDepth-1:0]                  fifo_line_q;
  logic         [  FillDepth-1:0]                  fifo_valid_q;

  // Shadow of every entry
  logic         [   NumEvict-1:0]                  shadow_live_q;
  line_addr_t   [   NumEvict-1:0]                  shadow_line_q;
  logic         [   NumEvict-1:0]                  shadow_full_q;
  logic         [   NumEvict-1:0]                  shadow_data_owed_q;
  line_data_t   [   NumEvict-1:0]                  shadow_data_q;
  logic         [   NumEvict-1:0]                  shadow_aw_sent_q;
  logic         [   NumEvict-1:0][   NumEvict-1:0] shadow_older_q;

  // Copies in flight, one per MSHR
  logic         [   NumMshrs-1:0]                  copy_busy_q;
  logic         [   NumMshrs-1:0]                  copy_asked_q;
  evict_idx_t   [   NumMshrs-1:0]                  copy_src_q;
  line_addr_t   [   NumMshrs-1:0]                  copy_line_q;

  // B answers, matched to the oldest write-back of their ID in AW order
  logic         [   NumEvict-1:0]                  shadow_answered_q;
  logic         [   NumEvict-1:0][   NumEvict-1:0] shadow_issued_before_q;
  logic         [   NumEvict-1:0][ MemIdWidth-1:0] shadow_awid_q;
  logic         [   NumEvict-1:0]                  b_pending;
  logic         [   NumEvict-1:0]                  b_answer;

  // Write-backs of each ID waiting for B
  logic         [     NumIds-1:0][EvictIdxWidth:0] b_owed_q;

  logic                                            aw_fire;
  logic                                            b_take;
  logic                                            fill_push;
  logic                                            ar_fire;
  line_addr_t                                      ar_line;
  line_addr_t                                      aw_line;
  evict_idx_t                                      aw_entry;
  logic         [   NumEvict-1:0]                  entry_copying;
  logic                                            fill_line_open;

  // Release reset after the first cycle
  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  assign rst_n = reset_done_q;

  // Eviction buffer under proof
  lnd_evict #(
      .SliceIndex(SliceIndex)
  ) u_evict (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tag_evict_lookup_addr_s1 (lookup_line),
      .evict_tag_match_s1       (match_s1),
      .evict_tag_free_count     (free_count),
      .tag_evict_alloc_valid_s2 (alloc_valid),
      .tag_evict_alloc_s2       ('{line_addr: alloc_line, partial: alloc_partial}),
      .evict_tag_alloc_idx_s2   (alloc_idx),
      .tag_evict_reserve_s2     ('0),
      .tag_evict_out_alloc_valid(1'b0),
      .tag_evict_out_alloc_line ('0),
      .evict_tag_out_alloc_idx  (),
      .tag_evict_data_valid_s6  (data_valid),
      .tag_evict_data_idx_s6    (data_idx),
      .tag_evict_data_s6        (data),
      .tag_evict_strb_s6        (strb),
      .evict_tag_retire_valid   (retire_valid),
      .evict_tag_retire_idx     (retire_idx),
      .evict_live               (live),
      .mshr_evict_pin_valid     (pin_valid),
      .mshr_evict_pin_idx       (pin_idx),
      .mshr_evict_copy_valid    (copy_req_valid),
      .mshr_evict_copy_idx      (copy_req_idx),
      .mshr_evict_copy_mshr     (copy_mshr),
      .evict_mshr_copy_valid    (copy_out_valid),
      .evict_mshr_copy_mshr     (copy_out_mshr),
      .evict_mshr_copy_data     (copy_out_data),
      .mshr_evict_ar_valid      (fill_valid_q),
      .evict_mshr_ar_ready      (fill_ar_ready),
      .mshr_evict_ar_addr       (fill_line_q),
      .mshr_evict_ar_id         ('0),
      .evict_mshr_r_valid       (),
      .evict_mshr_r_id          (),
      .evict_mshr_r_beat        (),
      .evict_mshr_r_data        (),
      .evict_mshr_r_err         (),
      .evict_ctrl_wb_err_valid  (),
      .evict_ctrl_wb_err        (),
      .m_axi_awvalid            (awvalid),
      .m_axi_awready            (awready),
      .m_axi_awid               (awid),
      .m_axi_awaddr             (awaddr),
      .m_axi_awlen              (),
      .m_axi_awsize             (),
      .m_axi_awburst            (),
      .m_axi_awcache            (),
      .m_axi_awprot             (),
      .m_axi_wvalid             (wvalid),
      .m_axi_wready             (wready),
      .m_axi_wdata              (),
      .m_axi_wstrb              (),
      .m_axi_wlast              (wlast),
      .m_axi_bvalid             (bvalid),
      .m_axi_bready             (bready),
      .m_axi_bid                (bid),
      .m_axi_bresp              (bresp),
      .m_axi_arvalid            (arvalid),
      .m_axi_arready            (arready),
      .m_axi_arid               (),
      .m_axi_araddr             (araddr),
      .m_axi_arlen              (),
      .m_axi_arsize             (),
      .m_axi_arburst            (),
      .m_axi_arcache            (),
      .m_axi_arprot             (),
      .m_axi_rvalid             (rvalid),
      .m_axi_rready             (),
      .m_axi_rid                (rid),
      .m_axi_rdata              (rdata),
      .m_axi_rresp              (rresp),
      .m_axi_rlast              (rlast)
  );

  assign aw_fire = awvalid && awready;
  assign b_take = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign fill_push = fill_valid_q && fill_ar_ready;
  assign ar_line = araddr[AddrWidth-1:LineOffsetBits];
  assign aw_line = awaddr[AddrWidth-1:LineOffsetBits];
  assign aw_entry = u_evict.aw_entry_q;

  // Drop a match on an entry that retires in the S1 cycle, as the tag pipeline does
  assign hit_s1 = (match_s1.hit_full || match_s1.hit_partial) &&
      !(retire_valid && (retire_idx == match_s1.idx));
  assign full_s1 = match_s1.hit_full && hit_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    s2_hit_q  <= hit_s1;
    s2_full_q <= full_s1;
    s2_idx_q  <= match_s1.idx;
    s2_line_q <= lookup_line;
  end

  // Pin the matched full entry at S2 for a copy, or fetch from DRAM after a miss
  assign pin_valid = s2_valid_q && pin_go && s2_full_q && !copy_busy_q[pin_mshr] &&
      !entry_copying[s2_idx_q];
  assign pin_idx = s2_idx_q;

  // Ask for a pinned entry's data once, from a later cycle
  assign copy_req_valid = copy_go && copy_busy_q[copy_mshr] && !copy_asked_q[copy_mshr];
  assign copy_req_idx = copy_src_q[copy_mshr];

  always_comb begin
    entry_copying = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (copy_busy_q[m]) begin
        entry_copying[copy_src_q[m]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_q  <= '0;
      copy_asked_q <= '0;
    end else begin
      for (int m = 0; m < NumMshrs; m++) begin
        if (pin_valid && (pin_mshr == mshr_idx_t'(m))) begin
          copy_busy_q[m]  <= 1'b1;
          copy_asked_q[m] <= 1'b0;
        end else if (copy_out_valid && (copy_out_mshr == mshr_idx_t'(m))) begin
          copy_busy_q[m] <= 1'b0;
        end
        if (copy_req_valid && (copy_mshr == mshr_idx_t'(m))) begin
          copy_asked_q[m] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < NumMshrs; m++) begin
      if (pin_valid && (pin_mshr == mshr_idx_t'(m))) begin
        copy_src_q[m]  <= pin_idx;
        copy_line_q[m] <= s2_line_q;
      end
    end
  end

  // Send one fill read at a time into the unit, and follow it to AR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fifo_valid_q <= '0;
    end else begin
      if (fill_push) begin
        fill_valid_q <= 1'b0;
      end else if (!fill_valid_q && s2_valid_q && fetch_go && !s2_hit_q) begin
        fill_valid_q <= 1'b1;
      end
      if (ar_fire) begin
        fifo_valid_q <= {1'b0, fifo_valid_q[FillDepth-1:1]};
        if (fill_push) begin
          fifo_valid_q[fifo_valid_q[1]?1 : 0] <= 1'b1;
        end
      end else if (fill_push) begin
        fifo_valid_q[fifo_valid_q[0]?1 : 0] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!fill_valid_q && fetch_go && !s2_hit_q) begin
      fill_line_q <= s2_line_q;
    end
    if (ar_fire) begin
      fifo_line_q[0] <= fifo_line_q[1];
      if (fill_push) begin
        fifo_line_q[fifo_valid_q[1]?1 : 0] <= fill_line_q;
      end
    end else if (fill_push) begin
      fifo_line_q[fifo_valid_q[0]?1 : 0] <= fill_line_q;
    end
  end

  // A line being fetched is not cached and its MSHR takes every write to it,
  // so no eviction entry is allocated for it
  always_comb begin
    fill_line_open = (s2_valid_q && !s2_hit_q && (alloc_line == s2_line_q)) ||
        (fill_valid_q && (alloc_line == fill_line_q)) || (alloc_line == lookup_line);
    for (int slot = 0; slot < FillDepth; slot++) begin
      if (fifo_valid_q[slot] && (alloc_line == fifo_line_q[slot])) begin
        fill_line_open = 1'b1;
      end
    end
  end

  // Keep to the tag pipeline's rules and AXI
  always_comb begin
    if (rst_n) begin
      assume (!(alloc_valid && ((free_count == '0) || fill_line_open || (slice_of(
          alloc_line
      ) != slice_idx_t'(SliceIndex)))));
      assume (!(data_valid && !shadow_data_owed_q[data_idx]));
      assume (slice_of(lookup_line) == slice_idx_t'(SliceIndex));
      assume (!(bvalid && (b_owed_q[bid] == '0)));
    end
  end

  // Find the write-back a B answers
  always_comb begin
    for (int entry = 0; entry < NumEvict; entry++) begin
      b_pending[entry] = shadow_live_q[entry] && shadow_aw_sent_q[entry] &&
          !shadow_answered_q[entry] && (shadow_awid_q[entry] == bid);
    end
    for (int entry = 0; entry < NumEvict; entry++) begin
      b_answer[entry] = b_take && b_pending[entry] &&
          !(|(b_pending & shadow_issued_before_q[entry]));
    end
  end

  // Follow the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live_q          <= '0;
      shadow_data_owed_q     <= '0;
      shadow_aw_sent_q       <= '0;
      shadow_older_q         <= '0;
      shadow_answered_q      <= '0;
      shadow_issued_before_q <= '0;
      b_owed_q               <= '0;
    end else begin
      shadow_answered_q <= shadow_answered_q | b_answer;
      if (aw_fire) begin
        shadow_issued_before_q[aw_entry] <= shadow_live_q & shadow_aw_sent_q & ~shadow_answered_q;
      end
      if (retire_valid) begin
        shadow_live_q[retire_idx] <= 1'b0;
      end
      if (data_valid) begin
        shadow_data_owed_q[data_idx] <= 1'b0;
      end
      if (aw_fire) begin
        shadow_aw_sent_q[aw_entry] <= 1'b1;
      end
      if (alloc_valid) begin
        shadow_live_q[alloc_idx]      <= 1'b1;
        shadow_data_owed_q[alloc_idx] <= 1'b1;
        shadow_aw_sent_q[alloc_idx]   <= 1'b0;
        shadow_answered_q[alloc_idx]  <= 1'b0;
        shadow_older_q[alloc_idx]     <= shadow_live_q;
        for (int entry = 0; entry < NumEvict; entry++) begin
          shadow_older_q[entry][alloc_idx] <= 1'b0;
          shadow_issued_before_q[entry][alloc_idx] <= 1'b0;
        end
      end
      for (int id = 0; id < NumIds; id++) begin
        b_owed_q[id] <= b_owed_q[id] + (EvictIdxWidth + 1)'(aw_fire && (awid == id)) -
            (EvictIdxWidth + 1)'(b_take && (bid == id));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      shadow_awid_q[aw_entry] <= awid;
    end
    if (alloc_valid) begin
      shadow_line_q[alloc_idx] <= alloc_line;
      shadow_full_q[alloc_idx] <= !alloc_partial;
    end
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (data_valid && (data_idx == evict_idx_t'(entry))) begin
        for (int b = 0; b < LineBytes; b++) begin
          if (strb[b] || shadow_full_q[entry]) begin
            shadow_data_q[entry][b*8+:8] <= data[b*8+:8];
          end
        end
      end
    end
  end

  // Properties
  logic write_back_open;
  logic older_unsent;

  always_comb begin
    write_back_open = 1'b0;
    older_unsent = 1'b0;
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (shadow_live_q[entry] && !shadow_answered_q[entry] &&
          (shadow_line_q[entry] == ar_line)) begin
        write_back_open = 1'b1;
      end
      if (shadow_live_q[entry] && !shadow_aw_sent_q[entry] && shadow_older_q[aw_entry][entry] &&
          (shadow_line_q[entry] == shadow_line_q[aw_entry])) begin
        older_unsent = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef EVICT_READ
      // A line whose write-back has no B yet is never read from DRAM, and an
      // entry retires only after its B
      evict_read_after_b : assert (!(ar_fire && write_back_open));
      evict_retire_after_b : assert (!(retire_valid && !shadow_answered_q[retire_idx]));
`endif

`ifdef EVICT_COPY
      // A matched entry holds the line, and a copy returns its data
      evict_match_line :
      assert (!(hit_s1 && !(shadow_live_q[match_s1.idx] &&
          (shadow_line_q[match_s1.idx] == lookup_line))));
      evict_pin_line :
      assert (!(pin_valid && !(live[pin_idx] && (shadow_line_q[pin_idx] == s2_line_q))));
      evict_copy_data :
      assert (!(copy_out_valid && !(copy_busy_q[copy_out_mshr] &&
          !shadow_data_owed_q[copy_src_q[copy_out_mshr]] &&
          (shadow_line_q[copy_src_q[copy_out_mshr]] == copy_line_q[copy_out_mshr]) &&
          (copy_out_data == shadow_data_q[copy_src_q[copy_out_mshr]]))));
`endif

`ifdef EVICT_ORDER
      // Same-line entries send AW in allocation order
      evict_aw_order :
      assert (!(aw_fire && (older_unsent || !shadow_live_q[aw_entry] ||
          (aw_line != shadow_line_q[aw_entry]))));
`endif

`ifdef EVICT_RETIRE
      // No entry retires while an MSHR copies from it
      evict_retire_copy : assert (!(retire_valid && entry_copying[retire_idx]));
`endif
    end
  end

endmodule
