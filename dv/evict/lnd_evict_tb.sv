// Eviction buffer and memory master test

module lnd_evict_tb
  import lnd_pkg::*;
#(
    parameter int SliceIndex = 1
);

  localparam int Cycles = 30000;
  localparam int ResetCycle = 11000;
  localparam int StallStart = 20000;
  localparam int StallCycles = 1500;
  localparam int DrainCycles = 6000;
  localparam int MinLatency = 60;
  localparam int MaxLatency = 200;
  localparam int DataDelay = 4;
  localparam int PoolLines = 12;
  localparam int MaxRecords = 60000;
  localparam int NumMemIds = 1 << MemIdWidth;
  localparam int MinStallWrites = 40;
  localparam int ResetLength = 3;
  localparam int PhaseCycles = 1500;

  typedef logic [EvictIdxWidth-1:0] evict_idx_t;
  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;
  typedef logic [MemIdWidth-1:0] mem_id_t;
  typedef logic [DataWidth-1:0] beat_data_t;
  typedef logic [StrbWidth-1:0] beat_strb_t;

  // Design ports
  logic                           clk;
  logic                           rst_n;
  line_addr_t                     lookup_addr_s1;
  evict_match_t                   match_s1;
  logic         [EvictIdxWidth:0] free_count;
  logic                           alloc_valid_s2;
  logic         [EvictIdxWidth:0] reserve_s2;
  logic                           out_alloc_valid;
  line_addr_t                     out_alloc_line;
  evict_idx_t                     out_alloc_idx;
  evict_alloc_t                   alloc_s2;
  evict_idx_t                     alloc_idx_s2;
  logic                           data_valid_s6;
  evict_idx_t                     data_idx_s6;
  line_data_t                     data_s6;
  line_strb_t                     strb_s6;
  logic                           retire_valid;
  evict_idx_t                     retire_idx;
  logic         [   NumEvict-1:0] live;
  logic                           pin_valid;
  evict_idx_t                     pin_idx;
  logic                           copy_req_valid;
  evict_idx_t                     copy_req_idx;
  mshr_idx_t                      copy_req_mshr;
  logic                           copy_valid;
  mshr_idx_t                      copy_mshr;
  line_data_t                     copy_data;
  logic                           ar_valid;
  logic                           ar_ready;
  line_addr_t                     ar_addr;
  mshr_idx_t                      ar_id;
  logic                           r_valid;
  mshr_idx_t                      r_id;
  logic                           r_beat;
  beat_data_t                     r_data;
  logic                           r_err;
  logic                           wb_err_valid;
  wb_err_t                        wb_err;

  logic                           awvalid;
  logic                           awready;
  mem_id_t                        awid;
  logic         [  AddrWidth-1:0] awaddr;
  logic         [            7:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic         [            3:0] awcache;
  logic         [            2:0] awprot;
  logic                           wvalid;
  logic                           wready;
  beat_data_t                     wdata;
  beat_strb_t                     wstrb;
  logic                           wlast;
  logic                           bvalid;
  logic                           bready;
  mem_id_t                        bid;
  logic         [            1:0] bresp;
  logic                           arvalid;
  logic                           arready;
  mem_id_t                        arid;
  logic         [  AddrWidth-1:0] araddr;
  logic         [            7:0] arlen;
  logic         [            2:0] arsize;
  logic         [            1:0] arburst;
  logic         [            3:0] arcache;
  logic         [            2:0] arprot;
  logic                           rvalid;
  logic                           rready;
  mem_id_t                        rid;
  beat_data_t                     rdata;
  logic         [            1:0] rresp;
  logic                           rlast;

  // One record per allocation
  typedef struct {
    int         idx;
    int         pool;
    bit         partial;
    line_data_t data;
    line_strb_t strb;
    bit         has_data;
    int         data_cycle;
    bit         b_sent;
    int         retire_cycle;
    bit         pinned;
  } record_t;

  record_t    records      [MaxRecords];
  int         record_count;
  int         entry_record [  NumEvict];
  int         latest_record[ PoolLines];
  int         line_pending [ PoolLines] [$];
  line_addr_t pool         [ PoolLines];
  line_data_t mem_image    [ PoolLines];
  line_data_t exp_image    [ PoolLines];

  // Line data due at S6
  typedef struct {
    int seq;
    int due;
  } data_due_t;
  data_due_t data_queue[$];

  // Pinned entries waiting for their copy
  typedef struct {
    int        seq;
    int        due;
    mshr_idx_t copy_id;
    bit        requested;
  } copy_t;
  copy_t                     copy_list       [$];
  bit         [NumMshrs-1:0] copy_id_busy;

  // Fill reads from the MSHR side
  bit                        ar_pending;
  mshr_idx_t                 ar_pending_id;
  line_addr_t                ar_pending_addr;
  bit         [NumMshrs-1:0] read_id_busy;
  typedef struct {
    mshr_idx_t  id;
    line_addr_t line;
  } ar_expect_t;
  ar_expect_t ar_expect[$];

  // Memory model
  typedef struct {
    mem_id_t    id;
    line_addr_t line;
  } aw_t;
  typedef struct {
    beat_data_t data;
    beat_strb_t strb;
    logic       last;
  } wbeat_t;
  typedef struct {
    line_addr_t line;
    line_data_t data;
    line_strb_t strb;
    int         due;
    bit         err;
  } mem_write_t;
  typedef struct {
    mshr_idx_t  id;
    line_data_t data;
    int         due;
    int         beat;
    bit         err;
  } mem_read_t;
  typedef struct {
    mshr_idx_t  id;
    logic       beat;
    beat_data_t data;
    logic       err;
  } r_expect_t;

  aw_t        aw_queue         [        $];
  wbeat_t     w_queue          [        $];
  mem_write_t write_queue      [NumMemIds] [$];
  mem_read_t  read_list        [        $];
  r_expect_t  r_expect         [        $];
  line_addr_t err_expect       [        $];
  int         b_hold_id;
  int         r_hold_index;

  // Last lookup, for the pin one cycle later
  bit         last_hit_full;
  evict_idx_t last_hit_idx;
  int         last_lookup_pool;
  int         last_hit_seq;
  int         last_b_pool;
  int         last_b_cycle;

  int         cycle;
  int         passed;
  int         failed;
  int         allocs;
  int         out_allocs;
  int         reserved;
  int         writes_done;
  int         copies_done;
  int         fills_done;
  int         errors_seen;
  int         stall_writes;
  int         alloc_percent;
  bit         allow_new;

  lnd_evict #(
      .SliceIndex(SliceIndex)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tag_evict_lookup_addr_s1 (lookup_addr_s1),
      .evict_tag_match_s1       (match_s1),
      .evict_tag_free_count     (free_count),
      .tag_evict_alloc_valid_s2 (alloc_valid_s2),
      .tag_evict_alloc_s2       (alloc_s2),
      .evict_tag_alloc_idx_s2   (alloc_idx_s2),
      .tag_evict_reserve_s2     (reserve_s2),
      .tag_evict_out_alloc_valid(out_alloc_valid),
      .tag_evict_out_alloc_line (out_alloc_line),
      .evict_tag_out_alloc_idx  (out_alloc_idx),
      .tag_evict_data_valid_s6  (data_valid_s6),
      .tag_evict_data_idx_s6    (data_idx_s6),
      .tag_evict_data_s6        (data_s6),
      .tag_evict_strb_s6        (strb_s6),
      .evict_tag_retire_valid   (retire_valid),
      .evict_tag_retire_idx     (retire_idx),
      .evict_live               (live),
      .mshr_evict_pin_valid     (pin_valid),
      .mshr_evict_pin_idx       (pin_idx),
      .mshr_evict_copy_valid    (copy_req_valid),
      .mshr_evict_copy_idx      (copy_req_idx),
      .mshr_evict_copy_mshr     (copy_req_mshr),
      .evict_mshr_copy_valid    (copy_valid),
      .evict_mshr_copy_mshr     (copy_mshr),
      .evict_mshr_copy_data     (copy_data),
      .mshr_evict_ar_valid      (ar_valid),
      .evict_mshr_ar_ready      (ar_ready),
      .mshr_evict_ar_addr       (ar_addr),
      .mshr_evict_ar_id         (ar_id),
      .evict_mshr_r_valid       (r_valid),
      .evict_mshr_r_id          (r_id),
      .evict_mshr_r_beat        (r_beat),
      .evict_mshr_r_data        (r_data),
      .evict_mshr_r_err         (r_err),
      .evict_ctrl_wb_err_valid  (wb_err_valid),
      .evict_ctrl_wb_err        (wb_err),
      .m_axi_awvalid            (awvalid),
      .m_axi_awready            (awready),
      .m_axi_awid               (awid),
      .m_axi_awaddr             (awaddr),
      .m_axi_awlen              (awlen),
      .m_axi_awsize             (awsize),
      .m_axi_awburst            (awburst),
      .m_axi_awcache            (awcache),
      .m_axi_awprot             (awprot),
      .m_axi_wvalid             (wvalid),
      .m_axi_wready             (wready),
      .m_axi_wdata              (wdata),
      .m_axi_wstrb              (wstrb),
      .m_axi_wlast              (wlast),
      .m_axi_bvalid             (bvalid),
      .m_axi_bready             (bready),
      .m_axi_bid                (bid),
      .m_axi_bresp              (bresp),
      .m_axi_arvalid            (arvalid),
      .m_axi_arready            (arready),
      .m_axi_arid               (arid),
      .m_axi_araddr             (araddr),
      .m_axi_arlen              (arlen),
      .m_axi_arsize             (arsize),
      .m_axi_arburst            (arburst),
      .m_axi_arcache            (arcache),
      .m_axi_arprot             (arprot),
      .m_axi_rvalid             (rvalid),
      .m_axi_rready             (rready),
      .m_axi_rid                (rid),
      .m_axi_rdata              (rdata),
      .m_axi_rresp              (rresp),
      .m_axi_rlast              (rlast)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Helpers
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  function automatic line_data_t random_line();
    line_data_t data;
    for (int word = 0; word < LineDataWidth / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic line_data_t merge(line_data_t old, line_data_t data, line_strb_t strb);
    line_data_t result;
    result = old;
    for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (strb[byte_index]) begin
        result[byte_index*8+:8] = data[byte_index*8+:8];
      end
    end
    return result;
  endfunction

  function automatic int pool_index(line_addr_t line);
    for (int index = 0; index < PoolLines; index++) begin
      if (pool[index] == line) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic bit masked_equal(line_data_t left, line_data_t right, line_strb_t strb);
    for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (strb[byte_index] && left[byte_index*8+:8] !== right[byte_index*8+:8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Lines of this slice, some pairs sharing an AXI ID
  task automatic make_pool();
    line_addr_t line;
    for (int index = 0; index < PoolLines; index++) begin
      if (index % 4 == 3) begin
        line = pool[index-1] ^ ((line_addr_t'(1) << 8) | (line_addr_t'(1) << 14));
      end else begin
        do begin line = {$urandom(), $urandom()};
            end while (slice_of(line) != slice_idx_t'(SliceIndex) || pool_index(line) >= 0);
      end
      pool[index] = line;
      mem_image[index] = random_line();
      exp_image[index] = mem_image[index];
    end
  endtask

  // Forget everything in flight, as a reset of the cache and DRAM controller does
  task automatic clear_models();
    for (int entry = 0; entry < NumEvict; entry++) begin
      entry_record[entry] = -1;
    end
    for (int index = 0; index < PoolLines; index++) begin
      latest_record[index] = -1;
      line_pending[index].delete();
      exp_image[index] = mem_image[index];
    end
    for (int id = 0; id < NumMemIds; id++) begin
      write_queue[id].delete();
    end
    data_queue.delete();
    reserved = 0;
    copy_list.delete();
    copy_id_busy = '0;
    read_id_busy = '0;
    ar_pending   = 1'b0;
    ar_expect.delete();
    aw_queue.delete();
    w_queue.delete();
    read_list.delete();
    r_expect.delete();
    err_expect.delete();
    b_hold_id = -1;
    r_hold_index = -1;
    last_hit_full = 1'b0;
    last_b_pool = -1;
    last_b_cycle = 0;
  endtask

  task automatic drive_idle();
    lookup_addr_s1 = '0;
    alloc_valid_s2 = 1'b0;
    alloc_s2 = '0;
    reserve_s2 = '0;
    out_alloc_valid = 1'b0;
    out_alloc_line = '0;
    data_valid_s6 = 1'b0;
    data_idx_s6 = '0;
    data_s6 = '0;
    strb_s6 = '0;
    pin_valid = 1'b0;
    pin_idx = '0;
    copy_req_valid = 1'b0;
    copy_req_idx = '0;
    copy_req_mshr = '0;
    ar_valid = 1'b0;
    ar_addr = '0;
    ar_id = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
  endtask

  // Outputs of the last clock edge
  task automatic observe();
    int seq;
    if (retire_valid) begin
      seq = entry_record[retire_idx];
      check(seq >= 0, "retirement of a free entry");
      if (seq >= 0) begin
        check(records[seq].b_sent, "retirement before the write-back's B");
        check(!records[seq].pinned, "retirement of a pinned entry");
        records[seq].retire_cycle = cycle;
        entry_record[retire_idx]  = -1;
      end
    end

    if (copy_valid) begin
      int found;
      found = -1;
      foreach (copy_list[index]) begin
        if (copy_list[index].requested && copy_list[index].copy_id == copy_mshr) begin
          found = index;
        end
      end
      check(found >= 0, "copy response without a request");
      if (found >= 0) begin
        seq = copy_list[found].seq;
        check(records[seq].has_data && records[seq].data_cycle < cycle,
              "copy response before the entry had its data");
        check(copy_data === records[seq].data, "copy data differs from the entry's line");
        records[seq].pinned = 1'b0;
        copy_id_busy[copy_mshr] = 1'b0;
        copy_list.delete(found);
        copies_done++;
      end
    end

    if (r_valid) begin
      check(r_expect.size() != 0, "fill beat without a memory beat");
      if (r_expect.size() != 0) begin
        r_expect_t expected;
        expected = r_expect.pop_front();
        check(
            r_id == expected.id && r_beat == expected.beat && r_data === expected.data
              && r_err == expected.err,
            "fill beat differs from the memory beat");
        if (r_beat) begin
          read_id_busy[r_id] = 1'b0;
          fills_done++;
        end
      end
    end

    if (wb_err_valid) begin
      check(err_expect.size() != 0, "write-back error without an error response");
      if (err_expect.size() != 0) begin
        check(wb_err.line_addr == err_expect.pop_front(), "write-back error with the wrong line");
        errors_seen++;
      end
    end
  endtask

  // Requests of the tag pipeline and the MSHRs
  task automatic drive_requests();
    int seq;
    int pool_pick;

    // Lookup of a pool line, sometimes of a line outside the pool, and often of
    // the line of a recent B to sweep the lookup across its retirement
    pool_pick = $urandom_range(PoolLines);
    if (last_b_pool >= 0 && cycle - last_b_cycle <= 6 && $urandom_range(1) == 0) begin
      pool_pick = last_b_pool;
    end
    last_lookup_pool = (pool_pick < PoolLines) ? pool_pick : -1;
    lookup_addr_s1 = (pool_pick < PoolLines) ? pool[pool_pick] : pool[0] ^ (line_addr_t'(1) << 20);

    // Allocation, always tried in the first cycle after a reset
    if (allow_new && free_count != 0 && (cycle == ResetCycle + ResetLength || $urandom_range(
            99
        ) < alloc_percent)) begin
      alloc_valid_s2 = 1'b1;
      alloc_s2.line_addr = pool[$urandom_range(PoolLines-1)];
      alloc_s2.partial = ($urandom_range(3) == 0);
    end

    // Reserve entries for read-outs, and allocate reserved ones for whole lines other than the
    // line allocated at S2, as the set hold of the tag pipeline keeps them apart
    if (allow_new && $urandom_range(7) == 0) begin
      int spare;
      spare = int'(free_count) - int'(alloc_valid_s2);
      if (spare > 0) begin
        reserve_s2 = (EvictIdxWidth + 1)'($urandom_range(spare < 3 ? spare : 3));
      end
    end
    if (reserved != 0 && $urandom_range(1) == 0) begin
      out_alloc_valid = 1'b1;
      do begin
        out_alloc_line = pool[$urandom_range(PoolLines-1)];
      end while (alloc_valid_s2 && out_alloc_line == alloc_s2.line_addr);
    end

    // Line data four cycles after allocation
    if (data_queue.size() != 0 && data_queue[0].due <= cycle) begin
      data_due_t due;
      due = data_queue.pop_front();
      seq = due.seq;
      data_valid_s6 = 1'b1;
      data_idx_s6 = evict_idx_t'(records[seq].idx);
      data_s6 = records[seq].data;
      strb_s6 = records[seq].partial ? records[seq].strb : line_strb_t'({$urandom(), $urandom()});
      records[seq].has_data = 1'b1;
      records[seq].data_cycle = cycle;
      exp_image[records[seq].pool] =
          merge(exp_image[records[seq].pool], records[seq].data, records[seq].strb);
    end

    // Pin after a full hit, unless the entry retired in the lookup cycle. A
    // retirement in the pin cycle itself is not looked at, as in the tag pipeline.
    if (last_hit_full && copy_id_busy != '1 && $urandom_range(3) != 0) begin
      seq = last_hit_seq;
      if (seq >= 0 && !records[seq].pinned) begin
        mshr_idx_t copy_id;
        do begin
          copy_id = mshr_idx_t'($urandom_range(NumMshrs - 1));
        end while (copy_id_busy[copy_id]);
        copy_id_busy[copy_id] = 1'b1;
        pin_valid = 1'b1;
        pin_idx = last_hit_idx;
        records[seq].pinned = 1'b1;
        copy_list.push_back('{seq: seq, due: cycle + 1 + $urandom_range(15), copy_id: copy_id,
                            requested: 1'b0});
      end
    end

    // Copy request of one pinned entry
    foreach (copy_list[index]) begin
      if (!copy_list[index].requested && copy_list[index].due <= cycle) begin
        copy_req_valid = 1'b1;
        copy_req_idx = evict_idx_t'(records[copy_list[index].seq].idx);
        copy_req_mshr = copy_list[index].copy_id;
        copy_list[index].requested = 1'b1;
        break;
      end
    end

    // Fill read, one per free MSHR index
    if (!ar_pending && allow_new && read_id_busy != '1 && $urandom_range(7) == 0) begin
      do begin
        ar_pending_id = mshr_idx_t'($urandom_range(NumMshrs - 1));
      end while (read_id_busy[ar_pending_id]);
      ar_pending_addr = pool[$urandom_range(PoolLines-1)] ^ (line_addr_t'($urandom_range(3)) << 24);
      read_id_busy[ar_pending_id] = 1'b1;
      ar_pending = 1'b1;
    end
    ar_valid = ar_pending;
    ar_id = ar_pending_id;
    ar_addr = ar_pending_addr;
  endtask

  // Memory model outputs
  task automatic drive_memory();
    int candidates[$];
    bit stall;
    stall   = (cycle >= StallStart && cycle < StallStart + StallCycles);

    awready = ($urandom_range(9) < 7);
    wready  = ($urandom_range(9) < 7);
    arready = !stall && ($urandom_range(9) < 7);

    // Pair AWs with their two W beats
    while (aw_queue.size() != 0 && w_queue.size() >= BeatsPerLine) begin
      aw_t aw;
      wbeat_t first;
      wbeat_t second;
      aw = aw_queue.pop_front();
      first = w_queue.pop_front();
      second = w_queue.pop_front();
      check(!first.last && second.last, "WLAST not on the second beat");
      write_queue[aw.id].push_back(
          '{line: aw.line, data: {second.data, first.data}, strb: {second.strb, first.strb},
          due: cycle + $urandom_range(MaxLatency, MinLatency), err: ($urandom_range(29) == 0)});
    end

    // B from any ID whose oldest write is done, held until taken
    if (b_hold_id < 0) begin
      for (int id = 0; id < NumMemIds; id++) begin
        if (write_queue[id].size() != 0 && write_queue[id][0].due <= cycle) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() != 0) begin
        b_hold_id = candidates[$urandom_range(candidates.size()-1)];
      end
    end
    if (b_hold_id >= 0) begin
      bvalid = 1'b1;
      bid = mem_id_t'(b_hold_id);
      bresp = write_queue[b_hold_id][0].err ? RespSlvErr : RespOkay;
    end

    // R beats of any due read, interleaved across IDs
    if (r_hold_index < 0) begin
      candidates.delete();
      foreach (read_list[index]) begin
        if (read_list[index].due <= cycle) begin
          candidates.push_back(index);
        end
      end
      if (candidates.size() != 0) begin
        r_hold_index = candidates[$urandom_range(candidates.size()-1)];
      end
    end
    if (r_hold_index >= 0) begin
      mem_read_t read;
      read = read_list[r_hold_index];
      rvalid = 1'b1;
      rid = MemIdWidth'(read.id);
      rdata = read.data[read.beat*DataWidth+:DataWidth];
      rresp = read.err ? RespSlvErr : RespOkay;
      rlast = (read.beat == BeatsPerLine - 1);
    end
  endtask

  // Transfers at the coming clock edge
  task automatic take_transfers();
    int seq;
    int index;

    // Lookup against the records
    if (last_lookup_pool >= 0) begin
      seq = latest_record[last_lookup_pool];
      if (seq >= 0 && records[seq].retire_cycle >= cycle) begin
        bit hit;
        bit right;
        hit = match_s1.hit_full || match_s1.hit_partial;
        right = (match_s1.idx == evict_idx_t'(records[seq].idx))
            && (match_s1.hit_partial == records[seq].partial)
            && (match_s1.hit_full == !records[seq].partial);
        if (!records[seq].b_sent) begin
          check(hit && right, "lookup missed the youngest entry of the line");
        end else begin
          check(!hit || right, "lookup found an entry other than the youngest");
        end
      end else begin
        check(!match_s1.hit_full && !match_s1.hit_partial,
              "lookup hit a line whose youngest entry retired");
      end
    end else begin
      check(!match_s1.hit_full && !match_s1.hit_partial, "lookup hit a line never allocated");
    end
    last_hit_full = match_s1.hit_full && !(retire_valid && retire_idx == match_s1.idx);
    last_hit_idx  = match_s1.idx;
    last_hit_seq  = entry_record[match_s1.idx];

    // Allocation
    if (alloc_valid_s2) begin
      check(entry_record[alloc_idx_s2] < 0, "allocation of a live entry");
      seq = record_count++;
      records[seq].idx = alloc_idx_s2;
      records[seq].pool = pool_index(alloc_s2.line_addr);
      records[seq].partial = alloc_s2.partial;
      records[seq].data = random_line();
      records[seq].strb = alloc_s2.partial ? line_strb_t'({$urandom(), $urandom()}) : '1;
      records[seq].has_data = 1'b0;
      records[seq].data_cycle = 0;
      records[seq].b_sent = 1'b0;
      records[seq].retire_cycle = Cycles + DrainCycles + 1000;
      records[seq].pinned = 1'b0;
      entry_record[alloc_idx_s2] = seq;
      latest_record[records[seq].pool] = seq;
      line_pending[records[seq].pool].push_back(seq);
      data_queue.push_back('{seq: seq, due: cycle + DataDelay});
      allocs++;
    end

    // Allocation of a reserved entry for a whole line
    if (out_alloc_valid) begin
      check(entry_record[out_alloc_idx] < 0, "read-out allocation of a live entry");
      check(!alloc_valid_s2 || out_alloc_idx != alloc_idx_s2,
            "read-out and S2 allocations of one entry");
      seq = record_count++;
      records[seq].idx = out_alloc_idx;
      records[seq].pool = pool_index(out_alloc_line);
      records[seq].partial = 1'b0;
      records[seq].data = random_line();
      records[seq].strb = '1;
      records[seq].has_data = 1'b0;
      records[seq].data_cycle = 0;
      records[seq].b_sent = 1'b0;
      records[seq].retire_cycle = Cycles + DrainCycles + 1000;
      records[seq].pinned = 1'b0;
      entry_record[out_alloc_idx] = seq;
      latest_record[records[seq].pool] = seq;
      line_pending[records[seq].pool].push_back(seq);
      data_queue.push_back('{seq: seq, due: cycle + DataDelay});
      out_allocs++;
    end
    reserved = reserved + int'(reserve_s2) - int'(out_alloc_valid);

    // Fill request into the design
    if (ar_valid && ar_ready) begin
      ar_expect.push_back('{id: ar_id, line: ar_addr});
      ar_pending = 1'b0;
    end

    // Memory side
    if (awvalid && awready) begin
      aw_queue.push_back('{id: awid, line: awaddr[AddrWidth-1:LineOffsetBits]});
    end
    if (wvalid && wready) begin
      w_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
    end
    if (arvalid && arready) begin
      check(ar_expect.size() != 0, "AR without a fill request");
      if (ar_expect.size() != 0) begin
        ar_expect_t expected;
        expected = ar_expect.pop_front();
        check(arid == MemIdWidth'(expected.id) && araddr == {expected.line, LineOffsetBits'(0)},
              "AR differs from the fill request");
        read_list.push_back('{id: expected.id, data: random_line(),
                            due: cycle + $urandom_range(MaxLatency, MinLatency), beat: 0,
                            err: ($urandom_range(29) == 0)});
      end
    end

    // Apply a write at its B and check same-line order
    if (bvalid && bready) begin
      mem_write_t write;
      write = write_queue[b_hold_id].pop_front();
      index = pool_index(write.line);
      check(index >= 0 && line_pending[index].size() != 0, "write-back of an unknown line");
      if (index >= 0 && line_pending[index].size() != 0) begin
        seq = line_pending[index].pop_front();
        check(write.strb == records[seq].strb && masked_equal(
              write.data, records[seq].data, records[seq].strb),
              "write-back out of allocation order, or with other data");
        records[seq].b_sent = 1'b1;
        last_b_pool = index;
        last_b_cycle = cycle;
        mem_image[index] = merge(mem_image[index], write.data, write.strb);
      end
      if (write.err) begin
        err_expect.push_back(write.line);
      end
      if (cycle >= StallStart && cycle < StallStart + StallCycles) begin
        stall_writes++;
      end
      writes_done++;
      b_hold_id = -1;
    end

    if (rvalid && rready) begin
      r_expect.push_back('{id: read_list[r_hold_index].id, beat: read_list[r_hold_index].beat[0],
                         data: rdata, err: read_list[r_hold_index].err});
      read_list[r_hold_index].beat++;
      if (read_list[r_hold_index].beat == BeatsPerLine) begin
        read_list.delete(r_hold_index);
      end
      r_hold_index = -1;
    end
  endtask

  // Traffic phases: busy lines keep several entries per line, sparse ones let
  // the youngest entry of a line reach its B while lookups still find it
  task automatic run_cycle(bit wait_edge);
    if (wait_edge) begin
      @(negedge clk);
    end
    case ((cycle / PhaseCycles) % 3)
      0: alloc_percent = 60;
      1: alloc_percent = 20;
      default: alloc_percent = 4;
    endcase
    observe();
    drive_idle();
    drive_requests();
    drive_memory();
    #1;
    take_transfers();
    cycle++;
  endtask

  initial begin
    int seed;
    bit drained;
    passed = 0;
    failed = 0;
    allocs = 0;
    out_allocs = 0;
    writes_done = 0;
    copies_done = 0;
    fills_done = 0;
    errors_seen = 0;
    stall_writes = 0;
    record_count = 0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("evict: slice %0d, seed %0d", SliceIndex, seed);
    make_pool();
    clear_models();
    drive_idle();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    allow_new = 1'b1;
    while (cycle < Cycles) begin
      if (record_count > MaxRecords - 10) begin
        allow_new = 1'b0;
      end

      // Reset in mid-traffic, then an allocation in the first cycle after it
      if (cycle == ResetCycle) begin
        @(negedge clk);
        drive_idle();
        rst_n = 1'b0;
        #1;
        check(!awvalid && !wvalid && !arvalid && !bready && !rready,
              "valid or ready high in reset");
        repeat (2) @(negedge clk);
        check(free_count == (EvictIdxWidth + 1)'(NumEvict) && live == '0, "entries live in reset");
        clear_models();
        rst_n = 1'b1;
        cycle += ResetLength;
        $display("evict: reset in mid-traffic at cycle %0d", ResetCycle);
        run_cycle(1'b0);
        continue;
      end

      run_cycle(1'b1);
      if (cycle % 5000 == 0) begin
        $display(
            "evict: cycle %0d, %0d allocations, %0d write-backs, %0d copies, %0d fills, %0d errors",
            cycle, allocs, writes_done, copies_done, fills_done, errors_seen);
      end
    end

    // Drain every entry
    allow_new = 1'b0;
    drained   = 1'b0;
    for (int step = 0; step < DrainCycles && !drained; step++) begin
      run_cycle(1'b1);
      drained = (live == '0) && (copy_list.size() == 0) && (read_id_busy == '0)
          && (data_queue.size() == 0) && !ar_pending;
    end
    if (!drained) begin
      $display("evict: reads %0d, ar_expect %0d, r_hold %0d", read_list.size(), ar_expect.size(),
               r_hold_index);
      $display("evict: after the drain live %h, %0d copies, fills %h, %0d data, AR %0b", live,
               copy_list.size(), read_id_busy, data_queue.size(), ar_pending);
    end
    check(drained, "entries, copies or fills left after the drain");
    check(free_count == (EvictIdxWidth + 1)'(NumEvict), "free count not back to every entry");
    check(err_expect.size() == 0, "write-back errors never reported");
    check(r_expect.size() == 0, "fill beats never delivered");
    for (int index = 0; index < PoolLines; index++) begin
      check(line_pending[index].size() == 0, "write-backs never reached memory");
      check(mem_image[index] === exp_image[index], "memory image differs from the model");
    end
    check(stall_writes >= MinStallWrites, "write-backs waited behind stalled fills");
    check(
        allocs > 3000 && out_allocs > 500 && copies_done > 200 && fills_done > 500
          && errors_seen > 20,
        "too little traffic");

    $display(
        "evict: %0d allocations, %0d of reserved entries, %0d write-backs (%0d while AR stalled), %0d copies, %0d fills, %0d errors",
        allocs, out_allocs, writes_done, stall_writes, copies_done, fills_done, errors_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "evict: FAIL");
    end
    $finish;
  end

endmodule
