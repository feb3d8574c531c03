// Port front end testbench

module tb_port;

  import lnd_pkg::*;

  localparam int TxnsPerPhase = 3000;
  localparam int MaxReadsOut = 64;
  localparam int MaxWritesOut = 64;
  localparam int StallLimit = 20000;
  localparam int WindowBytes = 16384;
  localparam int MaxFailPrints = 20;
  localparam int RequestBudget = 2;
  localparam int ResponseBudget = 1;

  // One AXI burst as the master issues it
  class Txn;
    bit write;
    int num;
    logic [7:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [4:0] user;
    logic lock;
    way_mask_t mask;
    logic [255:0] wdata[];
    logic [31:0] wstrb[];
    int beats_done;
    bit expect_error;
    int tag;
    longint lines[$];
    longint first_r_cycle;
    longint last_r_cycle;
    longint b_cycle;

    function new();
      tag = -1;
      first_r_cycle = -1;
      last_r_cycle = -1;
      b_cycle = -1;
    endfunction
  endclass

  // One line request as the specification splits the burst
  class Seg;
    Txn txn;
    line_addr_t line;
    logic [1:0] halves;
    line_data_t data;
    line_strb_t strb;
    bit partial;
  endclass

  // One line request as the responder holds it
  class LineReq;
    req_hdr_t hdr;
    line_data_t data;
    line_strb_t strb;
    longint due;
  endclass

  logic clk;
  logic rst_n;
  logic ctrl_port_enable;
  part_masks_t ctrl_port_masks;

  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [7:0] s_axi_awid;
  logic [39:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic [3:0] s_axi_awcache;
  logic [2:0] s_axi_awprot;
  logic [3:0] s_axi_awqos;
  logic [3:0] s_axi_awregion;
  logic [4:0] s_axi_awuser;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [255:0] s_axi_wdata;
  logic [31:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [7:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [7:0] s_axi_arid;
  logic [39:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic [3:0] s_axi_arcache;
  logic [2:0] s_axi_arprot;
  logic [3:0] s_axi_arqos;
  logic [3:0] s_axi_arregion;
  logic [4:0] s_axi_aruser;
  logic s_axi_rvalid;
  logic s_axi_rready;
  logic [7:0] s_axi_rid;
  logic [255:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;

  logic port_xbar_req_valid;
  slice_idx_t port_xbar_req_slice;
  req_flit_t port_xbar_req_flit;
  logic [NumSlices-1:0] xbar_port_req_ready;
  logic xbar_port_rsp_valid;
  rsp_beat_t xbar_port_rsp_beat;
  logic [NumSlices-1:0] xbar_port_wack_valid;
  wack_t [NumSlices-1:0] xbar_port_wack;

  lnd_port dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_port_enable    (ctrl_port_enable),
      .ctrl_port_masks     (ctrl_port_masks),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awlock        (s_axi_awlock),
      .s_axi_awcache       (s_axi_awcache),
      .s_axi_awprot        (s_axi_awprot),
      .s_axi_awqos         (s_axi_awqos),
      .s_axi_awregion      (s_axi_awregion),
      .s_axi_awuser        (s_axi_awuser),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_arlock        (s_axi_arlock),
      .s_axi_arcache       (s_axi_arcache),
      .s_axi_arprot        (s_axi_arprot),
      .s_axi_arqos         (s_axi_arqos),
      .s_axi_arregion      (s_axi_arregion),
      .s_axi_aruser        (s_axi_aruser),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .port_xbar_req_valid (port_xbar_req_valid),
      .port_xbar_req_slice (port_xbar_req_slice),
      .port_xbar_req_flit  (port_xbar_req_flit),
      .xbar_port_req_ready (xbar_port_req_ready),
      .xbar_port_rsp_valid (xbar_port_rsp_valid),
      .xbar_port_rsp_beat  (xbar_port_rsp_beat),
      .xbar_port_wack_valid(xbar_port_wack_valid),
      .xbar_port_wack      (xbar_port_wack)
  );

  // Testbench state
  longint cycle;
  int passed;
  int failed;
  int seed;
  int err_salt;
  logic [39:0] window_base[4];

  bit traffic_on;
  bit latency_mode;
  bit short_bursts;
  int reads_issued;
  int writes_issued;
  int reads_done;
  int writes_done;
  longint last_progress;
  int r_ready_pct;
  int b_ready_pct;
  int req_ready_pct;
  int max_delay;

  logic [7:0] exp_mem[longint];
  logic [7:0] tb_mem[longint];
  int read_lock[longint];
  bit write_lock[longint];

  Txn directed_rd_q[$];
  Txn directed_wr_q[$];
  Txn w_q[$];
  Txn rd_out[256][$];
  Txn wr_out[256][$];
  Seg exp_rd_segs[$];
  Seg exp_wr_segs[$];
  int reads_out;
  int writes_out;

  Txn ar_cur;
  Txn aw_cur;
  int w_beat;

  LineReq slice_q[NumSlices][$];
  rsp_beat_t rsp_q[NumSlices][$];
  wack_t ack_q[NumSlices][$];
  LineReq wr_acc;

  bit r_prev_valid;
  logic [7:0] r_prev_id;
  bit r_prev_seg_end;

  longint lat_ar_cycle;
  longint lat_req_cycle;
  longint lat_rsp_cycle;
  longint lat_r_cycle;
  bit lat_armed;
  int handshakes_disabled;
  int txn_count;
  int next_print;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Check bookkeeping
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxFailPrints) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Memory contents before any write
  function automatic logic [7:0] init_byte(longint addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 17) ^ 8'h5a);
  endfunction

  function automatic logic [7:0] exp_get(longint addr);
    return exp_mem.exists(addr) ? exp_mem[addr] : init_byte(addr);
  endfunction

  function automatic logic [7:0] tb_get(longint addr);
    return tb_mem.exists(addr) ? tb_mem[addr] : init_byte(addr);
  endfunction

  // Error injection, known to the responder and the expected model alike
  function automatic bit read_error(longint line, int half);
    return ((line * 64'd2654435761 + longint'(half * 7) + longint'(err_salt)) % 61) == 0;
  endfunction

  function automatic bit write_error(longint line);
    return ((line * 40503 + longint'(err_salt)) % 47) == 0;
  endfunction

  // AXI4 beat address
  function automatic longint beat_addr(Txn t, int i);
    longint nb;
    longint total;
    longint low;
    longint a;
    nb = longint'(1) << t.size;
    case (t.burst)
      BurstFixed: a = longint'(t.addr);
      BurstWrap: begin
        total = nb * (longint'(t.len) + 1);
        low = (longint'(t.addr) / total) * total;
        a = longint'(t.addr) + i * nb;
        if (a >= low + total) a -= total;
      end
      default: a = (i == 0) ? longint'(t.addr) : (longint'(t.addr) / nb) * nb + i * nb;
    endcase
    return a;
  endfunction

  // Byte lanes of a beat
  function automatic int lane_low(Txn t, int i);
    return int'(beat_addr(t, i) % 32);
  endfunction

  function automatic int lane_high(Txn t, int i);
    longint a;
    longint nb;
    nb = longint'(1) << t.size;
    a  = (beat_addr(t, i) / nb) * nb;
    return int'(a % 32 + nb - 1);
  endfunction

  // A beat ends its line request when the next beat leaves the line
  function automatic bit seg_end_after(Txn t, int i);
    if (i == int'(t.len) || t.burst == BurstFixed) return 1'b1;
    return (beat_addr(t, i) >> 6) != (beat_addr(t, i + 1) >> 6);
  endfunction

  // Line requests of a burst, in order
  function automatic void emit_seg(Seg s);
    if (s.txn.write) begin
      s.halves  = {|s.strb[63:32], |s.strb[31:0]};
      s.partial = 1'b0;
      for (int g = 0; g < 8; g++) begin
        if (|s.strb[g*8+:8] && !(&s.strb[g*8+:8])) s.partial = 1'b1;
      end
      if (s.strb == '0) return;
      if (write_error(longint'(s.line))) s.txn.expect_error = 1'b1;
      exp_wr_segs.push_back(s);
    end else begin
      exp_rd_segs.push_back(s);
    end
  endfunction

  function automatic void build_segs(Txn t);
    Seg s;
    longint a;
    int half;
    s = null;
    for (int i = 0; i <= int'(t.len); i++) begin
      a = beat_addr(t, i);
      if (s == null || t.burst == BurstFixed || line_addr_t'(a >> 6) != s.line) begin
        if (s != null) emit_seg(s);
        s = new;
        s.txn = t;
        s.line = line_addr_t'(a >> 6);
        s.halves = '0;
        s.data = '0;
        s.strb = '0;
      end
      half = int'((a >> 5) & 1);
      if (!t.write) begin
        s.halves[half] = 1'b1;
      end else begin
        for (int lane = lane_low(t, i); lane <= lane_high(t, i); lane++) begin
          if (t.wstrb[i][lane]) begin
            s.strb[half*32+lane] = 1'b1;
            s.data[(half*32+lane)*8+:8] = t.wdata[i][lane*8+:8];
          end
        end
      end
    end
    emit_seg(s);
  endfunction

  // Lines a burst touches
  function automatic void collect_lines(Txn t);
    longint line;
    t.lines.delete();
    for (int i = 0; i <= int'(t.len); i++) begin
      line = beat_addr(t, i) >> 6;
      if (t.lines.size() == 0 || t.lines[$] != line) t.lines.push_back(line);
    end
  endfunction

  function automatic bit lines_free(Txn t);
    foreach (t.lines[k]) begin
      if (write_lock.exists(t.lines[k])) return 1'b0;
      if (t.write && read_lock.exists(t.lines[k])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void lock_lines(Txn t);
    foreach (t.lines[k]) begin
      if (t.write) write_lock[t.lines[k]] = 1'b1;
      else if (read_lock.exists(t.lines[k])) read_lock[t.lines[k]]++;
      else read_lock[t.lines[k]] = 1;
    end
  endfunction

  function automatic void unlock_lines(Txn t);
    foreach (t.lines[k]) begin
      if (t.write) begin
        write_lock.delete(t.lines[k]);
      end else if (read_lock.exists(t.lines[k])) begin
        read_lock[t.lines[k]]--;
        if (read_lock[t.lines[k]] <= 0) read_lock.delete(t.lines[k]);
      end
    end
  endfunction

  // Random burst inside the test window
  function automatic Txn random_txn(bit write);
    Txn t;
    int pick;
    longint nb;
    longint room;
    int max_len;
    t = new;
    t.write = write;
    t.id = ($urandom_range(0, 9) < 7) ? 8'($urandom_range(0, 3)) : 8'($urandom);
    t.user = 5'($urandom);
    t.lock = 1'($urandom_range(0, 9) == 0);
    pick = $urandom_range(0, 9);
    t.burst = (pick < 6) ? BurstIncr : (pick < 8) ? BurstWrap : BurstFixed;
    t.size = ($urandom_range(0, 2) == 0) ? 3'd5 : 3'($urandom_range(0, 5));
    nb = longint'(1) << t.size;
    t.addr = window_base[$urandom_range(0, 3)] + 40'($urandom_range(0, WindowBytes - 1));
    case (t.burst)
      BurstWrap: begin
        t.addr = (t.addr / 40'(nb)) * 40'(nb);
        pick   = $urandom_range(0, short_bursts ? 1 : 3);
        t.len  = 8'((2 << pick) - 1);
      end
      BurstFixed: begin
        if ($urandom_range(0, 1) == 0) t.addr = (t.addr / 40'(nb)) * 40'(nb);
        t.len = 8'($urandom_range(0, short_bursts ? 3 : 15));
      end
      default: begin
        if ($urandom_range(0, 2) != 0) t.addr = (t.addr / 40'(nb)) * 40'(nb);
        pick = short_bursts ? 0 : $urandom_range(0, 19);
        if (pick < 12) t.len = 8'($urandom_range(0, 3));
        else if (pick < 18) t.len = 8'($urandom_range(4, 15));
        else t.len = 8'($urandom_range(16, 255));
        room = 4096 - ((longint'(t.addr) / nb) * nb) % 4096;
        max_len = int'(room / nb) - 1;
        if (int'(t.len) > max_len) t.len = 8'(max_len);
      end
    endcase
    if (write) begin
      t.wdata = new[int'(t.len) + 1];
      t.wstrb = new[int'(t.len) + 1];
      for (int i = 0; i <= int'(t.len); i++) begin
        logic [31:0] lanes;
        for (int k = 0; k < 8; k++) t.wdata[i][k*32+:32] = $urandom;
        lanes = '0;
        for (int lane = lane_low(t, i); lane <= lane_high(t, i); lane++) lanes[lane] = 1'b1;
        pick = $urandom_range(0, 19);
        if (pick == 0) t.wstrb[i] = '0;
        else if (pick < 4) t.wstrb[i] = lanes & $urandom;
        else t.wstrb[i] = lanes;
      end
    end
    collect_lines(t);
    return t;
  endfunction

  // Update the expected image with a write
  function automatic void apply_expected(Txn t);
    longint a;
    for (int i = 0; i <= int'(t.len); i++) begin
      a = beat_addr(t, i);
      for (int lane = lane_low(t, i); lane <= lane_high(t, i); lane++) begin
        if (t.wstrb[i][lane]) exp_mem[(a/32)*32+longint'(lane)] = t.wdata[i][lane*8+:8];
      end
    end
  endfunction

  // Next burst for a driver, or null if none can go now
  function automatic Txn next_txn(bit write);
    Txn t;
    if (write && directed_wr_q.size() != 0) return directed_wr_q.pop_front();
    if (!write && directed_rd_q.size() != 0) return directed_rd_q.pop_front();
    if (!traffic_on) return null;
    if (write && (writes_issued >= TxnsPerPhase || writes_out >= MaxWritesOut)) return null;
    if (!write && (reads_issued >= TxnsPerPhase || reads_out >= MaxReadsOut)) return null;
    for (int attempt = 0; attempt < 12; attempt++) begin
      t = random_txn(write);
      if (lines_free(t)) begin
        if (write) writes_issued++;
        else reads_issued++;
        return t;
      end
    end
    return null;
  endfunction

  function automatic void start_txn(Txn t);
    if (t.num == 0) begin
      txn_count++;
      t.num = txn_count;
    end
    lock_lines(t);
    if (t.write) begin
      apply_expected(t);
      w_q.push_back(t);
      writes_out++;
    end else begin
      reads_out++;
    end
  endfunction

  function automatic void drive_ar(Txn t);
    s_axi_arvalid <= 1'b1;
    begin
      s_axi_arid <= t.id;
      s_axi_araddr <= t.addr;
      s_axi_arlen <= t.len;
      s_axi_arsize <= t.size;
      s_axi_arburst <= t.burst;
      s_axi_arlock <= t.lock;
      s_axi_arcache <= 4'($urandom);
      s_axi_arprot <= 3'($urandom);
      s_axi_arqos <= 4'($urandom);
      s_axi_arregion <= 4'($urandom);
      s_axi_aruser <= t.user;
    end
  endfunction

  function automatic void drive_aw(Txn t);
    s_axi_awvalid <= 1'b1;
    begin
      s_axi_awid <= t.id;
      s_axi_awaddr <= t.addr;
      s_axi_awlen <= t.len;
      s_axi_awsize <= t.size;
      s_axi_awburst <= t.burst;
      s_axi_awlock <= t.lock;
      s_axi_awcache <= 4'($urandom);
      s_axi_awprot <= 3'($urandom);
      s_axi_awqos <= 4'($urandom);
      s_axi_awregion <= 4'($urandom);
      s_axi_awuser <= t.user;
    end
  endfunction

  // Forget everything in flight; the responder image is what memory now holds
  function automatic void clear_state();
    directed_rd_q.delete();
    directed_wr_q.delete();
    w_q.delete();
    for (int i = 0; i < 256; i++) begin
      rd_out[i].delete();
      wr_out[i].delete();
    end
    exp_rd_segs.delete();
    exp_wr_segs.delete();
    for (int s = 0; s < NumSlices; s++) begin
      slice_q[s].delete();
      rsp_q[s].delete();
      ack_q[s].delete();
    end
    read_lock.delete();
    write_lock.delete();
    exp_mem = tb_mem;
    reads_out = 0;
    writes_out = 0;
    ar_cur = null;
    aw_cur = null;
    w_beat = 0;
    wr_acc = null;
    r_prev_valid = 1'b0;
  endfunction

  // Cycle count
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Readies must stay low while the port is disabled
  always @(posedge clk) begin
    if (!ctrl_port_enable || !rst_n) begin
      if ((s_axi_arvalid && s_axi_arready) || (s_axi_awvalid && s_axi_awready) ||
          (s_axi_wvalid && s_axi_wready)) begin
        handshakes_disabled++;
      end
    end
  end

  // AR driver
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_arvalid <= 1'b0;
    end else begin
      if (ar_cur != null && !s_axi_arvalid) drive_ar(ar_cur);
      if (ar_cur != null && s_axi_arvalid && s_axi_arready) begin
        ar_cur.mask = ctrl_port_masks[ar_cur.user[2:0]];
        rd_out[ar_cur.id].push_back(ar_cur);
        build_segs(ar_cur);
        if (latency_mode) begin
          lat_ar_cycle = cycle;
          lat_armed = 1'b1;
        end
        ar_cur = null;
      end
      if (ar_cur == null && $urandom_range(0, 3) != 0) begin
        ar_cur = next_txn(1'b0);
        if (ar_cur != null) begin
          start_txn(ar_cur);
          drive_ar(ar_cur);
        end
      end
      if (ar_cur == null) s_axi_arvalid <= 1'b0;
    end
  end

  // AW driver
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_awvalid <= 1'b0;
    end else begin
      if (aw_cur != null && s_axi_awvalid && s_axi_awready) begin
        aw_cur.mask = ctrl_port_masks[aw_cur.user[2:0]];
        wr_out[aw_cur.id].push_back(aw_cur);
        build_segs(aw_cur);
        aw_cur = null;
      end
      if (aw_cur == null && $urandom_range(0, 3) != 0) begin
        aw_cur = next_txn(1'b1);
        if (aw_cur != null) begin
          start_txn(aw_cur);
          drive_aw(aw_cur);
        end
      end
      if (aw_cur == null) s_axi_awvalid <= 1'b0;
    end
  end

  // W driver; data may lead its address
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_wvalid <= 1'b0;
    end else begin
      if (s_axi_wvalid && s_axi_wready) begin
        w_beat++;
        if (w_beat > int'(w_q[0].len)) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (w_q.size() != 0 && (s_axi_wvalid && !s_axi_wready || $urandom_range(0, 4) != 0)) begin
        s_axi_wvalid <= 1'b1;
        s_axi_wdata  <= w_q[0].wdata[w_beat];
        s_axi_wstrb  <= w_q[0].wstrb[w_beat];
        s_axi_wlast  <= (w_beat == int'(w_q[0].len));
      end else begin
        s_axi_wvalid <= 1'b0;
      end
    end
  end

  // R and B backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rready <= 1'b0;
      s_axi_bready <= 1'b0;
    end else begin
      s_axi_rready <= ($urandom_range(0, 99) < r_ready_pct);
      s_axi_bready <= ($urandom_range(0, 99) < b_ready_pct);
    end
  end

  // Mask changes at random
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_port_masks <= '1;
    end else if (traffic_on && $urandom_range(0, 29) == 0) begin
      ctrl_port_masks[$urandom_range(0, NumParts-1)] <= way_mask_t'($urandom);
    end
  end

  // Occupancy seen from outside the design, for coverage only
  int rob_full_cycles;
  int track_full_cycles;
  int bypass_starts;
  int interleaves;
  logic bypass_rsp_q;
  logic bypass_rvalid_q;
  logic [DataWidth-1:0] bypass_data_q;
  initial begin
    rob_full_cycles = 0;
    track_full_cycles = 0;
    bypass_starts = 0;
    interleaves = 0;
  end
  always @(posedge clk) begin
    if (rst_n && (&dut.rob_valid)) rob_full_cycles++;
    if (rst_n && (&dut.track_valid)) track_full_cycles++;
    if (rst_n && bypass_rsp_q && !bypass_rvalid_q && s_axi_rvalid &&
        s_axi_rdata == bypass_data_q) begin
      bypass_starts++;
    end
    bypass_rsp_q <= rst_n && xbar_port_rsp_valid;
    bypass_data_q <= xbar_port_rsp_beat.data;
    bypass_rvalid_q <= s_axi_rvalid;
  end

  // First RVALID of a latency run
  always @(posedge clk) begin
    if (latency_mode && s_axi_rvalid && lat_r_cycle < 0) lat_r_cycle = cycle;
  end

  // R monitor
  always @(posedge clk) begin
    Txn t;
    longint a;
    int i;
    bit err;
    bit ok;
    if (rst_n && s_axi_rvalid && s_axi_rready) begin
      if (rd_out[s_axi_rid].size() == 0) begin
        check(1'b0, $sformatf("R beat with ID %0d and no read outstanding", s_axi_rid));
      end else begin
        t = rd_out[s_axi_rid][0];
        i = t.beats_done;
        a = beat_addr(t, i);

        // Interleave only at line boundaries
        if (r_prev_valid && r_prev_id != s_axi_rid) begin
          if (rd_out[r_prev_id].size() != 0 && rd_out[r_prev_id][0].beats_done != 0) begin
            interleaves++;
          end
          check(r_prev_seg_end, $sformatf(
                "ID %0d interleaved inside a line of ID %0d", s_axi_rid, r_prev_id));
          check(i == 0 || seg_end_after(t, i - 1), $sformatf(
                "ID %0d resumed inside a line", s_axi_rid));
        end
        r_prev_valid = 1'b1;
        r_prev_id = s_axi_rid;
        r_prev_seg_end = seg_end_after(t, i);
        if (i == 0) t.first_r_cycle = cycle;

        // Response, last flag and data lanes
        err = read_error(a >> 6, int'((a >> 5) & 1));
        check(s_axi_rresp == (err ? RespSlvErr : RespOkay), $sformatf(
              "read %0d beat %0d RRESP %0d, expected %0d", t.num, i, s_axi_rresp, err ? 2 : 0));
        check(s_axi_rlast == (i == int'(t.len)), $sformatf(
              "read %0d beat %0d RLAST %0d", t.num, i, s_axi_rlast));
        if (!err) begin
          ok = 1'b1;
          for (int lane = lane_low(t, i); lane <= lane_high(t, i); lane++) begin
            if (s_axi_rdata[lane*8+:8] !== exp_get((a / 32) * 32 + longint'(lane))) ok = 1'b0;
          end
          check(ok, $sformatf(
                "read %0d (addr %h size %0d len %0d burst %0d) beat %0d data",
                t.num,
                t.addr,
                t.size,
                t.len,
                t.burst,
                i
                ));
        end
        t.beats_done++;
        if (i == int'(t.len)) begin
          t.last_r_cycle = cycle;
          void'(rd_out[s_axi_rid].pop_front());
          unlock_lines(t);
          reads_out--;
          reads_done++;
          last_progress = cycle;
        end
      end
    end
  end

  // B monitor
  always @(posedge clk) begin
    Txn t;
    if (rst_n && s_axi_bvalid && s_axi_bready) begin
      if (wr_out[s_axi_bid].size() == 0) begin
        check(1'b0, $sformatf("B with ID %0d and no write outstanding", s_axi_bid));
      end else begin
        t = wr_out[s_axi_bid].pop_front();
        check(w_q.size() == 0 || w_q[0].num != t.num, $sformatf(
              "B for write %0d before its last W beat", t.num));
        check(s_axi_bresp == (t.expect_error ? RespSlvErr : RespOkay), $sformatf(
              "write %0d BRESP %0d, expected %0d", t.num, s_axi_bresp, t.expect_error ? 2 : 0));
        t.b_cycle = cycle;
        unlock_lines(t);
        writes_out--;
        writes_done++;
        last_progress = cycle;
      end
    end
  end

  // Check a read line request against the next expected one
  function automatic void check_read_req(req_flit_t flit);
    Seg s;
    if (exp_rd_segs.size() == 0) begin
      check(1'b0, "read line request with none expected");
      return;
    end
    s = exp_rd_segs.pop_front();
    check(flit.hdr.line_addr == s.line && flit.hdr.halves == s.halves, $sformatf(
          "read %0d line request %h/%b, expected %h/%b",
          s.txn.num,
          flit.hdr.line_addr,
          flit.hdr.halves,
          s.line,
          s.halves
          ));
    check(flit.hdr.mask == s.txn.mask, $sformatf(
          "read %0d mask %h, snapshot %h", s.txn.num, flit.hdr.mask, s.txn.mask));
    check({flit.hdr.consume_once, flit.hdr.stash, flit.hdr.part} == s.txn.user, $sformatf(
          "read %0d user fields", s.txn.num));
    check(flit.beat == !s.halves[0] && flit.last, $sformatf("read %0d flit beat or last", s.txn.num
          ));
  endfunction

  // Check a whole write line request against the next expected one
  function automatic void check_write_req(LineReq req);
    Seg s;
    bit ok;
    if (exp_wr_segs.size() == 0) begin
      check(1'b0, "write line request with none expected");
      return;
    end
    s = exp_wr_segs.pop_front();
    check(req.hdr.line_addr == s.line && req.hdr.halves == s.halves, $sformatf(
          "write %0d line request %h/%b, expected %h/%b",
          s.txn.num,
          req.hdr.line_addr,
          req.hdr.halves,
          s.line,
          s.halves
          ));
    check(req.strb == s.strb, $sformatf(
          "write %0d strobes %h, expected %h", s.txn.num, req.strb, s.strb));
    ok = 1'b1;
    for (int b = 0; b < LineBytes; b++) begin
      if (s.strb[b] && req.data[b*8+:8] !== s.data[b*8+:8]) ok = 1'b0;
    end
    check(ok, $sformatf("write %0d line %h data", s.txn.num, s.line));
    check(req.hdr.partial == s.partial, $sformatf("write %0d partial flag", s.txn.num));
    check(req.hdr.mask == s.txn.mask, $sformatf(
          "write %0d mask %h, snapshot %h", s.txn.num, req.hdr.mask, s.txn.mask));
    check({req.hdr.consume_once, req.hdr.stash, req.hdr.part} == s.txn.user, $sformatf(
          "write %0d user fields", s.txn.num));
    if (s.txn.tag < 0) s.txn.tag = int'(req.hdr.tag);
    check(s.txn.tag == int'(req.hdr.tag), $sformatf("write %0d tag changed", s.txn.num));
  endfunction

  // Responder: take flits, answer lines in random order and delay
  always @(posedge clk) begin
    LineReq req;
    int s;
    int pick;
    int candidates[$];
    bit blocked;
    rsp_beat_t beat;
    line_addr_t line;
    if (!rst_n) begin
      xbar_port_rsp_valid  <= 1'b0;
      xbar_port_wack_valid <= '0;
      xbar_port_req_ready  <= '0;
    end else begin

      // Take the flit on the link
      if (port_xbar_req_valid && xbar_port_req_ready[port_xbar_req_slice]) begin
        s = int'(port_xbar_req_slice);
        check(port_xbar_req_slice == slice_of(port_xbar_req_flit.hdr.line_addr),
              "flit routed to the wrong slice");
        if (latency_mode && lat_armed && lat_req_cycle < 0) lat_req_cycle = cycle;
        if (!port_xbar_req_flit.hdr.write) begin
          check(wr_acc == null, "read flit inside a write line");
          check_read_req(port_xbar_req_flit);
          req = new;
          req.hdr = port_xbar_req_flit.hdr;
          req.due = cycle + (latency_mode ? longint'(0) : longint'($urandom_range(0, max_delay)));
          slice_q[s].push_back(req);
        end else begin
          if (wr_acc == null) begin
            wr_acc = new;
            wr_acc.hdr = port_xbar_req_flit.hdr;
            wr_acc.data = '0;
            wr_acc.strb = '0;
            check(port_xbar_req_flit.beat == !port_xbar_req_flit.hdr.halves[0],
                  "write line does not start at its lowest half");
          end else begin
            check(port_xbar_req_flit.hdr == wr_acc.hdr && port_xbar_req_flit.beat,
                  "second write flit differs from the first");
          end
          wr_acc.data[port_xbar_req_flit.beat*256+:256] = port_xbar_req_flit.data;
          wr_acc.strb[port_xbar_req_flit.beat*32+:32]   = port_xbar_req_flit.strb;
          if (port_xbar_req_flit.last) begin
            check_write_req(wr_acc);
            wr_acc.due = cycle + longint'($urandom_range(0, max_delay));
            slice_q[s].push_back(wr_acc);
            wr_acc = null;
          end
        end
      end

      // Each slice applies one due line, never ahead of an older one to the same line
      for (s = 0; s < NumSlices; s++) begin
        candidates.delete();
        for (int k = 0; k < slice_q[s].size() && k < 4; k++) begin
          blocked = (slice_q[s][k].due > cycle);
          for (int j = 0; j < k; j++) begin
            if (slice_q[s][j].hdr.line_addr == slice_q[s][k].hdr.line_addr) blocked = 1'b1;
          end
          if (!blocked) candidates.push_back(k);
        end
        if (candidates.size() != 0) begin
          pick = candidates[$urandom_range(0, candidates.size()-1)];
          req  = slice_q[s][pick];
          slice_q[s].delete(pick);
          line = req.hdr.line_addr;
          if (req.hdr.write) begin
            for (int b = 0; b < LineBytes; b++) begin
              if (req.strb[b]) tb_mem[longint'(line)*64+longint'(b)] = req.data[b*8+:8];
            end
            ack_q[s].push_back('{tag: req.hdr.tag, slverr: write_error(longint'(line))});
          end else begin
            for (int h = 0; h < BeatsPerLine; h++) begin
              if (req.hdr.halves[h]) begin
                beat.rob_idx = req.hdr.tag;
                beat.beat = 1'(h);
                beat.last = (h == 1) || !req.hdr.halves[1];
                beat.slverr = read_error(longint'(line), h);
                for (int b = 0; b < 32; b++) begin
                  beat.data[b*8+:8] = tb_get(longint'(line) * 64 + longint'(h * 32) + longint'(b));
                end
                rsp_q[s].push_back(beat);
              end
            end
          end
        end
      end

      // One response beat per cycle from a random slice
      candidates.delete();
      for (s = 0; s < NumSlices; s++) begin
        if (rsp_q[s].size() != 0) candidates.push_back(s);
      end
      if (candidates.size() != 0 && (latency_mode || $urandom_range(0, 9) != 0)) begin
        s = candidates[$urandom_range(0, candidates.size()-1)];
        xbar_port_rsp_valid <= 1'b1;
        xbar_port_rsp_beat  <= rsp_q[s].pop_front();
        if (latency_mode && lat_rsp_cycle < 0) lat_rsp_cycle = cycle + 1;
      end else begin
        xbar_port_rsp_valid <= 1'b0;
      end

      // Up to one write ack per slice per cycle
      for (s = 0; s < NumSlices; s++) begin
        if (ack_q[s].size() != 0 && $urandom_range(0, 3) != 0) begin
          xbar_port_wack_valid[s] <= 1'b1;
          xbar_port_wack[s] <= ack_q[s].pop_front();
        end else begin
          xbar_port_wack_valid[s] <= 1'b0;
        end
      end

      // Per-slice ready
      for (s = 0; s < NumSlices; s++) begin
        xbar_port_req_ready[s] <= ($urandom_range(0, 99) < req_ready_pct);
      end
    end
  end

  // Wait until everything issued has completed
  task automatic drain(string phase);
    last_progress = cycle;
    while ((reads_out != 0 || writes_out != 0 || ar_cur != null || aw_cur != null ||
            directed_rd_q.size() != 0 || directed_wr_q.size() != 0) &&
           cycle - last_progress < longint'(StallLimit)) begin
      @(posedge clk);
    end
    check(reads_out == 0 && writes_out == 0, $sformatf(
          "%s: %0d reads and %0d writes never completed", phase, reads_out, writes_out));
    check(exp_rd_segs.size() == 0 && exp_wr_segs.size() == 0, $sformatf(
          "%s: %0d read and %0d write line requests never sent",
          phase,
          exp_rd_segs.size(),
          exp_wr_segs.size()
          ));
  endtask

  // Run random traffic for one phase
  task automatic run_traffic(string phase, int reset_after, int disable_after, bit vary);
    reads_issued = 0;
    writes_issued = 0;
    traffic_on = 1'b1;
    last_progress = cycle;
    next_print = 0;
    while ((reads_issued < TxnsPerPhase || writes_issued < TxnsPerPhase) &&
           cycle - last_progress < longint'(StallLimit)) begin
      @(posedge clk);
      if (reset_after > 0 && reads_issued + writes_issued >= reset_after) begin
        $display("[%0d] %s: reset in mid-traffic with %0d reads and %0d writes in flight", cycle,
                 phase, reads_out, writes_out);
        mid_reset();
        reset_after = 0;
      end
      if (disable_after > 0 && reads_issued + writes_issued >= disable_after) begin
        $display("[%0d] %s: port disabled for 40 cycles in mid-traffic", cycle, phase);
        ctrl_port_enable <= 1'b0;
        repeat (40) @(posedge clk);
        ctrl_port_enable <= 1'b1;
        disable_after = 0;
      end
      if (reads_issued + writes_issued >= next_print) begin
        next_print += 400;
        $display("[%0d] %s: issued %0d reads, %0d writes; done %0d reads, %0d writes", cycle,
                 phase, reads_issued, writes_issued, reads_done, writes_done);
      end
      if (vary && cycle % 3000 == 0) begin
        r_ready_pct = $urandom_range(30, 100);
        b_ready_pct = $urandom_range(30, 100);
        req_ready_pct = $urandom_range(40, 100);
        max_delay = $urandom_range(0, 40);
      end
    end
    traffic_on = 1'b0;
    drain(phase);
    $display("[%0d] %s: done, %0d reads and %0d writes completed in all", cycle, phase, reads_done,
             writes_done);
  endtask

  // Reset in mid-traffic, and an access in the first cycle after it
  task automatic mid_reset();
    Txn t;
    traffic_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_state();
    t = random_txn(1'b0);
    t.num = 900000;
    start_txn(t);
    ar_cur = t;
    rst_n = 1'b1;
    traffic_on = 1'b1;
  endtask

  // Latency of the port alone for an unloaded read
  task automatic measure_latency(int beats);
    Txn t;
    t = new;
    t.write = 1'b0;
    t.num = 800000 + beats;
    t.id = 8'h5a;
    t.addr = window_base[0] + 40'h1c0;
    t.len = 8'(beats - 1);
    t.size = 3'd5;
    t.burst = BurstIncr;
    t.user = 5'd0;
    t.lock = 1'b0;
    collect_lines(t);
    lat_ar_cycle = -1;
    lat_req_cycle = -1;
    lat_rsp_cycle = -1;
    lat_r_cycle = -1;
    lat_armed = 1'b0;
    latency_mode = 1'b1;
    directed_rd_q.push_back(t);
    drain("latency");
    latency_mode = 1'b0;
    $display(
        "[%0d] latency of a %0d-byte read: AR handshake to line request %0d cycles, response beat to RVALID %0d cycles",
        cycle, beats * 32, lat_req_cycle - lat_ar_cycle, lat_r_cycle - lat_rsp_cycle);
    check(lat_req_cycle - lat_ar_cycle <= longint'(RequestBudget), $sformatf(
          "AR to line request took %0d cycles, budget %0d",
          lat_req_cycle - lat_ar_cycle,
          RequestBudget
          ));
    check(lat_r_cycle - lat_rsp_cycle <= longint'(ResponseBudget), $sformatf(
          "response to RVALID took %0d cycles, budget %0d",
          lat_r_cycle - lat_rsp_cycle,
          ResponseBudget
          ));
  endtask

  // Single-line INCR read for a directed step
  function automatic Txn directed_read(int num, logic [7:0] id, logic [39:0] addr, logic [7:0] len,
                                       logic [2:0] size);
    Txn t;
    t = new;
    t.write = 1'b0;
    t.num = num;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = BurstIncr;
    t.user = 5'd0;
    t.lock = 1'b0;
    collect_lines(t);
    return t;
  endfunction

  // Every read line request answered and its beats handed to the port
  function automatic bit reads_answered();
    if (directed_rd_q.size() != 0 || ar_cur != null || exp_rd_segs.size() != 0) return 1'b0;
    for (int s = 0; s < NumSlices; s++) begin
      if (slice_q[s].size() != 0 || rsp_q[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Single-line INCR write of whole beats for a directed step
  function automatic Txn directed_write(int num, logic [7:0] id, logic [39:0] addr);
    Txn t;
    t = new;
    t.write = 1'b1;
    t.num = num;
    t.id = id;
    t.addr = addr;
    t.len = 8'd1;
    t.size = 3'd5;
    t.burst = BurstIncr;
    t.user = 5'd0;
    t.lock = 1'b0;
    t.wdata = new[2];
    t.wstrb = new[2];
    for (int i = 0; i < 2; i++) begin
      for (int k = 0; k < 8; k++) t.wdata[i][k*32+:32] = $urandom;
      t.wstrb[i] = '1;
    end
    collect_lines(t);
    return t;
  endfunction

  // Every write line request acknowledged and its ack handed to the port
  function automatic bit writes_answered();
    if (directed_wr_q.size() != 0 || aw_cur != null || w_q.size() != 0 || exp_wr_segs.size() != 0)
      return 1'b0;
    for (int s = 0; s < NumSlices; s++) begin
      if (slice_q[s].size() != 0 || ack_q[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // With R and B held back, a full ROB of one-beat lines and all write trackers wait with their
  // data and acks in. Once R and B open, the lines must leave one per cycle whatever entries
  // hold them, and the bursts get one B per cycle, because both choices are made a cycle ahead.
  task automatic drain_rates();
    Txn reads[$];
    Txn writes[$];
    longint start;
    longint r_first;
    longint r_last;
    longint b_first;
    longint b_last;
    r_ready_pct = 0;
    b_ready_pct = 0;
    req_ready_pct = 100;
    max_delay = 0;
    for (int n = 0; n < RobEntries; n++) begin
      reads.push_back(directed_read(820000 + n, 8'(n), window_base[3] + 40'(n * 64), 8'd0, 3'd5));
      directed_rd_q.push_back(reads[n]);
    end
    for (int n = 0; n < WriteBursts; n++) begin
      writes.push_back(directed_write(830000 + n, 8'(128 + n), window_base[1] + 40'(n * 64)));
      directed_wr_q.push_back(writes[n]);
    end
    start = cycle;
    while (!(reads_answered() && writes_answered()) && cycle - start < longint'(StallLimit)) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    check($countones(dut.rob_valid) + int'(dut.rob_out_count) == RobEntries && $countones(
          dut.track_valid) + int'(s_axi_bvalid) == WriteBursts, $sformatf(
          "drain rates: %0d ROB entries, %0d R beats, %0d trackers and %0d B held before R and B open",
          $countones(
              dut.rob_valid
          ),
          dut.rob_out_count,
          $countones(
              dut.track_valid
          ),
          s_axi_bvalid
          ));
    r_ready_pct = 100;
    b_ready_pct = 100;
    drain("drain rates");
    r_first = reads[0].first_r_cycle;
    r_last  = r_first;
    foreach (reads[n]) begin
      if (reads[n].first_r_cycle < r_first) r_first = reads[n].first_r_cycle;
      if (reads[n].first_r_cycle > r_last) r_last = reads[n].first_r_cycle;
    end
    b_first = writes[0].b_cycle;
    b_last  = b_first;
    foreach (writes[n]) begin
      if (writes[n].b_cycle < b_first) b_first = writes[n].b_cycle;
      if (writes[n].b_cycle > b_last) b_last = writes[n].b_cycle;
    end
    $display("[%0d] drain rates: %0d lines on R in cycles %0d to %0d, %0d B in cycles %0d to %0d",
             cycle, RobEntries, r_first, r_last, WriteBursts, b_first, b_last);
    check(r_first >= 0 && r_last - r_first == longint'(RobEntries - 1), $sformatf(
          "drain rates: %0d waiting lines took %0d cycles on R", RobEntries, r_last - r_first + 1));
    check(b_first >= 0 && b_last - b_first == longint'(WriteBursts - 1), $sformatf(
          "drain rates: %0d waiting bursts took %0d cycles on B", WriteBursts, b_last - b_first + 1
          ));
  endtask

  // A line whose data waits in the ROB while another line is on R must follow that line's last
  // beat in the next cycle when R is not held back. The long line is 64 one-byte beats, so the
  // short line of another ID is answered well before the long one ends; the delay moves its
  // arrival against the long line's beats.
  task automatic back_to_back(int delay);
    Txn long_read;
    Txn short_read;
    longint start;
    long_read =
        directed_read(810000 + 2 * delay, 8'h31, window_base[2] + 40'(delay * 128), 8'd63, 3'd0);
    short_read = directed_read(810001 + 2 * delay, 8'h32, window_base[2] + 40'(delay * 128 + 64),
                               8'd0, 3'd5);
    start = cycle;
    directed_rd_q.push_back(long_read);
    while (long_read.beats_done == 0 && cycle - start < longint'(StallLimit)) begin
      @(posedge clk);
    end
    repeat (delay) @(posedge clk);
    directed_rd_q.push_back(short_read);
    while (!reads_answered() && cycle - start < longint'(StallLimit)) begin
      @(posedge clk);
    end
    check(long_read.beats_done + 8 <= int'(long_read.len), $sformatf(
          "back to back, delay %0d: short line answered only at beat %0d of the long line",
          delay,
          long_read.beats_done
          ));
    drain("back to back");
    $display("[%0d] back to back, delay %0d: long line ended on R in cycle %0d, next line in %0d",
             cycle, delay, long_read.last_r_cycle, short_read.first_r_cycle);
    check(long_read.last_r_cycle >= 0 && short_read.first_r_cycle == long_read.last_r_cycle + 1,
          $sformatf(
          "back to back, delay %0d: line waiting in the ROB sent in cycle %0d, expected %0d",
          delay,
          short_read.first_r_cycle,
          long_read.last_r_cycle + 1
          ));
  endtask

  // Test sequence
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    err_salt = int'($urandom_range(0, 1000));
    window_base[0] = 40'h00_0000_0000 + 40'(64'($urandom_range(0, 255)) << 20);
    window_base[1] = 40'hff_fff0_0000;
    window_base[2] = 40'h12_3400_0000 + 40'(64'($urandom_range(0, 255)) << 16);
    window_base[3] = 40'h80_0000_0000;
    $display("tb_port: seed %0d", seed);

    cycle = 0;
    passed = 0;
    failed = 0;
    traffic_on = 1'b0;
    latency_mode = 1'b0;
    short_bursts = 1'b0;
    reads_done = 0;
    writes_done = 0;
    handshakes_disabled = 0;
    txn_count = 0;
    r_ready_pct = 100;
    b_ready_pct = 100;
    req_ready_pct = 100;
    max_delay = 0;
    ar_cur = null;
    aw_cur = null;
    wr_acc = null;
    w_beat = 0;
    reads_out = 0;
    writes_out = 0;
    ctrl_port_enable = 1'b0;

    // Give the reset a falling edge before the first clock edge, whatever the start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Port disabled while the slices clear: a read and a write are offered and must wait
    $display("[%0d] port disabled with a read and a write offered", cycle);
    directed_rd_q.push_back(random_txn(1'b0));
    directed_wr_q.push_back(random_txn(1'b1));
    directed_rd_q[0].num = 700000;
    directed_wr_q[0].num = 700001;
    repeat (60) @(posedge clk);
    check(handshakes_disabled == 0 && ar_cur != null && aw_cur != null,
          "a transfer was accepted while the port was disabled");
    ctrl_port_enable <= 1'b1;
    drain("enable");

    // Unloaded latency
    measure_latency(1);
    measure_latency(2);

    // Mixed backpressure, and a reset in the middle
    r_ready_pct = 80;
    b_ready_pct = 80;
    req_ready_pct = 75;
    max_delay = 20;
    run_traffic("phase 1", TxnsPerPhase, 0, 1'b1);

    // Slow R and B with a fast link, so the ROB and the trackers fill up
    r_ready_pct = 12;
    b_ready_pct = 10;
    req_ready_pct = 100;
    max_delay = 60;
    short_bursts = 1'b1;
    run_traffic("phase 2", 0, 0, 1'b0);
    short_bursts = 1'b0;

    // Nothing held back, so oldest lines take the bypass; the port is disabled for a while
    r_ready_pct = 100;
    b_ready_pct = 100;
    req_ready_pct = 100;
    max_delay = 0;
    run_traffic("phase 3", 0, TxnsPerPhase, 1'b0);

    // Full ROB and trackers drain at one line and one B per cycle
    drain_rates();

    // Lines waiting in the ROB follow the line on R without a gap
    for (int delay = 0; delay < 8; delay++) begin
      back_to_back(delay);
    end

    // Coverage of the full states
    $display(
        "tb_port: ROB full in %0d cycles, all write trackers busy in %0d cycles, bypass starts %0d, interleaves %0d",
        rob_full_cycles, track_full_cycles, bypass_starts, interleaves);
    check(rob_full_cycles > 0, "the ROB never filled");
    check(track_full_cycles > 0, "the write trackers never filled");
    check(bypass_starts > 0, "no line started from the response link");
    check(interleaves > 0, "bursts of different IDs never interleaved");
    check(handshakes_disabled == 0, "a transfer was accepted while the port was disabled");

    $display("tb_port: %0d reads and %0d writes completed", reads_done, writes_done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_port: FAIL");
    $finish;
  end

endmodule
