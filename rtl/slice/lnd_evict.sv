// Eviction buffer and memory master

module lnd_evict
  import lnd_pkg::*;
#(
    parameter int SliceIndex = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // lookup in S1
    // Bits [1:0] of a line address follow from the others and the slice index
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_addr_t                       tag_evict_lookup_addr_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    output evict_match_t                     evict_tag_match_s1,
    // free entries
    output logic         [  EvictIdxWidth:0] evict_tag_free_count,
    // allocation at S2
    input  logic                             tag_evict_alloc_valid_s2,
    input  evict_alloc_t                     tag_evict_alloc_s2,
    output logic         [EvictIdxWidth-1:0] evict_tag_alloc_idx_s2,
    // entries reserved at S2 for read-outs, and their allocation
    input  logic         [  EvictIdxWidth:0] tag_evict_reserve_s2,
    input  logic                             tag_evict_out_alloc_valid,
    input  line_addr_t                       tag_evict_out_alloc_line,
    output logic         [EvictIdxWidth-1:0] evict_tag_out_alloc_idx,
    // line data at S6
    input  logic                             tag_evict_data_valid_s6,
    input  logic         [EvictIdxWidth-1:0] tag_evict_data_idx_s6,
    input  line_data_t                       tag_evict_data_s6,
    input  line_strb_t                       tag_evict_strb_s6,
    // retirement
    output logic                             evict_tag_retire_valid,
    output logic         [EvictIdxWidth-1:0] evict_tag_retire_idx,
    output logic         [     NumEvict-1:0] evict_live,
    // forwarding copy into an MSHR
    input  logic                             mshr_evict_pin_valid,
    input  logic         [EvictIdxWidth-1:0] mshr_evict_pin_idx,
    input  logic                             mshr_evict_copy_valid,
    input  logic         [EvictIdxWidth-1:0] mshr_evict_copy_idx,
    input  logic         [ MshrIdxWidth-1:0] mshr_evict_copy_mshr,
    output logic                             evict_mshr_copy_valid,
    output logic         [ MshrIdxWidth-1:0] evict_mshr_copy_mshr,
    output line_data_t                       evict_mshr_copy_data,
    // fill reads
    input  logic                             mshr_evict_ar_valid,
    output logic                             evict_mshr_ar_ready,
    input  line_addr_t                       mshr_evict_ar_addr,
    input  logic         [ MshrIdxWidth-1:0] mshr_evict_ar_id,
    output logic                             evict_mshr_r_valid,
    output logic         [ MshrIdxWidth-1:0] evict_mshr_r_id,
    output logic                             evict_mshr_r_beat,
    output logic         [    DataWidth-1:0] evict_mshr_r_data,
    output logic                             evict_mshr_r_err,
    // write-back errors
    output logic                             evict_ctrl_wb_err_valid,
    output wb_err_t                          evict_ctrl_wb_err,
    // AXI4 master
    output logic                             m_axi_awvalid,
    input  logic                             m_axi_awready,
    output logic         [   MemIdWidth-1:0] m_axi_awid,
    output logic         [    AddrWidth-1:0] m_axi_awaddr,
    output logic         [              7:0] m_axi_awlen,
    output logic         [              2:0] m_axi_awsize,
    output logic         [              1:0] m_axi_awburst,
    output logic         [              3:0] m_axi_awcache,
    output logic         [              2:0] m_axi_awprot,
    output logic                             m_axi_wvalid,
    input  logic                             m_axi_wready,
    output logic         [    DataWidth-1:0] m_axi_wdata,
    output logic         [    StrbWidth-1:0] m_axi_wstrb,
    output logic                             m_axi_wlast,
    input  logic                             m_axi_bvalid,
    output logic                             m_axi_bready,
    input  logic         [   MemIdWidth-1:0] m_axi_bid,
    // Bit 0 of a response only tells EXOKAY from OKAY and SLVERR from DECERR
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [              1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             m_axi_arvalid,
    input  logic                             m_axi_arready,
    output logic         [   MemIdWidth-1:0] m_axi_arid,
    output logic         [    AddrWidth-1:0] m_axi_araddr,
    output logic         [              7:0] m_axi_arlen,
    output logic         [              2:0] m_axi_arsize,
    output logic         [              1:0] m_axi_arburst,
    output logic         [              3:0] m_axi_arcache,
    output logic         [              2:0] m_axi_arprot,
    input  logic                             m_axi_rvalid,
    output logic                             m_axi_rready,
    // ARID carries an MSHR index, so the top bit of RID is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [   MemIdWidth-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [    DataWidth-1:0] m_axi_rdata,
    // Bit 0 of a response only tells EXOKAY from OKAY and SLVERR from DECERR
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [              1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             m_axi_rlast
);

  // Memory burst: one whole line in two 32-byte beats
  localparam logic [7:0] MemBurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] MemBurstSize = 3'($clog2(StrbWidth));
  localparam logic [3:0] MemCache = 4'b0011;
  localparam logic [2:0] MemProt = 3'b000;
  localparam int ArDepth = 2;
  localparam int ArCountWidth = $clog2(ArDepth + 1);

  typedef logic [EvictIdxWidth-1:0] evict_idx_t;
  typedef logic [NumEvict-1:0] evict_vec_t;
  typedef logic [MemIdWidth-1:0] mem_id_t;
  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;
  typedef logic [LineAddrWidth-1:SliceIdxWidth] line_key_t;

  typedef struct packed {
    line_addr_t line_addr;
    mshr_idx_t  id;
  } ar_req_t;

  typedef struct packed {
    logic empty;
    logic full;
    logic [ArCountWidth-1:0] count;
  } ar_status_t;

  // XOR fold of the line address into an AXI ID
  function automatic mem_id_t line_hash(line_addr_t line_addr);
    mem_id_t folded;
    folded = '0;
    for (int chunk = 0; chunk < LineAddrWidth; chunk += MemIdWidth) begin
      folded ^= mem_id_t'(line_addr >> chunk);
    end
    return folded;
  endfunction

  // Entries keep a line address without bits [1:0], which the slice index restores
  function automatic line_addr_t key_line(line_key_t key);
    slice_idx_t low_bits;
    low_bits = slice_idx_t'(SliceIndex) ^ key[3:2] ^ key[5:4] ^ key[7:6];
    return {key, low_bits};
  endfunction

  // Index of the lowest set bit
  function automatic evict_idx_t lowest_index(evict_vec_t vec);
    evict_idx_t index;
    index = '0;
    for (int entry = NumEvict - 1; entry >= 0; entry--) begin
      if (vec[entry]) begin
        index = evict_idx_t'(entry);
      end
    end
    return index;
  endfunction

  // Index of the highest set bit
  function automatic evict_idx_t highest_index(evict_vec_t vec);
    evict_idx_t index;
    index = '0;
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (vec[entry]) begin
        index = evict_idx_t'(entry);
      end
    end
    return index;
  endfunction

  // Index of a one-hot vector
  function automatic evict_idx_t onehot_index(evict_vec_t vec);
    evict_idx_t index;
    index = '0;
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (vec[entry]) begin
        index |= evict_idx_t'(entry);
      end
    end
    return index;
  endfunction

  function automatic evict_vec_t decode(evict_idx_t index);
    return evict_vec_t'(1) << index;
  endfunction

  // Entry state
  evict_vec_t                   live_q;
  evict_vec_t                   partial_q;
  evict_vec_t                   youngest_q;
  evict_vec_t                   has_data_q;
  evict_vec_t                   aw_loaded_q;
  evict_vec_t                   order_wait_q;
  evict_vec_t                   aw_issued_q;
  evict_vec_t                   b_wait_q;
  evict_vec_t                   b_succ_q;
  evict_vec_t                   b_done_q;
  evict_vec_t                   pinned_q;
  evict_vec_t                   copy_pending_q;
  line_key_t  [   NumEvict-1:0] line_key_q;
  mem_id_t    [   NumEvict-1:0] awid_q;
  evict_idx_t [   NumEvict-1:0] order_idx_q;
  evict_idx_t [   NumEvict-1:0] b_wait_idx_q;
  mshr_idx_t  [   NumEvict-1:0] copy_mshr_q;
  logic       [EvictIdxWidth:0] free_count_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [EvictIdxWidth:0] reserved_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Events
  evict_idx_t                   alloc_idx;
  evict_vec_t                   alloc_sel;
  evict_vec_t                   alloc_same_line;
  evict_vec_t                   alloc_prev;
  logic                         alloc_order_wait;
  evict_idx_t                   alloc_order_idx;
  mem_id_t                      alloc_awid;
  evict_idx_t                   out_idx;
  evict_vec_t                   out_sel;
  evict_vec_t                   out_same_line;
  evict_vec_t                   out_prev;
  logic                         out_order_wait;
  evict_idx_t                   out_order_idx;
  mem_id_t                      out_awid;
  evict_vec_t                   new_sel;
  evict_vec_t                   data_sel;
  line_strb_t                   data_strb;
  evict_vec_t                   lookup_match;

  evict_vec_t                   aw_ready_q;
  evict_vec_t                   aw_grant;
  logic                         aw_slot_free;
  logic                         aw_load;
  evict_vec_t                   aw_load_sel;
  evict_idx_t                   aw_load_idx;
  line_key_t                    aw_load_key;
  mem_id_t                      aw_load_id;
  logic                         aw_valid_q;
  line_key_t                    aw_key_q;
  mem_id_t                      aw_id_q;
  evict_idx_t                   aw_entry_q;
  logic                         aw_fire;
  evict_vec_t                   aw_fire_sel;
  evict_vec_t                   aw_fire_same_id;
  evict_vec_t                   b_prev;
  logic                         b_chain_wait;
  evict_idx_t                   b_chain_idx;

  logic                         mem_ready_q;
  logic                         b_valid_q;
  mem_id_t                      b_id_q;
  logic                         b_err_q;
  evict_vec_t                   b_match;
  evict_vec_t                   b_target;
  evict_idx_t                   b_target_idx;
  logic                         b_error;
  logic                         err_valid_q;
  line_key_t                    err_key_q;

  evict_vec_t                   pin_sel;
  evict_vec_t                   copy_req_sel;
  evict_vec_t                   copy_candidates;
  logic                         copy_read;
  evict_idx_t                   copy_read_idx;
  evict_vec_t                   copy_serve_sel;

  evict_vec_t                   retire_candidates;
  logic                         retire_valid_q;
  evict_idx_t                   retire_idx_q;
  evict_vec_t                   retire_sel;

  ar_req_t                      ar_push_data;
  ar_req_t                      ar_head;
  // The AR buffer is steered by its empty and full flags, not its count
  /* verilator lint_off UNUSEDSIGNAL */
  ar_status_t                   ar_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         r_valid_q;
  mshr_idx_t                    r_id_q;
  logic                         r_last_q;
  logic       [  DataWidth-1:0] r_data_q;
  logic                         r_err_q;

  // Allocate the lowest free entry
  assign alloc_idx  = lowest_index(~live_q);
  assign alloc_sel  = tag_evict_alloc_valid_s2 ? decode(alloc_idx) : '0;
  assign alloc_awid = line_hash(tag_evict_alloc_s2.line_addr);

  // Chain a new entry behind the youngest live entry of its line
  always_comb begin
    for (int entry = 0; entry < NumEvict; entry++) begin
      alloc_same_line[entry] = live_q[entry] &&
          (line_key_q[entry] == tag_evict_alloc_s2.line_addr[LineAddrWidth-1:SliceIdxWidth]);
    end
  end

  // A new entry waits while the older one has not been loaded into AW. A load
  // in the cycle of the allocation is not looked at, so that the AW grant
  // stays off the allocation path; the wait then ends one cycle later.
  assign alloc_prev = alloc_same_line & youngest_q;
  assign alloc_order_wait = |(alloc_prev & ~aw_loaded_q);
  assign alloc_order_idx = onehot_index(alloc_prev);

  // Allocate a reserved entry for a read-out from the top. Its reservation
  // keeps a second entry free, so it never meets the S2 allocation.
  assign out_idx = highest_index(~live_q);
  assign out_sel = tag_evict_out_alloc_valid ? decode(out_idx) : '0;
  assign out_awid = line_hash(tag_evict_out_alloc_line);
  assign new_sel = alloc_sel | out_sel;

  always_comb begin
    for (int entry = 0; entry < NumEvict; entry++) begin
      out_same_line[entry] = live_q[entry] &&
          (line_key_q[entry] == tag_evict_out_alloc_line[LineAddrWidth-1:SliceIdxWidth]);
    end
  end

  assign out_prev = out_same_line & youngest_q;
  assign out_order_wait = |(out_prev & ~aw_loaded_q);
  assign out_order_idx = onehot_index(out_prev);

  // Line data, every byte for a full entry
  assign data_sel = tag_evict_data_valid_s6 ? decode(tag_evict_data_idx_s6) : '0;
  assign data_strb = tag_evict_strb_s6 | {LineBytes{!partial_q[tag_evict_data_idx_s6]}};

  // Look up the youngest entry of a line. An entry that has its B is left out,
  // because DRAM already holds its data. It may retire in the next cycle, and a
  // miss that matched it would pin it too late.
  always_comb begin
    for (int entry = 0; entry < NumEvict; entry++) begin
      lookup_match[entry] = live_q[entry] && youngest_q[entry] && !b_done_q[entry]
          && (line_key_q[entry] == tag_evict_lookup_addr_s1[LineAddrWidth-1:SliceIdxWidth]);
    end
  end

  assign evict_tag_match_s1 = '{
          hit_full: |(lookup_match & ~partial_q),
          hit_partial: |(lookup_match & partial_q),
          idx: onehot_index(lookup_match)
      };

  // Pick an entry for AW. The entries that may load are kept in flops, taken from
  // each entry's next state, so that no entry flag fans out in front of the arbiter.
  assign aw_slot_free = !aw_valid_q || m_axi_awready;
  assign aw_load = aw_slot_free && (|aw_ready_q);
  assign aw_load_sel = aw_slot_free ? aw_grant : '0;

  lnd_arb_rr #(
      .NumReq(NumEvict)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (aw_ready_q),
      .advance(aw_slot_free),
      .gnt    (aw_grant)
  );

  // Select the granted entry
  always_comb begin
    aw_load_idx = '0;
    aw_load_key = '0;
    aw_load_id  = '0;
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (aw_grant[entry]) begin
        aw_load_idx = aw_load_idx | evict_idx_t'(entry);
        aw_load_key = aw_load_key | line_key_q[entry];
        aw_load_id  = aw_load_id | awid_q[entry];
      end
    end
  end

  // AW register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_slot_free) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_key_q   <= aw_load_key;
      aw_id_q    <= aw_load_id;
      aw_entry_q <= aw_load_idx;
    end
  end

  assign aw_fire = aw_valid_q && m_axi_awready;
  assign aw_fire_sel = aw_fire ? decode(aw_entry_q) : '0;

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = aw_id_q;
  assign m_axi_awaddr = {key_line(aw_key_q), LineOffsetBits'(0)};
  assign m_axi_awlen = MemBurstLen;
  assign m_axi_awsize = MemBurstSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awcache = MemCache;
  assign m_axi_awprot = MemProt;

  // Responses of one ID come back in AW order, so each entry that sends AW
  // waits for the B of the previous pending entry of its ID
  always_comb begin
    for (int entry = 0; entry < NumEvict; entry++) begin
      aw_fire_same_id[entry] = (awid_q[entry] == aw_id_q);
      b_match[entry] = (awid_q[entry] == b_id_q);
    end
  end

  assign b_prev = aw_issued_q & ~b_done_q & ~b_succ_q & aw_fire_same_id & ~b_target;
  assign b_chain_wait = |b_prev;
  assign b_chain_idx = onehot_index(b_prev);

  // Register B and R, both always accepted out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_ready_q <= 1'b0;
      b_valid_q   <= 1'b0;
      r_valid_q   <= 1'b0;
    end else begin
      mem_ready_q <= 1'b1;
      b_valid_q   <= m_axi_bvalid && mem_ready_q;
      r_valid_q   <= m_axi_rvalid && mem_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid && mem_ready_q) begin
      b_id_q  <= m_axi_bid;
      b_err_q <= m_axi_bresp[1];
    end
    if (m_axi_rvalid && mem_ready_q) begin
      r_id_q   <= m_axi_rid[MshrIdxWidth-1:0];
      r_last_q <= m_axi_rlast;
      r_data_q <= m_axi_rdata;
      r_err_q  <= m_axi_rresp[1];
    end
  end

  assign m_axi_bready = mem_ready_q;
  assign m_axi_rready = mem_ready_q;

  // Match B to the oldest pending entry of its ID
  assign b_target = b_valid_q ? (aw_issued_q & ~b_done_q & ~b_wait_q & b_match) : '0;
  assign b_target_idx = onehot_index(b_target);
  assign b_error = b_valid_q && b_err_q;

  // Report a write-back error with its line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= b_error;
    end
  end

  always_ff @(posedge clk) begin
    if (b_error) begin
      err_key_q <= line_key_q[b_target_idx];
    end
  end

  assign evict_ctrl_wb_err_valid = err_valid_q;
  assign evict_ctrl_wb_err = '{line_addr: key_line(err_key_q)};

  // Pin, copy request and copy service
  assign pin_sel = mshr_evict_pin_valid ? decode(mshr_evict_pin_idx) : '0;
  assign copy_req_sel = mshr_evict_copy_valid ? decode(mshr_evict_copy_idx) : '0;
  assign copy_candidates = copy_pending_q & has_data_q;
  assign copy_read = |copy_candidates;
  assign copy_read_idx = lowest_index(copy_candidates);
  assign copy_serve_sel = copy_read ? decode(copy_read_idx) : '0;

  // Choose the next retirement a cycle ahead. An entry pinned in this cycle is
  // passed over, because its lookup saw it live a cycle earlier.
  assign retire_sel = retire_valid_q ? decode(retire_idx_q) : '0;
  assign retire_candidates = live_q & b_done_q & ~pinned_q & ~pin_sel & ~retire_sel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q <= 1'b0;
      retire_idx_q   <= '0;
    end else begin
      retire_valid_q <= |retire_candidates;
      if (|retire_candidates) begin
        retire_idx_q <= lowest_index(retire_candidates);
      end
    end
  end

  // Count free entries that are not reserved, and the reserved ones
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= (EvictIdxWidth + 1)'(NumEvict);
      reserved_q   <= '0;
    end else begin
      free_count_q <= free_count_q - tag_evict_reserve_s2 -
          (EvictIdxWidth + 1)'(tag_evict_alloc_valid_s2) + (EvictIdxWidth + 1)'(retire_valid_q);
      reserved_q <= reserved_q + tag_evict_reserve_s2 -
          (EvictIdxWidth + 1)'(tag_evict_out_alloc_valid);
    end
  end

  // Per-entry flags
  for (genvar entry = 0; entry < NumEvict; entry++) begin : g_entry
    logic order_release;
    logic b_release;

    assign order_release = aw_loaded_q[order_idx_q[entry]];
    assign b_release = (|b_target) && (b_target_idx == b_wait_idx_q[entry]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[entry]         <= 1'b0;
        partial_q[entry]      <= 1'b0;
        youngest_q[entry]     <= 1'b0;
        has_data_q[entry]     <= 1'b0;
        aw_loaded_q[entry]    <= 1'b0;
        order_wait_q[entry]   <= 1'b0;
        aw_issued_q[entry]    <= 1'b0;
        b_wait_q[entry]       <= 1'b0;
        b_succ_q[entry]       <= 1'b0;
        b_done_q[entry]       <= 1'b0;
        pinned_q[entry]       <= 1'b0;
        copy_pending_q[entry] <= 1'b0;
      end else begin
        if (new_sel[entry] || retire_sel[entry]) begin
          live_q[entry] <= new_sel[entry];
        end
        if (new_sel[entry]) begin
          partial_q[entry] <= alloc_sel[entry] && tag_evict_alloc_s2.partial;
        end
        if (new_sel[entry] || (tag_evict_alloc_valid_s2 && alloc_prev[entry]) ||
            (tag_evict_out_alloc_valid && out_prev[entry])) begin
          youngest_q[entry] <= new_sel[entry];
        end
        if (new_sel[entry] || data_sel[entry]) begin
          has_data_q[entry] <= data_sel[entry];
        end
        if (new_sel[entry] || aw_load_sel[entry]) begin
          aw_loaded_q[entry] <= aw_load_sel[entry];
        end
        if (alloc_sel[entry]) begin
          order_wait_q[entry] <= alloc_order_wait;
        end else if (out_sel[entry]) begin
          order_wait_q[entry] <= out_order_wait;
        end else if (order_release) begin
          order_wait_q[entry] <= 1'b0;
        end
        if (new_sel[entry] || aw_fire_sel[entry]) begin
          aw_issued_q[entry] <= aw_fire_sel[entry];
        end
        if (aw_fire_sel[entry]) begin
          b_wait_q[entry] <= b_chain_wait;
        end else if (b_release) begin
          b_wait_q[entry] <= 1'b0;
        end
        if (new_sel[entry]) begin
          b_succ_q[entry] <= 1'b0;
        end else if (aw_fire && b_prev[entry]) begin
          b_succ_q[entry] <= 1'b1;
        end
        if (new_sel[entry] || b_target[entry]) begin
          b_done_q[entry] <= b_target[entry];
        end
        if (pin_sel[entry]) begin
          pinned_q[entry] <= 1'b1;
        end else if (copy_serve_sel[entry]) begin
          pinned_q[entry] <= 1'b0;
        end
        if (copy_req_sel[entry]) begin
          copy_pending_q[entry] <= 1'b1;
        end else if (copy_serve_sel[entry]) begin
          copy_pending_q[entry] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_sel[entry]) begin
        line_key_q[entry]  <= tag_evict_alloc_s2.line_addr[LineAddrWidth-1:SliceIdxWidth];
        awid_q[entry]      <= alloc_awid;
        order_idx_q[entry] <= alloc_order_idx;
      end else if (out_sel[entry]) begin
        line_key_q[entry]  <= tag_evict_out_alloc_line[LineAddrWidth-1:SliceIdxWidth];
        awid_q[entry]      <= out_awid;
        order_idx_q[entry] <= out_order_idx;
      end
      if (aw_fire_sel[entry]) begin
        b_wait_idx_q[entry] <= b_chain_idx;
      end
      if (copy_req_sel[entry]) begin
        copy_mshr_q[entry] <= mshr_evict_copy_mshr;
      end
    end

    // Next state of the flags that gate AW. An entry allocated in this cycle is
    // left out, because line data come only to live entries.
    logic live_next;
    logic has_data_next;
    logic aw_loaded_next;
    logic order_wait_next;
    logic ready_next;

    assign live_next = live_q[entry] && !retire_sel[entry];
    assign has_data_next = has_data_q[entry] || data_sel[entry];
    assign aw_loaded_next = aw_loaded_q[entry] || aw_load_sel[entry];
    assign order_wait_next = order_wait_q[entry] && !order_release;
    assign ready_next = live_next && has_data_next && !aw_loaded_next && !order_wait_next;

    // Entry may load into AW in the next cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_ready_q[entry] <= 1'b0;
      end else begin
        aw_ready_q[entry] <= ready_next && !new_sel[entry];
      end
    end
  end

  // Line store, W channel and copy data
  lnd_evict_wdata u_wdata (
      .clk           (clk),
      .rst_n         (rst_n),
      .data_valid    (tag_evict_data_valid_s6),
      .data_idx      (tag_evict_data_idx_s6),
      .data          (tag_evict_data_s6),
      .strb          (data_strb),
      .aw_push       (aw_load),
      .aw_push_idx   (aw_load_idx),
      .copy_read     (copy_read),
      .copy_read_idx (copy_read_idx),
      .copy_read_mshr(copy_mshr_q[copy_read_idx]),
      .copy_valid    (evict_mshr_copy_valid),
      .copy_mshr     (evict_mshr_copy_mshr),
      .copy_data     (evict_mshr_copy_data),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast)
  );

  // Fill reads
  assign ar_push_data = '{line_addr: mshr_evict_ar_addr, id: mshr_evict_ar_id};

  lnd_fifo #(
      .Width($bits(ar_req_t)),
      .Depth(ArDepth)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mshr_evict_ar_valid && !ar_status.full),
      .push_data(ar_push_data),
      .pop      (m_axi_arvalid && m_axi_arready),
      .head_data(ar_head),
      .empty    (ar_status.empty),
      .full     (ar_status.full),
      .count    (ar_status.count)
  );

  assign evict_mshr_ar_ready = !ar_status.full;
  assign m_axi_arvalid = !ar_status.empty;
  assign m_axi_arid = MemIdWidth'(ar_head.id);
  assign m_axi_araddr = {ar_head.line_addr, LineOffsetBits'(0)};
  assign m_axi_arlen = MemBurstLen;
  assign m_axi_arsize = MemBurstSize;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arcache = MemCache;
  assign m_axi_arprot = MemProt;

  // Fill data, where the last beat of a burst is beat 1
  assign evict_mshr_r_valid = r_valid_q;
  assign evict_mshr_r_id = r_id_q;
  assign evict_mshr_r_beat = r_last_q;
  assign evict_mshr_r_data = r_data_q;
  assign evict_mshr_r_err = r_err_q;

  // Outputs
  assign evict_tag_free_count = free_count_q;
  assign evict_tag_alloc_idx_s2 = alloc_idx;
  assign evict_tag_out_alloc_idx = out_idx;
  assign evict_tag_retire_valid = retire_valid_q;
  assign evict_tag_retire_idx = retire_idx_q;
  assign evict_live = live_q;

endmodule
