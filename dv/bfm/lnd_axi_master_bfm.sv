// AXI4 master model

module lnd_axi_master_bfm #(
    parameter int PortIndex = 0,
    parameter int IdWidth   = 8,
    parameter int AddrWidth = 40,
    parameter int DataWidth = 256,
    parameter int UserWidth = 5
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   awvalid,
    input  logic                   awready,
    output logic [    IdWidth-1:0] awid,
    output logic [  AddrWidth-1:0] awaddr,
    output logic [            7:0] awlen,
    output logic [            2:0] awsize,
    output logic [            1:0] awburst,
    output logic                   awlock,
    output logic [            3:0] awcache,
    output logic [            2:0] awprot,
    output logic [            3:0] awqos,
    output logic [            3:0] awregion,
    output logic [  UserWidth-1:0] awuser,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [  DataWidth-1:0] wdata,
    output logic [DataWidth/8-1:0] wstrb,
    output logic                   wlast,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [    IdWidth-1:0] bid,
    input  logic [            1:0] bresp,
    output logic                   arvalid,
    input  logic                   arready,
    output logic [    IdWidth-1:0] arid,
    output logic [  AddrWidth-1:0] araddr,
    output logic [            7:0] arlen,
    output logic [            2:0] arsize,
    output logic [            1:0] arburst,
    output logic                   arlock,
    output logic [            3:0] arcache,
    output logic [            2:0] arprot,
    output logic [            3:0] arqos,
    output logic [            3:0] arregion,
    output logic [  UserWidth-1:0] aruser,
    input  logic                   rvalid,
    output logic                   rready,
    input  logic [    IdWidth-1:0] rid,
    input  logic [  DataWidth-1:0] rdata,
    input  logic [            1:0] rresp,
    input  logic                   rlast
);

  localparam int StrbWidth = DataWidth / 8;
  localparam int NumIds = 2 ** IdWidth;
  localparam int LineBytes = 64;
  localparam int PageBytes = 4096;
  localparam int MaxSize = $clog2(StrbWidth);
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [StrbWidth-1:0] strb_t;
  typedef logic [IdWidth-1:0] id_t;
  typedef logic [UserWidth-1:0] user_t;

  // One burst, its beats and its timing in cycles
  class burst_c;
    int handle;
    bit write;
    id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] kind;
    logic lock;
    user_t user;
    addr_t beat_addr[$];
    strb_t beat_lanes[$];
    data_t data[$];
    strb_t strb[$];
    logic [1:0] resp[$];
    longint beat_cycle[$];
    int beat_req[$];
    logic [AddrWidth-7:0] req_line[$];
    int req_last_beat[$];
    bit req_after_wrap[$];
    int unsigned req_handle[$];
    longint queued_cycle;
    longint addr_cycle;
    longint wlast_cycle;
    longint done_cycle;
    int beats_sent;
    int beats_received;
    bit addr_done;
    bit done;
    bit aborted;
    bit keep;
    logic [1:0] bresp;
  endclass

  // Knobs, set by the testbench between phases
  int cfg_ar_gap_pct = 0;
  int cfg_aw_gap_pct = 0;
  int cfg_w_gap_pct = 0;
  int cfg_gap_max = 4;
  int cfg_rready_pct = 100;
  int cfg_bready_pct = 100;
  int cfg_max_rd = 64;
  int cfg_max_wr = 32;
  bit cfg_w_early = 0;
  int cfg_stall_limit = 20000;
  int cfg_age_limit = 50000;
  bit cfg_report = 1;
  bit cfg_random_attrs = 1;
  bit cfg_write_stream_per_id = 0;
  bit cfg_read_stream_per_id = 1;
  bit cfg_line_only = 0;
  bit cfg_check_line_interleave = 1;
  bit cfg_track_completed = 0;
  bit cfg_id_from_line = 0;
  bit cfg_beat_requests = 0;
  longint cfg_trace_line = -1;

  // Reference model, set by the testbench
  lnd_ref_model_pkg::lnd_ref_model model;

  // Random traffic shape
  int cfg_write_pct = 50;
  int cfg_incr_pct = 70;
  int cfg_wrap_pct = 15;
  int cfg_max_len = 15;
  int cfg_narrow_pct = 30;
  int cfg_unaligned_pct = 30;
  int cfg_partial_strb_pct = 25;
  int cfg_lock_pct = 0;
  int cfg_id_min = 0;
  int cfg_id_max = 15;
  logic [7:0] cfg_parts = 8'h01;
  int cfg_stash_pct = 0;
  int cfg_stash_full_pct = 75;
  int cfg_consume_pct = 0;

  // Bookkeeping
  longint cycle = 0;
  int next_handle = 1;
  int errors = 0;
  int rd_outstanding = 0;
  int wr_outstanding = 0;
  longint bursts_done = 0;
  longint reads_done = 0;
  longint writes_done = 0;
  longint r_beats = 0;
  longint w_beats = 0;
  longint lines_done = 0;
  longint stash_full_bursts = 0;
  longint consume_bursts = 0;
  int check_fails = 0;
  longint last_progress = 0;
  burst_c pool[int];
  burst_c live[int];
  int completed[$];
  burst_c ar_q[$];
  burst_c aw_q[$];
  burst_c w_q[$];
  burst_c rd_pend[NumIds][$];
  burst_c wr_pend[NumIds][$];
  burst_c ar_cur;
  burst_c aw_cur;
  burst_c w_cur;
  int ar_gap = 0;
  int aw_gap = 0;
  int w_gap = 0;
  bit r_mid_line = 0;
  id_t r_last_id = '0;

  // Report a protocol or data error
  function automatic void fail(string what);
    errors++;
    $display("ERROR: axi master %0d: %s (cycle %0d, time %0t)", PortIndex, what, cycle, $time);
  endfunction

  // Byte lanes from the lowest byte of an address to the top of its size window
  function automatic strb_t lanes_of(addr_t address, int size);
    int lower;
    int upper;
    strb_t lanes;
    lower = int'(address % StrbWidth);
    upper = int'(((address >> size) << size) % StrbWidth) + (1 << size) - 1;
    lanes = '0;
    for (int lane = lower; lane <= upper; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // Address of each beat as AXI4 defines it
  function automatic void plan_beats(burst_c b);
    addr_t aligned;
    addr_t wrap_bytes;
    addr_t wrap_base;
    addr_t address;
    int beats;
    beats = int'(b.len) + 1;
    aligned = (b.addr >> b.size) << b.size;
    wrap_bytes = addr_t'(beats) << b.size;
    wrap_base = b.addr & ~(wrap_bytes - 1);
    b.beat_addr.delete();
    b.beat_lanes.delete();
    for (int beat = 0; beat < beats; beat++) begin
      case (b.kind)
        BurstFixed: address = b.addr;
        BurstWrap:
        address = wrap_base + ((b.addr - wrap_base + (addr_t'(beat) << b.size)) & (wrap_bytes - 1));
        default: address = (beat == 0) ? b.addr : aligned + (addr_t'(beat) << b.size);
      endcase
      b.beat_addr.push_back(address);
      b.beat_lanes.push_back(lanes_of(address, int'(b.size)));
    end

    // Group beats into line requests: one per line, or one per beat of a FIXED burst. A WRAP
    // burst over several lines that wraps back into its first line makes a second request
    // there, while a WRAP inside one line is one request. A plain memory makes each beat its
    // own request (cfg_beat_requests).
    b.beat_req.delete();
    b.req_line.delete();
    b.req_last_beat.delete();
    b.req_after_wrap.delete();
    for (int beat = 0; beat < beats; beat++) begin
      int request;
      bit after_wrap;
      after_wrap = b.kind == BurstWrap && wrap_bytes > LineBytes && b.beat_addr[beat] < b.addr &&
          b.beat_addr[beat][AddrWidth-1:6] == b.addr[AddrWidth-1:6];
      request = -1;
      if (b.kind != BurstFixed && !cfg_beat_requests) begin
        foreach (b.req_line[known]) begin
          if (b.req_line[known] == b.beat_addr[beat][AddrWidth-1:6] &&
              b.req_after_wrap[known] == after_wrap) begin
            request = known;
          end
        end
      end
      if (request < 0) begin
        request = b.req_line.size();
        b.req_line.push_back(b.beat_addr[beat][AddrWidth-1:6]);
        b.req_last_beat.push_back(beat);
        b.req_after_wrap.push_back(after_wrap);
      end
      b.beat_req.push_back(request);
      b.req_last_beat[request] = beat;
    end
  endfunction

  // Whether a burst is legal AXI4 for this bus
  function automatic bit legal(burst_c b);
    addr_t aligned;
    addr_t last_byte;
    if (int'(b.size) > MaxSize) return 0;
    aligned = (b.addr >> b.size) << b.size;
    case (b.kind)
      BurstFixed: return b.len < 16;
      BurstWrap:
      return (b.len == 1 || b.len == 3 || b.len == 7 || b.len == 15) && aligned == b.addr;
      BurstIncr: begin
        last_byte = aligned + ((addr_t'(b.len) + 1) << b.size) - 1;
        return (last_byte / PageBytes) == (b.addr / PageBytes);
      end
      default: return 0;
    endcase
  endfunction

  // Create a burst with random data and strobes on every lane it may use
  function automatic int new_burst(bit write, id_t id, addr_t addr, int len, int size,
                                   logic [1:0] kind, user_t user);
    burst_c b;
    b = new();
    b.handle = next_handle++;
    b.write = write;
    b.id = id;
    b.addr = addr;
    b.len = 8'(len);
    b.size = 3'(size);
    b.kind = kind;
    b.lock = 1'b0;
    b.user = user;
    b.keep = 1'b1;
    b.bresp = 2'b00;
    if (!legal(b))
      fail($sformatf(
           "illegal burst built: addr %h len %0d size %0d burst %0d", addr, len, size, kind));
    plan_beats(b);
    for (int beat = 0; beat <= len; beat++) begin
      b.data.push_back(write ? random_data() : '0);
      b.strb.push_back(write ? b.beat_lanes[beat] : '0);
    end
    pool[b.handle] = b;
    return b.handle;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int word = 0; word < DataWidth / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Replace one write beat; strobes outside the beat's lanes are dropped
  function automatic void set_beat(int handle, int beat, data_t data, strb_t strb);
    burst_c b;
    b = pool[handle];
    b.data[beat] = data;
    b.strb[beat] = strb & b.beat_lanes[beat];
  endfunction

  function automatic void set_lock(int handle, logic lock);
    pool[handle].lock = lock;
  endfunction

  // Whether a burst's results stay until release_burst
  function automatic void set_keep(int handle, bit keep);
    pool[handle].keep = keep;
  endfunction

  // Queue a burst for issue
  function automatic void submit(int handle);
    burst_c b;
    b = pool[handle];
    b.queued_cycle = cycle;
    if (live.size() == 0) last_progress = cycle;
    live[handle] = b;
    if (b.write) begin
      aw_q.push_back(b);
      w_q.push_back(b);
    end else begin
      ar_q.push_back(b);
    end
  endfunction

  // Wait until a burst has completed or been abandoned by reset
  task automatic wait_done(int handle);
    burst_c b;
    if (!pool.exists(handle)) return;
    b = pool[handle];
    while (!b.done && !b.aborted) @(posedge clk);
  endtask

  // Results of a completed burst
  function automatic bit is_done(int handle);
    return pool[handle].done;
  endfunction

  function automatic bit is_aborted(int handle);
    return pool[handle].aborted;
  endfunction

  function automatic data_t get_data(int handle, int beat);
    return pool[handle].data[beat];
  endfunction

  function automatic strb_t get_lanes(int handle, int beat);
    return pool[handle].beat_lanes[beat];
  endfunction

  function automatic addr_t get_beat_addr(int handle, int beat);
    return pool[handle].beat_addr[beat];
  endfunction

  function automatic logic [1:0] get_resp(int handle, int beat);
    return pool[handle].resp[beat];
  endfunction

  function automatic logic [1:0] get_bresp(int handle);
    return pool[handle].bresp;
  endfunction

  function automatic longint get_addr_cycle(int handle);
    return pool[handle].addr_cycle;
  endfunction

  function automatic longint get_first_cycle(int handle);
    return pool[handle].beat_cycle[0];
  endfunction

  function automatic longint get_done_cycle(int handle);
    return pool[handle].done_cycle;
  endfunction

  // Worst response of a burst
  function automatic logic [1:0] get_worst_resp(int handle);
    burst_c b;
    logic [1:0] worst;
    b = pool[handle];
    if (b.write) return b.bresp;
    worst = 2'b00;
    foreach (b.resp[beat]) if (b.resp[beat] != 2'b00 && worst == 2'b00) worst = b.resp[beat];
    return worst;
  endfunction

  function automatic void release_burst(int handle);
    pool.delete(handle);
  endfunction

  // Blocking write with random data
  task automatic write(input id_t id, input addr_t addr, input int len, input int size,
                       input logic [1:0] kind, input user_t user, output logic [1:0] resp);
    int handle;
    handle = new_burst(1'b1, id, addr, len, size, kind, user);
    submit(handle);
    wait_done(handle);
    resp = get_bresp(handle);
    release_burst(handle);
  endtask

  // Blocking read
  task automatic read(input id_t id, input addr_t addr, input int len, input int size,
                      input logic [1:0] kind, input user_t user, output logic [1:0] resp);
    int handle;
    handle = new_burst(1'b0, id, addr, len, size, kind, user);
    submit(handle);
    wait_done(handle);
    resp = get_worst_resp(handle);
    release_burst(handle);
  endtask

  // Blocking whole-line write with given data and strobes
  task automatic write_line(input id_t id, input addr_t addr, input user_t user,
                            input logic [2*DataWidth-1:0] data, input logic [2*StrbWidth-1:0] strb,
                            output logic [1:0] resp);
    int handle;
    handle = new_burst(1'b1, id, addr & ~addr_t'(LineBytes - 1), 1, MaxSize, BurstIncr, user);
    set_beat(handle, 0, data[DataWidth-1:0], strb[StrbWidth-1:0]);
    set_beat(handle, 1, data[2*DataWidth-1:DataWidth], strb[2*StrbWidth-1:StrbWidth]);
    submit(handle);
    wait_done(handle);
    resp = get_bresp(handle);
    release_burst(handle);
  endtask

  // Blocking whole-line read
  task automatic read_line(input id_t id, input addr_t addr, input user_t user,
                           output logic [2*DataWidth-1:0] data, output logic [1:0] resp);
    int handle;
    handle = new_burst(1'b0, id, addr & ~addr_t'(LineBytes - 1), 1, MaxSize, BurstIncr, user);
    submit(handle);
    wait_done(handle);
    data = {get_data(handle, 1), get_data(handle, 0)};
    resp = get_worst_resp(handle);
    release_burst(handle);
  endtask

  // Random legal burst inside [base, base + span)
  function automatic int random_burst(bit write, addr_t base, addr_t span);
    logic [1:0] kind;
    int size;
    int len;
    int pick;
    int part;
    addr_t addr;
    addr_t first;
    addr_t last;
    addr_t wrap_bytes;
    user_t user;
    id_t id;
    int handle;
    int full_lines;
    burst_c b;

    // Choose kind, size and length
    if (cfg_line_only) begin
      addr = base + (addr_t'({$urandom(), $urandom()}) % span);
      addr = addr & ~addr_t'(LineBytes - 1);
      do part = $urandom_range(7); while (!cfg_parts[part]);
      if (cfg_id_from_line) id = id_t'(addr[AddrWidth-1:6] % (cfg_id_max + 1));
      else id = id_t'($urandom_range(cfg_id_max, cfg_id_min));
      handle = new_burst(write, id, addr, 1, MaxSize, BurstIncr, user_t'(part));
      if (write && $urandom_range(99) < cfg_partial_strb_pct) begin
        set_beat(handle, 0, pool[handle].data[0], strb_t'({$urandom(), $urandom()}));
        set_beat(handle, 1, pool[handle].data[1], strb_t'({$urandom(), $urandom()}));
      end
      return handle;
    end
    pick = $urandom_range(99);
    kind = pick < cfg_incr_pct ? BurstIncr : pick < cfg_incr_pct + cfg_wrap_pct ? BurstWrap :
        BurstFixed;
    size = ($urandom_range(99) < cfg_narrow_pct) ? $urandom_range(MaxSize - 1) : MaxSize;
    case (kind)
      BurstWrap: len = (2 << $urandom_range(3)) - 1;
      BurstFixed: len = $urandom_range(cfg_max_len < 15 ? cfg_max_len : 15);
      default: len = $urandom_range(cfg_max_len);
    endcase

    // Choose an address and keep the burst inside the page and the window
    addr = base + (addr_t'({$urandom(), $urandom()}) % span);
    if (kind == BurstWrap || $urandom_range(99) >= cfg_unaligned_pct) addr = (addr >> size) << size;
    if (kind == BurstWrap) begin
      wrap_bytes = addr_t'(len + 1) << size;
      first = addr & ~(wrap_bytes - 1);
      last = first + wrap_bytes - 1;
    end else if (kind == BurstIncr) begin
      first = (addr >> size) << size;
      while (len > 0 && ((first + (addr_t'(len + 1) << size) - 1) / PageBytes != addr / PageBytes ||
                         first + (addr_t'(len + 1) << size) > base + span))
      len = len / 2;
      last = first + (addr_t'(len + 1) << size) - 1;
    end else begin
      first = addr;
      last  = ((addr >> size) << size) + (addr_t'(1) << size) - 1;
    end
    if (first < base || last >= base + span || (kind == BurstIncr &&
                                                 last / PageBytes != addr / PageBytes)) begin
      kind = BurstIncr;
      len  = 0;
      size = 0;
    end

    // Choose ID and sideband
    do part = $urandom_range(7); while (!cfg_parts[part]);
    user = user_t'(part);
    if (write && $urandom_range(99) < cfg_stash_pct) user[3] = 1'b1;
    if (!write && $urandom_range(99) < cfg_consume_pct) user[4] = 1'b1;

    // Most stash writes cover whole lines: full beats from a line boundary, one to four lines
    full_lines = 0;
    if (user[3] && $urandom_range(99) < cfg_stash_full_pct) begin
      full_lines = $urandom_range(4, 1);
      first = (base + (addr_t'({$urandom(), $urandom()}) % span)) & ~addr_t'(LineBytes - 1);
      while (full_lines > 1 &&
             ((first + addr_t'(full_lines * LineBytes) - 1) / PageBytes != first / PageBytes ||
              first + addr_t'(full_lines * LineBytes) > base + span)) begin
        full_lines--;
      end
      if (first < base || first + LineBytes > base + span) full_lines = 0;
      if (full_lines > 0) begin
        kind = BurstIncr;
        size = MaxSize;
        len  = full_lines * LineBytes / StrbWidth - 1;
        addr = first;
        stash_full_bursts++;
      end
    end
    if (user[4]) consume_bursts++;
    handle = new_burst(write, id_t'($urandom_range(cfg_id_max, cfg_id_min)), addr, len, size, kind,
                       user);
    b = pool[handle];
    b.lock = ($urandom_range(99) < cfg_lock_pct);

    // Thin out the strobes of some beats
    if (write && full_lines == 0) begin
      foreach (b.strb[beat]) begin
        if ($urandom_range(99) < cfg_partial_strb_pct) begin
          b.strb[beat] = b.beat_lanes[beat] & strb_t'({$urandom(), $urandom()});
        end
      end
    end
    return handle;
  endfunction

  // Issue random bursts in a window and wait for all of them
  task automatic random_traffic(input int count, input addr_t base, input addr_t span);
    burst_c bursts[$];
    int handle;
    for (int n = 0; n < count; n++) begin
      handle = random_burst($urandom_range(99) < cfg_write_pct, base, span);
      pool[handle].keep = 1'b0;
      bursts.push_back(pool[handle]);
      submit(handle);

      // Keep the issue queues short, so that issue order follows time
      while (ar_q.size() + aw_q.size() > 4 && rst_n) @(posedge clk);
      if (!rst_n) break;
    end
    foreach (bursts[n]) while (!bursts[n].done && !bursts[n].aborted) @(posedge clk);
  endtask

  // Wait until nothing is queued or outstanding
  task automatic wait_idle();
    while (live.size() != 0) @(posedge clk);
  endtask

  // Reference model streams: writes of a port are ordered, reads of one ID never go back
  function automatic int write_stream(burst_c b);
    return cfg_write_stream_per_id ? 4096 + PortIndex * NumIds + int'(b.id) : PortIndex;
  endfunction

  function automatic int read_stream(burst_c b);
    return cfg_read_stream_per_id ? 1024 + PortIndex * NumIds + int'(b.id) : -1;
  endfunction

  function automatic bit reporting();
    return cfg_report && model != null;
  endfunction

  // Line request of a beat as line-wide strobes and data
  function automatic lnd_pkg::line_strb_t beat_line_strb(burst_c b, int beat, strb_t strb);
    return lnd_pkg::line_strb_t'(strb) << (b.beat_addr[beat][5] * StrbWidth);
  endfunction

  function automatic lnd_pkg::line_data_t beat_line_data(burst_c b, int beat, data_t data);
    return lnd_pkg::line_data_t'(data) << (b.beat_addr[beat][5] * DataWidth);
  endfunction

  // Read address accepted: open one model read per line request
  function automatic void report_read_issue(burst_c b);
    if (!reporting()) return;
    b.req_handle.delete();
    foreach (b.req_line[request]) begin
      b.req_handle.push_back(model.read_issue(
                             lnd_pkg::line_addr_t'(b.req_line[request]),
                             lnd_ref_model_pkg::cycle_t'(b.addr_cycle),
                             read_stream(
                                 b
                             ),
                             b.user[4]
                             ));
    end
    foreach (b.req_line[request]) begin
      if (longint'(b.req_line[request]) == cfg_trace_line) begin
        $display(
            "trace: cycle %0d port %0d read %0d ID %h addr %h len %0d size %0d burst %0d user %h",
            b.addr_cycle, PortIndex, b.req_handle[request], b.id, b.addr, b.len, b.size, b.kind,
            b.user);
      end
    end
  endfunction

  // Read beat taken: check its lanes, close its line request after its last beat
  function automatic void report_read_beat(burst_c b, int beat);
    int request;
    lnd_pkg::line_strb_t strb;
    if (!reporting()) return;
    request = b.beat_req[beat];
    strb = beat_line_strb(b, beat, b.beat_lanes[beat]);
    if (b.resp[beat] != 2'b00) begin
      model.read_skip(b.req_handle[request], strb);
    end else if (!model.read_check(
            b.req_handle[request],
            strb,
            beat_line_data(
                b, beat, b.data[beat]
            ),
            lnd_ref_model_pkg::cycle_t'(cycle)
        )) begin
      check_fails++;
      fail($sformatf(
           "read ID %h addr %h beat %0d differs from the reference model", b.id, b.addr, beat));
    end
    if (b.req_last_beat[request] == beat) begin
      model.read_complete(b.req_handle[request], lnd_ref_model_pkg::cycle_t'(cycle));
      lines_done++;
    end
    if (longint'(b.req_line[request]) == cfg_trace_line) begin
      $display("trace: cycle %0d port %0d read %0d beat %0d lanes %h data %h resp %0d", cycle,
               PortIndex, b.req_handle[request], beat, b.beat_lanes[beat], b.data[beat],
               b.resp[beat]);
    end
  endfunction

  // Write address accepted: open one model write per line request with all its bytes
  function automatic void report_write_issue(burst_c b);
    lnd_pkg::line_data_t data[$];
    lnd_pkg::line_strb_t strb[$];
    if (!reporting()) return;
    foreach (b.req_line[request]) begin
      data.push_back('0);
      strb.push_back('0);
    end
    foreach (b.beat_req[beat]) begin
      lnd_pkg::line_strb_t beat_strb;
      lnd_pkg::line_data_t beat_data;
      beat_strb = beat_line_strb(b, beat, b.strb[beat]);
      beat_data = beat_line_data(b, beat, b.data[beat]);
      for (int index = 0; index < lnd_pkg::LineBytes; index++) begin
        if (beat_strb[index]) data[b.beat_req[beat]][index*8+:8] = beat_data[index*8+:8];
      end
      strb[b.beat_req[beat]] |= beat_strb;
    end
    b.req_handle.delete();
    foreach (b.req_line[request]) begin
      b.req_handle.push_back(model.write_issue(
                             lnd_pkg::line_addr_t'(b.req_line[request]),
                             data[request],
                             strb[request],
                             lnd_ref_model_pkg::cycle_t'(b.addr_cycle),
                             write_stream(
                                 b)
                             ));
    end
    foreach (b.req_line[request]) begin
      if (longint'(b.req_line[request]) == cfg_trace_line) begin
        $display(
            "trace: cycle %0d port %0d write %0d ID %h addr %h len %0d size %0d burst %0d user %h strb %h data %h",
            b.addr_cycle, PortIndex, b.req_handle[request], b.id, b.addr, b.len, b.size, b.kind,
            b.user, strb[request], data[request]);
      end
    end
  endfunction

  // Write response taken: close every line request
  function automatic void report_write_done(burst_c b);
    if (!reporting()) return;
    foreach (b.req_handle[request]) begin
      model.write_complete(b.req_handle[request], lnd_ref_model_pkg::cycle_t'(cycle),
                           b.bresp != 2'b00);
      lines_done++;
    end
    foreach (b.req_line[request]) begin
      if (longint'(b.req_line[request]) == cfg_trace_line) begin
        $display("trace: cycle %0d port %0d write %0d done, BRESP %0d", cycle, PortIndex,
                 b.req_handle[request], b.bresp);
      end
    end
  endfunction

  // Finish a burst
  function automatic void complete(burst_c b);
    b.done = 1'b1;
    b.done_cycle = cycle;
    live.delete(b.handle);
    bursts_done++;
    if (b.write) begin
      writes_done++;
      report_write_done(b);
    end else begin
      reads_done++;
    end
    if (b.keep && cfg_track_completed) completed.push_back(b.handle);
    if (!b.keep) pool.delete(b.handle);
  endfunction

  // Random gap before the next VALID
  function automatic int gap(int pct);
    return ($urandom_range(99) < pct) ? $urandom_range(cfg_gap_max, 1) : 0;
  endfunction

  // AR channel
  function automatic void step_ar();
    if (arvalid && arready) begin
      ar_cur.addr_cycle = cycle;
      ar_cur.addr_done  = 1'b1;
      rd_pend[ar_cur.id].push_back(ar_cur);
      report_read_issue(ar_cur);
      ar_cur = null;
      arvalid <= 1'b0;
      ar_gap = gap(cfg_ar_gap_pct);
      last_progress = cycle;
    end
    if (ar_cur == null) begin
      if (ar_gap > 0) begin
        ar_gap--;
      end else if (ar_q.size() > 0 && rd_outstanding < cfg_max_rd) begin
        ar_cur = ar_q.pop_front();
        rd_outstanding++;
        arvalid  <= 1'b1;
        arid     <= ar_cur.id;
        araddr   <= ar_cur.addr;
        arlen    <= ar_cur.len;
        arsize   <= ar_cur.size;
        arburst  <= ar_cur.kind;
        arlock   <= ar_cur.lock;
        arcache  <= cfg_random_attrs ? 4'($urandom()) : 4'b0011;
        arprot   <= cfg_random_attrs ? 3'($urandom()) : 3'b000;
        arqos    <= cfg_random_attrs ? 4'($urandom()) : 4'b0000;
        arregion <= cfg_random_attrs ? 4'($urandom()) : 4'b0000;
        aruser   <= ar_cur.user;
      end
    end
  endfunction

  // AW channel
  function automatic void step_aw();
    if (awvalid && awready) begin
      aw_cur.addr_cycle = cycle;
      aw_cur.addr_done  = 1'b1;
      wr_pend[aw_cur.id].push_back(aw_cur);
      report_write_issue(aw_cur);
      aw_cur = null;
      awvalid <= 1'b0;
      aw_gap = gap(cfg_aw_gap_pct);
      last_progress = cycle;
    end
    if (aw_cur == null) begin
      if (aw_gap > 0) begin
        aw_gap--;
      end else if (aw_q.size() > 0 && wr_outstanding < cfg_max_wr) begin
        aw_cur = aw_q.pop_front();
        wr_outstanding++;
        awvalid  <= 1'b1;
        awid     <= aw_cur.id;
        awaddr   <= aw_cur.addr;
        awlen    <= aw_cur.len;
        awsize   <= aw_cur.size;
        awburst  <= aw_cur.kind;
        awlock   <= aw_cur.lock;
        awcache  <= cfg_random_attrs ? 4'($urandom()) : 4'b0011;
        awprot   <= cfg_random_attrs ? 3'($urandom()) : 3'b000;
        awqos    <= cfg_random_attrs ? 4'($urandom()) : 4'b0000;
        awregion <= cfg_random_attrs ? 4'($urandom()) : 4'b0000;
        awuser   <= aw_cur.user;
      end
    end
  endfunction

  // W channel, bursts in AW order
  function automatic void step_w();
    if (wvalid && wready) begin
      w_cur.beats_sent++;
      w_beats++;
      if (w_cur.beats_sent == int'(w_cur.len) + 1) begin
        w_cur.wlast_cycle = cycle;
        void'(w_q.pop_front());
      end
      w_cur = null;
      wvalid <= 1'b0;
      w_gap = gap(cfg_w_gap_pct);
      last_progress = cycle;
    end
    if (w_cur == null) begin
      if (w_gap > 0) begin
        w_gap--;
      end else if (w_q.size() > 0 && (cfg_w_early || w_q[0].addr_done)) begin
        w_cur = w_q[0];
        wvalid <= 1'b1;
        wdata  <= w_cur.data[w_cur.beats_sent];
        wstrb  <= w_cur.strb[w_cur.beats_sent];
        wlast  <= (w_cur.beats_sent == int'(w_cur.len));
      end
    end
  endfunction

  // Whether beat k and k+1 of a burst belong to one line request
  function automatic bit same_line_request(burst_c b, int beat);
    if (b.kind == BurstFixed || beat + 1 > int'(b.len)) return 0;
    return (b.beat_addr[beat] / LineBytes) == (b.beat_addr[beat+1] / LineBytes);
  endfunction

  // R channel
  function automatic void step_r();
    burst_c b;
    int beat;
    if (!(rvalid && rready)) return;
    last_progress = cycle;
    r_beats++;
    if (rd_pend[rid].size() == 0) begin
      fail($sformatf("R beat with ID %h and no read outstanding", rid));
      return;
    end
    if (cfg_check_line_interleave && r_mid_line && rid != r_last_id) begin
      fail($sformatf("R beat of ID %h inside a line of ID %h", rid, r_last_id));
    end
    b = rd_pend[rid][0];
    beat = b.beats_received;
    b.data[beat] = rdata;
    b.resp.push_back(rresp);
    b.beat_cycle.push_back(cycle);
    b.beats_received++;
    if (rlast != (beat == int'(b.len))) begin
      fail($sformatf(
           "RLAST %0d on beat %0d of a %0d-beat read, ID %h addr %h",
           rlast,
           beat,
           int'(b.len) + 1,
           b.id,
           b.addr
           ));
    end
    report_read_beat(b, beat);
    r_mid_line = same_line_request(b, beat);
    r_last_id  = rid;
    if (beat == int'(b.len)) begin
      void'(rd_pend[rid].pop_front());
      rd_outstanding--;
      complete(b);
    end
  endfunction

  // B channel
  function automatic void step_b();
    burst_c b;
    if (!(bvalid && bready)) return;
    last_progress = cycle;
    if (wr_pend[bid].size() == 0) begin
      fail($sformatf("B with ID %h and no write outstanding", bid));
      return;
    end
    b = wr_pend[bid].pop_front();
    if (b.beats_sent != int'(b.len) + 1 || b.wlast_cycle >= cycle) begin
      fail($sformatf("B for ID %h addr %h before its last W beat", b.id, b.addr));
    end
    b.bresp = bresp;
    wr_outstanding--;
    complete(b);
  endfunction

  // Hang checks
  function automatic void step_watchdog();
    if (live.size() != 0 && cycle - last_progress > cfg_stall_limit) begin
      fail($sformatf(
           "no handshake for %0d cycles with %0d bursts live", cfg_stall_limit, live.size()));
      last_progress = cycle;
    end
    if (cycle % 1024 == 0) begin
      foreach (live[handle]) begin
        if (cycle - live[handle].queued_cycle > cfg_age_limit) begin
          fail($sformatf(
               "%s ID %h addr %h queued at %0d still live",
               live[handle].write ? "write" : "read",
               live[handle].id,
               live[handle].addr,
               live[handle].queued_cycle
               ));
          live[handle].queued_cycle = cycle;
        end
      end
    end
  endfunction

  // Abandon everything at reset
  function automatic void abandon_all();
    foreach (live[handle]) begin
      live[handle].aborted = 1'b1;
      if (live[handle].keep && cfg_track_completed) completed.push_back(handle);
      if (!live[handle].keep) pool.delete(handle);
    end
    live.delete();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    for (int id = 0; id < NumIds; id++) begin
      rd_pend[id].delete();
      wr_pend[id].delete();
    end
    ar_cur = null;
    aw_cur = null;
    w_cur = null;
    ar_gap = 0;
    aw_gap = 0;
    w_gap = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
    r_mid_line = 0;
  endfunction

  // Drive idle outputs
  task automatic drive_idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
    awid    <= '0;
    awaddr  <= '0;
    awlen   <= '0;
    awsize  <= '0;
    awburst <= '0;
    awlock  <= 1'b0;
    awcache <= '0;
    awprot  <= '0;
    awqos   <= '0;
    awregion <= '0;
    awuser  <= '0;
    wdata   <= '0;
    wstrb   <= '0;
    wlast   <= 1'b0;
    arid    <= '0;
    araddr  <= '0;
    arlen   <= '0;
    arsize  <= '0;
    arburst <= '0;
    arlock  <= 1'b0;
    arcache <= '0;
    arprot  <= '0;
    arqos   <= '0;
    arregion <= '0;
    aruser  <= '0;
  endtask

  // Main loop, one step per rising edge; reset abandons every burst in flight
  initial begin
    int seed;
    bit in_reset;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 7919 + PortIndex * 104729 + 17));
    drive_idle();
    in_reset = 1'b0;
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        if (!in_reset) abandon_all();
        in_reset = 1'b1;
        drive_idle();
        continue;
      end
      in_reset = 1'b0;
      step_ar();
      step_aw();
      step_w();
      step_r();
      step_b();
      rready <= ($urandom_range(99) < cfg_rready_pct);
      bready <= ($urandom_range(99) < cfg_bready_pct);
      step_watchdog();
    end
  end

  // Cycle count shared by every model of the testbench: the value read at an edge names it
  always @(posedge clk) cycle <= cycle + 1;

endmodule
