// AXI4 memory model

// The model keeps its bookkeeping in blocking variables inside its clocked process.
/* verilator lint_off BLKSEQ */
module lnd_axi_mem_bfm
  import lnd_pkg::*;
  import lnd_ref_model_pkg::*;
#(
    parameter int Index = 0,
    parameter int LatencyMin = 60,
    parameter int LatencyMax = 200,
    parameter int unsigned Seed = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  m_axi_awvalid,
    output logic                  m_axi_awready,
    input  logic [MemIdWidth-1:0] m_axi_awid,
    input  logic [ AddrWidth-1:0] m_axi_awaddr,
    input  logic [           7:0] m_axi_awlen,
    input  logic [           2:0] m_axi_awsize,
    input  logic [           1:0] m_axi_awburst,
    input  logic [           3:0] m_axi_awcache,
    input  logic [           2:0] m_axi_awprot,
    input  logic                  m_axi_wvalid,
    output logic                  m_axi_wready,
    input  logic [ DataWidth-1:0] m_axi_wdata,
    input  logic [ StrbWidth-1:0] m_axi_wstrb,
    input  logic                  m_axi_wlast,
    output logic                  m_axi_bvalid,
    input  logic                  m_axi_bready,
    output logic [MemIdWidth-1:0] m_axi_bid,
    output logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    input  logic [MemIdWidth-1:0] m_axi_arid,
    input  logic [ AddrWidth-1:0] m_axi_araddr,
    input  logic [           7:0] m_axi_arlen,
    input  logic [           2:0] m_axi_arsize,
    input  logic [           1:0] m_axi_arburst,
    input  logic [           3:0] m_axi_arcache,
    input  logic [           2:0] m_axi_arprot,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready,
    output logic [MemIdWidth-1:0] m_axi_rid,
    output logic [ DataWidth-1:0] m_axi_rdata,
    output logic [           1:0] m_axi_rresp,
    output logic                  m_axi_rlast
);

  localparam int BeatBytes = DataWidth / 8;
  localparam int EarlyBeats = 8;
  localparam logic [3:0] LineCache = 4'b0011;

  // Read burst in flight
  typedef struct {
    logic [MemIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    int unsigned           beats;
    int unsigned           sent;
    longint unsigned       due;
    bit                    error;
    bit                    sampled;
    longint unsigned       order;
  } read_burst_t;

  // Write burst in flight
  typedef struct {
    logic [MemIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    int unsigned           beats;
    int unsigned           got;
    longint unsigned       due;
    longint unsigned       order;
  } write_burst_t;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic                 last;
  } wbeat_t;

  lnd_dram_image image;
  lnd_mem_cfg cfg;
  longint unsigned cycle;
  longint unsigned order_next;
  logic [63:0] rng;
  int unsigned run_seed;

  read_burst_t reads[$];
  logic [DataWidth-1:0] read_data[longint unsigned][$];
  write_burst_t writes[$];
  wbeat_t write_data[longint unsigned][$];
  wbeat_t early[$];
  int read_current;
  int write_current;

  // Response of an injected error, changed by tests between phases
  logic [1:0] cfg_read_error_resp = RespSlvErr;
  logic [1:0] cfg_write_error_resp = RespSlvErr;

  // Cycles from the last W beat to B. A negative minimum takes the latency range instead.
  int cfg_b_delay_min = -1;
  int cfg_b_delay_max = -1;

  // Counts for reports
  longint unsigned ar_count;
  longint unsigned aw_count;
  longint unsigned r_error_count;
  longint unsigned b_error_count;

  // Previous-cycle values for the stability checks
  logic ar_wait, aw_wait, w_wait;
  logic [MemIdWidth-1:0] ar_id_q, aw_id_q;
  logic [AddrWidth-1:0] ar_addr_q, aw_addr_q;
  logic [DataWidth-1:0] w_data_q;
  logic [StrbWidth-1:0] w_strb_q;

  initial begin
    image = dram_image();
    if (!image.cfgs.exists(Index)) begin
      cfg = image.cfg(Index);
      cfg.latency_min = LatencyMin;
      cfg.latency_max = LatencyMax;
    end else begin
      cfg = image.cfg(Index);
    end
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
    rng = 64'h2545_F491_4F6C_DD1D ^ (64'(Seed) << 16) ^ 64'(Index) ^ (64'(run_seed) << 40);
  end

  function automatic int unsigned next_random();
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    return 32'((rng * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic bit chance(int unsigned permille);
    return (next_random() % 1000) < permille;
  endfunction

  function automatic int unsigned latency();
    int unsigned low, high;
    low  = cfg.latency_min;
    high = cfg.latency_max < low ? low : cfg.latency_max;
    return low + next_random() % (high - low + 1);
  endfunction

  function automatic int unsigned b_delay();
    int unsigned low, high;
    if (cfg_b_delay_min < 0) return latency();
    low  = cfg_b_delay_min;
    high = cfg_b_delay_max < cfg_b_delay_min ? low : cfg_b_delay_max;
    return low + next_random() % (high - low + 1);
  endfunction

  function automatic void violation(string message);
    image.protocol_errors++;
    $display("ERROR memory %0d: %s at cycle %0d", Index, message, cycle);
  endfunction

  function automatic line_addr_t line_of(logic [AddrWidth-1:0] addr);
    return addr[AddrWidth-1:LineOffsetBits];
  endfunction

  // Beat data from the image
  function automatic logic [DataWidth-1:0] image_beat(logic [AddrWidth-1:0] addr);
    line_data_t  line;
    int unsigned half;
    line = image.read_line(line_of(addr));
    half = 32'(addr[LineOffsetBits-1:$clog2(BeatBytes)]);
    return line[half*DataWidth+:DataWidth];
  endfunction

  function automatic void sample_burst(int unsigned slot);
    logic [DataWidth-1:0] beats[$];
    for (int unsigned beat = 0; beat < reads[slot].beats; beat++) begin
      logic [AddrWidth-1:0] addr;
      addr = reads[slot].addr + AddrWidth'(beat * BeatBytes);
      if (reads[slot].error) beats.push_back({8{next_random()}});
      else beats.push_back(image_beat(addr));
    end
    read_data[reads[slot].order] = beats;
    reads[slot].sampled = 1'b1;
  endfunction

  // A read burst may send when due and no older burst of its ID is left
  function automatic bit read_eligible(int unsigned slot);
    if (reads[slot].due > cycle) return 1'b0;
    for (int unsigned older = 0; older < slot; older++) begin
      if (reads[older].id == reads[slot].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit write_eligible(int unsigned slot);
    if (writes[slot].got < writes[slot].beats || writes[slot].due > cycle) return 1'b0;
    for (int unsigned older = 0; older < slot; older++) begin
      if (writes[older].id == writes[slot].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Apply a finished write burst to the image, or drop it with an error
  function automatic bit commit_write(int unsigned slot);
    bit failed;
    wbeat_t beats[$];
    beats  = write_data[writes[slot].order];
    failed = chance(cfg.write_error_permille);
    for (int unsigned beat = 0; beat < writes[slot].beats; beat++) begin
      if (image.take_write_error(line_of(writes[slot].addr + AddrWidth'(beat * BeatBytes)))) begin
        failed = 1'b1;
      end
    end
    // Report each line once, with the strobes of all its beats
    begin
      line_addr_t line;
      line_data_t data;
      line_strb_t strb;
      line = line_of(writes[slot].addr);
      data = '0;
      strb = '0;
      for (int unsigned beat = 0; beat < writes[slot].beats; beat++) begin
        logic [AddrWidth-1:0] addr;
        int unsigned half;
        addr = writes[slot].addr + AddrWidth'(beat * BeatBytes);
        half = 32'(addr[LineOffsetBits-1:$clog2(BeatBytes)]);
        if (line_of(addr) != line) begin
          if (failed) image.write_failed(Index, line, data, strb);
          else image.write_line(line, data, strb);
          line = line_of(addr);
          data = '0;
          strb = '0;
        end
        data[half*DataWidth+:DataWidth] = beats[beat].data;
        strb[half*StrbWidth+:StrbWidth] = beats[beat].strb;
      end
      if (failed) image.write_failed(Index, line, data, strb);
      else image.write_line(line, data, strb);
    end
    write_data.delete(writes[slot].order);
    return failed;
  endfunction

  // Address channel checks
  function automatic void check_address(string channel, logic [AddrWidth-1:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                        logic [2:0] prot);
    if (len != 8'(BeatsPerLine - 1)) violation($sformatf("%s length %0d", channel, len));
    if (size != 3'($clog2(BeatBytes))) violation($sformatf("%s size %0d", channel, size));
    if (burst != BurstIncr) violation($sformatf("%s burst type %0d", channel, burst));
    if (addr[LineOffsetBits-1:0] != '0)
      violation($sformatf("%s address %h unaligned", channel, addr));
    if (cache != LineCache) violation($sformatf("%s cache %b", channel, cache));
    if (prot != 3'b000) violation($sformatf("%s prot %b", channel, prot));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      read_data.delete();
      writes.delete();
      write_data.delete();
      early.delete();
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rid     <= '0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= RespOkay;
      m_axi_rlast   <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bid     <= '0;
      m_axi_bresp   <= RespOkay;
      ar_wait       <= 1'b0;
      aw_wait       <= 1'b0;
      w_wait        <= 1'b0;
      read_current  = -1;
      write_current = -1;
    end else begin
      cycle++;

      // Stability of held requests
      if (ar_wait && (!m_axi_arvalid || m_axi_arid != ar_id_q || m_axi_araddr != ar_addr_q)) begin
        violation("AR changed while waiting");
      end
      if (aw_wait && (!m_axi_awvalid || m_axi_awid != aw_id_q || m_axi_awaddr != aw_addr_q)) begin
        violation("AW changed while waiting");
      end
      if (w_wait && (!m_axi_wvalid || m_axi_wdata != w_data_q || m_axi_wstrb != w_strb_q)) begin
        violation("W changed while waiting");
      end
      ar_wait   <= m_axi_arvalid && !m_axi_arready;
      aw_wait   <= m_axi_awvalid && !m_axi_awready;
      w_wait    <= m_axi_wvalid && !m_axi_wready;
      ar_id_q   <= m_axi_arid;
      ar_addr_q <= m_axi_araddr;
      aw_id_q   <= m_axi_awid;
      aw_addr_q <= m_axi_awaddr;
      w_data_q  <= m_axi_wdata;
      w_strb_q  <= m_axi_wstrb;

      // The cache keeps RREADY high, and BREADY while writes are outstanding
      if (m_axi_rvalid && !m_axi_rready) violation("RREADY low with a beat presented");
      if (m_axi_bvalid && !m_axi_bready) violation("BREADY low with a response presented");

      // AR accepted
      if (m_axi_arvalid && m_axi_arready) begin
        read_burst_t burst;
        check_address("AR", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                      m_axi_arprot);
        if (int'(m_axi_arid) >= NumMshrs) violation($sformatf("ARID %0d is no MSHR", m_axi_arid));
        burst.id = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.beats = 32'(m_axi_arlen) + 1;
        burst.sent = 0;
        burst.due = cycle + 64'(latency());
        burst.error = chance(cfg.read_error_permille);
        if (image.take_read_error(line_of(m_axi_araddr))) burst.error = 1'b1;
        burst.sampled = 1'b0;
        burst.order   = order_next++;
        image.note_read(line_of(m_axi_araddr));
        ar_count++;
        reads.push_back(burst);
        if (next_random() % 2 == 0) sample_burst(reads.size() - 1);
      end

      // AW accepted, with any W beats that came first
      if (m_axi_awvalid && m_axi_awready) begin
        write_burst_t burst;
        wbeat_t none[$];
        check_address("AW", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
                      m_axi_awprot);
        foreach (writes[slot]) begin
          if (line_of(
                  writes[slot].addr
              ) == line_of(
                  m_axi_awaddr
              ) && writes[slot].id != m_axi_awid) begin
            violation($sformatf(
                      "write-backs of line %h with AWIDs %0d and %0d",
                      line_of(
                          m_axi_awaddr
                      ),
                      writes[slot].id,
                      m_axi_awid
                      ));
          end
        end
        burst.id = m_axi_awid;
        burst.addr = m_axi_awaddr;
        burst.beats = 32'(m_axi_awlen) + 1;
        burst.got = 0;
        burst.due = 0;
        burst.order = order_next++;
        aw_count++;
        write_data[burst.order] = none;
        writes.push_back(burst);
      end

      // W accepted
      if (m_axi_wvalid && m_axi_wready) begin
        wbeat_t beat;
        beat.data = m_axi_wdata;
        beat.strb = m_axi_wstrb;
        beat.last = m_axi_wlast;
        early.push_back(beat);
      end

      // Hand early beats to write bursts in AW order
      foreach (writes[slot]) begin
        while (early.size() > 0 && writes[slot].got < writes[slot].beats) begin
          wbeat_t beat;
          beat = early.pop_front();
          if (beat.last != (writes[slot].got == writes[slot].beats - 1)) begin
            violation(
                $sformatf(
                "WLAST %0d on beat %0d of %0d", beat.last, writes[slot].got, writes[slot].beats));
          end
          write_data[writes[slot].order].push_back(beat);
          writes[slot].got++;
          if (writes[slot].got == writes[slot].beats) writes[slot].due = cycle + 64'(b_delay());
        end
      end

      // R beat taken
      if (m_axi_rvalid && m_axi_rready) begin
        reads[read_current].sent++;
        if (reads[read_current].sent == reads[read_current].beats) begin
          read_data.delete(reads[read_current].order);
          reads.delete(read_current);
        end
        read_current = -1;
      end

      // Next R beat: continue a started burst unless interleaving, else pick any eligible
      if (read_current < 0) begin
        automatic int candidates[$];
        int started;
        started = -1;
        foreach (reads[slot]) begin
          if (reads[slot].sent > 0 && started < 0) started = slot;
          if (read_eligible(slot)) candidates.push_back(slot);
        end
        read_current = -1;
        if (started >= 0 && !cfg.interleave_r) read_current = started;
        else if (candidates.size() > 0) begin
          read_current = candidates[next_random()%candidates.size()];
        end
        if (read_current >= 0) begin
          if (!reads[read_current].sampled) sample_burst(read_current);
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= reads[read_current].id;
          m_axi_rdata  <= read_data[reads[read_current].order][reads[read_current].sent];
          m_axi_rresp  <= reads[read_current].error ? cfg_read_error_resp : RespOkay;
          m_axi_rlast  <= reads[read_current].sent == reads[read_current].beats - 1;
          if (reads[read_current].error && reads[read_current].sent == 0) r_error_count++;
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rlast  <= 1'b0;
        end
      end

      // B taken
      if (m_axi_bvalid && m_axi_bready) begin
        writes.delete(write_current);
        write_current = -1;
      end

      // Next B: memory is updated when B is presented, in AW order per ID
      if (write_current < 0) begin
        automatic int candidates[$];
        foreach (writes[slot]) if (write_eligible(slot)) candidates.push_back(slot);
        if (candidates.size() > 0) begin
          bit failed;
          write_current = candidates[next_random()%candidates.size()];
          failed = commit_write(write_current);
          if (failed) b_error_count++;
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= writes[write_current].id;
          m_axi_bresp  <= failed ? cfg_write_error_resp : RespOkay;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      // Backpressure for the next cycle
      m_axi_arready <= !chance(cfg.ar_stall_permille);
      m_axi_awready <= !chance(cfg.aw_stall_permille);
      m_axi_wready  <= early.size() < EarlyBeats && !chance(cfg.w_stall_permille);
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
