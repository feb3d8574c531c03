// Slice test environment

// The environment keeps its bookkeeping in blocking variables inside its clocked process.
/* verilator lint_off BLKSEQ */
module tb_slice_env
  import lnd_pkg::*;
  import lnd_ref_model_pkg::*;
#(
    parameter int SliceIndex = 0,
    parameter int SetsPerSlice = 16,
    parameter int RspQueueDepth = 16,
    parameter int InQueueDepth = 16,
    parameter int MemIndex = 0,
    parameter int unsigned Seed = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic finished,
    output int   tests_passed,
    output int   tests_failed
);

  localparam int SetBits = $clog2(SetsPerSlice);
  localparam int ReadTags = RobEntries;
  localparam int WriteTags = WriteBursts;
  localparam int TagSpace = 64;
  localparam int ClearTimeout = 4 * SetsPerSlice + 2000;
  localparam way_mask_t AllWays = 16'hFFFF;
  localparam way_mask_t NoWays = 16'h0000;
  localparam logic [1:0] BothHalves = 2'b11;

  // Crossbar side
  logic       [  NumPorts-1:0] xbar_slice_req_valid;
  line_req_t  [  NumPorts-1:0] xbar_slice_req;
  logic       [  NumPorts-1:0] slice_xbar_req_issue;
  logic       [  NumPorts-1:0] slice_xbar_req_commit;
  logic       [  NumPorts-1:0] slice_xbar_req_rewind;
  logic       [  NumPorts-1:0] slice_xbar_rsp_valid;
  rsp_beat_t  [  NumPorts-1:0] slice_xbar_rsp_beat;
  logic       [  NumPorts-1:0] xbar_slice_rsp_credit;
  logic       [  NumPorts-1:0] slice_xbar_wack_valid;
  wack_t      [  NumPorts-1:0] slice_xbar_wack;

  // Control side
  logic                        slice_ctrl_clear_done;
  logic                        slice_ctrl_wb_err_valid;
  wb_err_t                     slice_ctrl_wb_err;
  logic                        slice_ctrl_hit_valid;
  part_id_t                    slice_ctrl_hit_part;
  part_occ_t                   slice_ctrl_occ;
  logic                        slice_ctrl_ecc_err_valid;
  ecc_err_t                    slice_ctrl_ecc_err;
  logic                        slice_ctrl_ecc_corr_valid;

  // Maintenance walker and prefill queue
  logic                        maint_slice_start;
  maint_cmd_t                  maint_slice_cmd;
  logic                        slice_maint_done;
  logic                        stash_slice_pf_valid;
  pf_req_t                     stash_slice_pf;
  logic                        slice_stash_pf_ready;
  logic                        slice_stash_pf_done_valid;
  logic                        slice_stash_pf_done_err;

  // Memory side
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic       [MemIdWidth-1:0] m_axi_awid;
  logic       [ AddrWidth-1:0] m_axi_awaddr;
  logic       [           7:0] m_axi_awlen;
  logic       [           2:0] m_axi_awsize;
  logic       [           1:0] m_axi_awburst;
  logic       [           3:0] m_axi_awcache;
  logic       [           2:0] m_axi_awprot;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic       [ DataWidth-1:0] m_axi_wdata;
  logic       [ StrbWidth-1:0] m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic       [MemIdWidth-1:0] m_axi_bid;
  logic       [           1:0] m_axi_bresp;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic       [MemIdWidth-1:0] m_axi_arid;
  logic       [ AddrWidth-1:0] m_axi_araddr;
  logic       [           7:0] m_axi_arlen;
  logic       [           2:0] m_axi_arsize;
  logic       [           1:0] m_axi_arburst;
  logic       [           3:0] m_axi_arcache;
  logic       [           2:0] m_axi_arprot;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic       [MemIdWidth-1:0] m_axi_rid;
  logic       [ DataWidth-1:0] m_axi_rdata;
  logic       [           1:0] m_axi_rresp;
  logic                        m_axi_rlast;

  // Memory model side of the R and B hold stage
  logic                        memory_rvalid;
  logic                        memory_rready;
  logic       [MemIdWidth-1:0] memory_rid;
  logic       [ DataWidth-1:0] memory_rdata;
  logic       [           1:0] memory_rresp;
  logic                        memory_rlast;
  logic                        memory_bvalid;
  logic                        memory_bready;
  logic       [MemIdWidth-1:0] memory_bid;
  logic       [           1:0] memory_bresp;

  // Local reset for recovery after a hang
  logic                        local_rst_n;
  logic                        dut_rst_n;
  assign dut_rst_n = rst_n && local_rst_n;

  lnd_slice #(
      .SliceIndex   (SliceIndex),
      .SetsPerSlice (SetsPerSlice),
      .RspQueueDepth(RspQueueDepth)
  ) u_slice (
      .clk                      (clk),
      .rst_n                    (dut_rst_n),
      .xbar_slice_req_valid     (xbar_slice_req_valid),
      .xbar_slice_req           (xbar_slice_req),
      .slice_xbar_req_issue     (slice_xbar_req_issue),
      .slice_xbar_req_commit    (slice_xbar_req_commit),
      .slice_xbar_req_rewind    (slice_xbar_req_rewind),
      .slice_xbar_rsp_valid     (slice_xbar_rsp_valid),
      .slice_xbar_rsp_beat      (slice_xbar_rsp_beat),
      .xbar_slice_rsp_credit    (xbar_slice_rsp_credit),
      .slice_xbar_wack_valid    (slice_xbar_wack_valid),
      .slice_xbar_wack          (slice_xbar_wack),
      .slice_ctrl_clear_done    (slice_ctrl_clear_done),
      .slice_ctrl_wb_err_valid  (slice_ctrl_wb_err_valid),
      .slice_ctrl_wb_err        (slice_ctrl_wb_err),
      .slice_ctrl_hit_valid     (slice_ctrl_hit_valid),
      .slice_ctrl_hit_part      (slice_ctrl_hit_part),
      .slice_ctrl_occ           (slice_ctrl_occ),
      .slice_ctrl_ecc_err_valid (slice_ctrl_ecc_err_valid),
      .slice_ctrl_ecc_err       (slice_ctrl_ecc_err),
      .slice_ctrl_ecc_corr_valid(slice_ctrl_ecc_corr_valid),
      .maint_slice_start        (maint_slice_start),
      .maint_slice_cmd          (maint_slice_cmd),
      .slice_maint_done         (slice_maint_done),
      .stash_slice_pf_valid     (stash_slice_pf_valid),
      .stash_slice_pf           (stash_slice_pf),
      .slice_stash_pf_ready     (slice_stash_pf_ready),
      .slice_stash_pf_done_valid(slice_stash_pf_done_valid),
      .slice_stash_pf_done_err  (slice_stash_pf_done_err),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast)
  );

  lnd_axi_mem_bfm #(
      .Index     (MemIndex),
      .LatencyMin(60),
      .LatencyMax(200),
      .Seed      (Seed)
  ) u_memory (
      .clk          (clk),
      .rst_n        (dut_rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (memory_bvalid),
      .m_axi_bready (memory_bready),
      .m_axi_bid    (memory_bid),
      .m_axi_bresp  (memory_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (memory_rvalid),
      .m_axi_rready (memory_rready),
      .m_axi_rid    (memory_rid),
      .m_axi_rdata  (memory_rdata),
      .m_axi_rresp  (memory_rresp),
      .m_axi_rlast  (memory_rlast)
  );

  // R and B hold stage: passes the memory model through unless a test holds responses, and then
  // takes them into a queue and hands them on when released
  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    logic [DataWidth-1:0]  data;
    logic [1:0]            resp;
    logic                  last;
  } held_r_t;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    logic [1:0]            resp;
  } held_b_t;

  logic    r_stage_on;
  logic    r_stage_valid;
  held_r_t r_stage_beat;
  logic    b_stage_on;
  logic    b_stage_valid;
  held_b_t b_stage_rsp;

  assign m_axi_rvalid  = r_stage_on ? r_stage_valid : memory_rvalid;
  assign m_axi_rid     = r_stage_on ? r_stage_beat.id : memory_rid;
  assign m_axi_rdata   = r_stage_on ? r_stage_beat.data : memory_rdata;
  assign m_axi_rresp   = r_stage_on ? r_stage_beat.resp : memory_rresp;
  assign m_axi_rlast   = r_stage_on ? r_stage_beat.last : memory_rlast;
  assign memory_rready = r_stage_on ? 1'b1 : m_axi_rready;
  assign m_axi_bvalid  = b_stage_on ? b_stage_valid : memory_bvalid;
  assign m_axi_bid     = b_stage_on ? b_stage_rsp.id : memory_bid;
  assign m_axi_bresp   = b_stage_on ? b_stage_rsp.resp : memory_bresp;
  assign memory_bready = b_stage_on ? 1'b1 : m_axi_bready;

  // Bit flips in the data array: the column RAM of a bank and granule holds the line of set S and
  // way W at row (S / 4) * 16 + W, as {check[7:0], data[63:0]} of the granule
  localparam int CodeBits = 72;
  event flip_event;
  int flip_bank;
  int flip_column;
  int flip_row;
  logic [CodeBits-1:0] flip_mask;

  for (genvar bank = 0; bank < 4; bank++) begin : g_flip_bank
    for (genvar column = 0; column < GranulesPerLine; column++) begin : g_flip_column
      always @(flip_event) begin
        if (flip_bank == bank && flip_column == column) begin
          u_slice.u_data_array.g_bank[bank].g_column[column].u_ram.g_array.flip_bits(flip_row,
                                                                                     flip_mask);
        end
      end
    end
  end

  task automatic flip_data(int unsigned set, int way, int granule, logic [CodeBits-1:0] mask);
    flip_bank = int'(set % 4);
    flip_column = granule;
    flip_row = int'(set / 4) * NumWays + way;
    flip_mask = mask;
    ->flip_event;
    #0;
  endtask

  // Request as a test hands it over
  typedef struct {
    int unsigned id;
    int port;
    line_req_t req;
  } tb_req_t;

  // Input queue entry
  typedef struct {
    int unsigned id;
    int key;
    bit write;
    line_req_t req;
  } queue_entry_t;

  // Request waiting for its answer
  typedef struct {
    int unsigned id;
    int port;
    bit write;
    line_addr_t line;
    logic [1:0] halves;
    logic [1:0] got;
    bit consume;
    bit committed;
    bit error;
    line_strb_t good;
    int unsigned handle;
    longint unsigned push_cycle;
    line_data_t data;
  } open_t;

  // Memory-side burst seen on the bus
  typedef struct {
    line_addr_t line;
    longint unsigned cycle;
  } bus_event_t;

  string name;
  lnd_ref_model model;
  lnd_dram_image image;
  lnd_mem_cfg mem;
  longint unsigned cycle;
  int unsigned next_id;

  // Queue state per port
  queue_entry_t inq[NumPorts][$];
  int issue_ptr[NumPorts];
  tb_req_t pending[NumPorts][$];
  int link_busy[NumPorts];
  int rsp_fill[NumPorts];
  bit read_tag_busy[NumPorts][ReadTags];
  bit write_tag_busy[NumPorts][WriteTags];

  // Knobs that tests set
  bit hold_drain[NumPorts];
  bit hold_r;
  bit hold_b;
  int unsigned release_r_bursts;
  int unsigned release_b_responses;
  int unsigned drain_stall_permille;
  int unsigned push_stall_permille;

  // Open and finished requests
  open_t open_reads[int];
  open_t open_writes[int];
  longint unsigned done_cycle[int unsigned];
  longint unsigned done_push_cycle[int unsigned];
  line_data_t done_data[int unsigned];
  bit done_error[int unsigned];

  // Responses held back from the slice
  held_r_t r_held[$];
  held_b_t b_held[$];

  // Memory bus log
  bus_event_t ar_log[$];
  bus_event_t aw_log[$];
  bus_event_t wlast_log[$];
  bus_event_t b_log[$];
  bus_event_t rearm_log[$];
  line_addr_t aw_order[$];
  line_addr_t w_order[$];
  int memory_open_reads;
  int memory_open_writes;
  int memory_max_open_writes;

  // Write-back error reports
  line_addr_t wb_err_expect[$];
  int failed_log_seen;

  // Control-side events: hits per partition, data error reports, walker and
  // prefill completions
  int unsigned hits_seen[NumParts];
  ecc_err_t ecc_seen[$];
  int unsigned ecc_corr_seen;
  int unsigned maint_done_seen;
  int unsigned pf_done_seen;
  int unsigned pf_err_seen;
  pf_req_t pf_pending[$];

  // Counts
  int unsigned protocol_errors;
  int unsigned rewinds[NumPorts];
  int unsigned commits[NumPorts];
  int unsigned read_beats_error;
  longint unsigned reads_done;
  int unsigned port_reads_done[NumPorts];
  longint unsigned writes_done;
  longint unsigned write_replays;
  longint unsigned failed_write_replays;
  longint unsigned read_replays;
  int unsigned acks_seen[NumPorts];

  // After a time-out the rest of a test skips its waits; the slice is reset at the end of it
  bit hung;

  // Event trace, with +trace
  bit trace;

  // Random numbers of this environment, varied by +seed=N
  logic [63:0] rng;
  int unsigned run_seed;

  function automatic int unsigned rand32();
    rng ^= rng >> 12;
    rng ^= rng << 25;
    rng ^= rng >> 27;
    return 32'((rng * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return limit == 0 ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  function automatic line_data_t rand_line();
    line_data_t data;
    for (int word = 0; word < LineDataWidth / 32; word++) data[word*32+:32] = rand32();
    return data;
  endfunction

  function automatic void error(string message);
    protocol_errors++;
    if (protocol_errors <= 40) $display("ERROR %s cycle %0d: %s", name, cycle, message);
  endfunction

  // Line address of a tag and set in this slice
  function automatic line_addr_t make_line(int unsigned set, int unsigned tag);
    line_addr_t line;
    line = '0;
    line[SetBits+1:2] = SetBits'(set);
    line[LineAddrWidth-1:SetBits+2] = (LineAddrWidth - SetBits - 2)'(tag);
    line[1:0] = 2'(SliceIndex) ^ line[3:2] ^ line[5:4] ^ line[7:6];
    return line;
  endfunction

  function automatic int unsigned set_index(line_addr_t line);
    return 32'(line[SetBits+1:2]);
  endfunction

  function automatic line_strb_t half_strb(int half);
    line_strb_t strb;
    strb = '0;
    strb[half*StrbWidth+:StrbWidth] = '1;
    return strb;
  endfunction

  function automatic logic [1:0] halves_of(line_strb_t strb);
    return {|strb[StrbWidth+:StrbWidth], |strb[0+:StrbWidth]};
  endfunction

  function automatic bit partial_of(line_strb_t strb);
    for (int granule = 0; granule < GranulesPerLine; granule++) begin
      if (strb[granule*8+:8] != '0 && strb[granule*8+:8] != '1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Test interface: requests are queued here and pushed by the bus process

  function automatic int unsigned send_read(int port, line_addr_t line, logic [1:0] halves,
                                            way_mask_t mask, part_id_t part = '0,
                                            bit consume = 1'b0);
    tb_req_t request;
    request.id = ++next_id;
    request.port = port;
    request.req = '0;
    request.req.hdr.write = 1'b0;
    request.req.hdr.line_addr = line;
    request.req.hdr.halves = halves;
    request.req.hdr.mask = mask;
    request.req.hdr.part = part;
    request.req.hdr.consume_once = consume;
    pending[port].push_back(request);
    return request.id;
  endfunction

  function automatic int unsigned send_write(int port, line_addr_t line, line_data_t data,
                                             line_strb_t strb, way_mask_t mask, part_id_t part = '0,
                                             bit stash = 1'b0);
    tb_req_t request;
    request.id = ++next_id;
    request.port = port;
    request.req = '0;
    request.req.hdr.write = 1'b1;
    request.req.hdr.line_addr = line;
    request.req.hdr.halves = halves_of(strb);
    request.req.hdr.mask = mask;
    request.req.hdr.part = part;
    request.req.hdr.stash = stash;
    request.req.hdr.partial = partial_of(strb);
    for (int index = 0; index < LineBytes; index++) begin
      if (strb[index]) request.req.data[index*8+:8] = data[index*8+:8];
    end
    request.req.strb = strb;
    pending[port].push_back(request);
    return request.id;
  endfunction

  // Writes of one port are applied in order, and reads of one port never go back; a read and a
  // write of one port are ordered only by time
  function automatic int write_stream(int port);
    return port;
  endfunction

  function automatic int read_stream(int port);
    return NumPorts + port;
  endfunction

  // Bus process steps

  function automatic int free_tag(int port, bit write);
    if (write) begin
      for (int tag = 0; tag < WriteTags; tag++) if (!write_tag_busy[port][tag]) return tag;
    end else begin
      for (int tag = 0; tag < ReadTags; tag++) if (!read_tag_busy[port][tag]) return tag;
    end
    return -1;
  endfunction

  function automatic void push_request(int port);
    tb_req_t request;
    queue_entry_t entry;
    open_t open;
    int tag;
    if (link_busy[port] > 0) begin
      link_busy[port]--;
      return;
    end
    if (pending[port].size() == 0 || inq[port].size() >= InQueueDepth) return;
    if (chance(push_stall_permille)) return;
    tag = free_tag(port, pending[port][0].req.hdr.write);
    if (tag < 0) return;
    request = pending[port].pop_front();
    request.req.hdr.tag = req_tag_t'(tag);
    open.id = request.id;
    open.port = port;
    open.write = request.req.hdr.write;
    open.line = request.req.hdr.line_addr;
    open.halves = request.req.hdr.halves;
    open.got = '0;
    open.consume = request.req.hdr.consume_once;
    open.committed = 1'b0;
    open.error = 1'b0;
    open.good = '0;
    open.push_cycle = cycle;
    open.data = '0;
    if (open.write) begin
      open.handle = model.write_issue(open.line, request.req.data, request.req.strb, cycle,
                                      write_stream(port));
      write_tag_busy[port][tag] = 1'b1;
      open_writes[port*TagSpace+tag] = open;
      if (request.req.hdr.halves == BothHalves) link_busy[port] = 1;
    end else begin
      open.handle = model.read_issue(open.line, cycle, read_stream(port), open.consume);
      read_tag_busy[port][tag] = 1'b1;
      open_reads[port*TagSpace+tag] = open;
    end
    if (trace) begin
      $display(
          "%s %0d: push port %0d id %0d model %0d %s line %h tag %0d halves %b mask %h%s%s%s%s",
          name, cycle, port, request.id, open.handle, open.write ? "write" : "read", open.line,
          tag, open.halves, request.req.hdr.mask, request.req.hdr.consume_once ? " consume" : "",
          request.req.hdr.stash ? " stash" : "", request.req.hdr.partial ? " partial" : "",
          open.write ? $sformatf(" strb %h", request.req.strb) : "");
    end
    entry.id = request.id;
    entry.key = port * TagSpace + tag;
    entry.write = open.write;
    entry.req = request.req;
    inq[port].push_back(entry);
  endfunction

  // Issue, commit and rewind from the slice
  function automatic void step_queue(int port);
    logic issue, commit, rewind;
    issue  = slice_xbar_req_issue[port];
    commit = slice_xbar_req_commit[port];
    rewind = slice_xbar_req_rewind[port];
    if ($isunknown({issue, commit, rewind})) begin
      error($sformatf("port %0d queue controls unknown", port));
      return;
    end
    if (commit && rewind) error($sformatf("port %0d commit and rewind together", port));
    if (trace && (issue || commit || rewind)) begin
      $display("%s %0d: port %0d%s%s%s (issue pointer %0d of %0d)", name, cycle, port,
               issue ? " issue" : "", commit ? " commit" : "", rewind ? " rewind" : "",
               issue_ptr[port], inq[port].size());
    end
    if (issue && issue_ptr[port] >= inq[port].size()) begin
      error($sformatf("port %0d issue without an entry", port));
      issue = 1'b0;
    end
    if (commit) begin
      if (issue_ptr[port] == 0) begin
        error($sformatf("port %0d commit with no issued entry", port));
      end else begin
        queue_entry_t entry;
        entry = inq[port].pop_front();
        issue_ptr[port]--;
        commits[port]++;
        if (entry.write && open_writes.exists(entry.key)) open_writes[entry.key].committed = 1'b1;
        if (!entry.write && open_reads.exists(entry.key)) open_reads[entry.key].committed = 1'b1;
      end
    end
    if (rewind) begin
      if (issue_ptr[port] == 0) error($sformatf("port %0d rewind with no issued entry", port));
      issue_ptr[port] = 0;
      rewinds[port]++;
    end else if (issue) begin
      issue_ptr[port]++;
    end
  endfunction

  function automatic void finish_request(open_t open, bit failed);
    done_cycle[open.id] = cycle;
    done_push_cycle[open.id] = open.push_cycle;
    done_data[open.id] = open.data;
    done_error[open.id] = failed;
  endfunction

  // One response beat into the response queue
  function automatic void take_beat(int port, rsp_beat_t beat);
    int key;
    open_t open;
    logic [1:0] expect_left;
    key = port * TagSpace + int'(beat.rob_idx);
    rsp_fill[port]++;
    if (rsp_fill[port] > RspQueueDepth) begin
      error($sformatf("port %0d response queue overflow (%0d beats)", port, rsp_fill[port]));
    end
    if (!open_reads.exists(key)) begin
      error($sformatf("port %0d response for idle ROB index %0d", port, beat.rob_idx));
      return;
    end
    open = open_reads[key];
    if (trace) begin
      $display("%s %0d: beat port %0d id %0d half %0d last %0d slverr %0d", name, cycle, port,
               open.id, beat.beat, beat.last, beat.slverr);
    end
    if (!open.committed) begin
      error($sformatf("port %0d read %0d answered before commit", port, open.id));
    end
    if (!open.halves[beat.beat] || open.got[beat.beat]) begin
      error($sformatf(
            "port %0d read %0d unexpected beat %0d (halves %b got %b)",
            port,
            open.id,
            beat.beat,
            open.halves,
            open.got
            ));
      return;
    end
    if (beat.beat && open.halves[0] && !open.got[0]) begin
      error($sformatf("port %0d read %0d beat 1 before beat 0", port, open.id));
    end
    open.got[beat.beat] = 1'b1;
    expect_left = open.halves & ~open.got;
    if (beat.last != (expect_left == 2'b00)) begin
      error($sformatf(
            "port %0d read %0d last=%0d with halves %b got %b",
            port,
            open.id,
            beat.last,
            open.halves,
            open.got
            ));
    end
    open.data[beat.beat*DataWidth+:DataWidth] = beat.data;
    if (beat.slverr) begin
      open.error = 1'b1;
      read_beats_error++;
      model.read_skip(open.handle, half_strb(int'(beat.beat)));
    end else begin
      open.good |= half_strb(int'(beat.beat));
    end
    open_reads[key] = open;

    // Check the whole line at its last beat, so a torn line is seen
    if (expect_left == 2'b00) begin
      if (open.good != '0) void'(model.read_check(open.handle, open.good, open.data, cycle));
      model.read_complete(open.handle, cycle);
      finish_request(open, open.error);
      open_reads.delete(key);
      read_tag_busy[port][beat.rob_idx] = 1'b0;
      reads_done++;
      port_reads_done[port]++;
    end
  endfunction

  function automatic void take_wack(int port, wack_t wack);
    int key;
    open_t open;
    key = port * TagSpace + int'(wack.tag);
    acks_seen[port]++;
    if (int'(wack.tag) >= WriteTags || !open_writes.exists(key)) begin
      error($sformatf("port %0d write ack for idle tag %0d", port, wack.tag));
      return;
    end
    open = open_writes[key];
    if (trace)
      $display("%s %0d: ack port %0d id %0d slverr %0d", name, cycle, port, open.id, wack.slverr);
    if (!open.committed) error($sformatf("port %0d write %0d acked before commit", port, open.id));
    model.write_complete(open.handle, cycle, wack.slverr);
    finish_request(open, wack.slverr);
    open_writes.delete(key);
    write_tag_busy[port][int'(wack.tag)] = 1'b0;
    writes_done++;
  endfunction

  // Memory bus monitor
  function automatic void watch_memory();
    bus_event_t event_now;
    event_now.cycle = cycle;
    if (m_axi_arvalid && m_axi_arready) begin
      event_now.line = m_axi_araddr[AddrWidth-1:LineOffsetBits];
      ar_log.push_back(event_now);
      memory_open_reads++;
      if (trace) $display("%s %0d: AR line %h id %0d", name, cycle, event_now.line, m_axi_arid);
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
      memory_open_reads--;
      if (trace) $display("%s %0d: R last id %0d resp %0d", name, cycle, m_axi_rid, m_axi_rresp);
    end
    if (m_axi_awvalid && m_axi_awready) begin
      event_now.line = m_axi_awaddr[AddrWidth-1:LineOffsetBits];
      aw_log.push_back(event_now);
      aw_order.push_back(event_now.line);
      if (trace) $display("%s %0d: AW line %h id %0d", name, cycle, event_now.line, m_axi_awid);
      memory_open_writes++;
      if (memory_open_writes > memory_max_open_writes) begin
        memory_max_open_writes = memory_open_writes;
      end
    end
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
      if (aw_order.size() > 0) event_now.line = aw_order.pop_front();
      else event_now.line = '0;
      wlast_log.push_back(event_now);
    end
    if (m_axi_bvalid && m_axi_bready) begin
      if (trace) $display("%s %0d: B id %0d resp %0d", name, cycle, m_axi_bid, m_axi_bresp);
      event_now.line = '0;
      b_log.push_back(event_now);
      memory_open_writes--;
    end
    while (ar_log.size() > 4096) void'(ar_log.pop_front());
    while (aw_log.size() > 4096) void'(aw_log.pop_front());
    while (wlast_log.size() > 4096) void'(wlast_log.pop_front());
    while (b_log.size() > 4096) void'(b_log.pop_front());
  endfunction

  // Every write-back answered with SLVERR is reported, and nothing else
  function automatic void watch_wb_errors();
    while (failed_log_seen < image.failed_write_log.size()) begin
      if (image.failed_write_inst[failed_log_seen] == MemIndex) begin
        wb_err_expect.push_back(image.failed_write_log[failed_log_seen]);
      end
      failed_log_seen++;
    end
    if (slice_ctrl_wb_err_valid === 1'b1) begin
      int found;
      found = -1;
      foreach (wb_err_expect[index]) begin
        if (found < 0 && wb_err_expect[index] == slice_ctrl_wb_err.line_addr) found = index;
      end
      if (found < 0) begin
        error($sformatf(
              "write-back error reported for line %h without a failed write",
              slice_ctrl_wb_err.line_addr
              ));
      end else begin
        wb_err_expect.delete(found);
      end
    end
  endfunction

  // Count the control-side events and move the prefill queue
  function automatic void watch_control();
    if (slice_ctrl_hit_valid === 1'b1) hits_seen[slice_ctrl_hit_part]++;
    if (slice_ctrl_ecc_err_valid === 1'b1) begin
      ecc_seen.push_back(slice_ctrl_ecc_err);
      if (trace) begin
        $display("%s %0d: data error line %h kind %0d", name, cycle, slice_ctrl_ecc_err.line_addr,
                 slice_ctrl_ecc_err.kind);
      end
    end
    if (slice_ctrl_ecc_corr_valid === 1'b1) ecc_corr_seen++;
    if (slice_maint_done === 1'b1) maint_done_seen++;
    if (slice_stash_pf_done_valid === 1'b1) begin
      pf_done_seen++;
      if (slice_stash_pf_done_err === 1'b1) pf_err_seen++;
      if (trace) begin
        $display("%s %0d: prefill line done%s", name, cycle,
                 slice_stash_pf_done_err ? " with error" : "");
      end
    end
    if (stash_slice_pf_valid === 1'b1 && slice_stash_pf_ready === 1'b1) begin
      if (trace) $display("%s %0d: prefill line %h sent", name, cycle, pf_pending[0].line_addr);
      void'(pf_pending.pop_front());
    end
    stash_slice_pf_valid <= pf_pending.size() > 0;
    stash_slice_pf <= pf_pending.size() > 0 ? pf_pending[0] : '0;
  endfunction

  // Control outputs are never unknown out of reset
  function automatic void check_known();
    if ($isunknown(slice_xbar_req_issue)) error("slice_xbar_req_issue unknown");
    if ($isunknown(slice_xbar_req_commit)) error("slice_xbar_req_commit unknown");
    if ($isunknown(slice_xbar_req_rewind)) error("slice_xbar_req_rewind unknown");
    if ($isunknown(slice_xbar_rsp_valid)) error("slice_xbar_rsp_valid unknown");
    if ($isunknown(slice_xbar_wack_valid)) error("slice_xbar_wack_valid unknown");
    if ($isunknown(slice_ctrl_clear_done)) error("slice_ctrl_clear_done unknown");
    if ($isunknown(slice_ctrl_wb_err_valid)) error("slice_ctrl_wb_err_valid unknown");
    if ($isunknown(slice_ctrl_hit_valid)) error("slice_ctrl_hit_valid unknown");
    if ($isunknown(slice_ctrl_occ)) error("slice_ctrl_occ unknown");
    if ($isunknown(slice_ctrl_ecc_err_valid)) error("slice_ctrl_ecc_err_valid unknown");
    if ($isunknown(slice_ctrl_ecc_corr_valid)) error("slice_ctrl_ecc_corr_valid unknown");
    if ($isunknown(slice_maint_done)) error("slice_maint_done unknown");
    if ($isunknown(slice_stash_pf_ready)) error("slice_stash_pf_ready unknown");
    if ($isunknown(slice_stash_pf_done_valid)) error("slice_stash_pf_done_valid unknown");
    if ($isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready})) begin
      error($sformatf(
            "memory-side VALID or READY unknown (ar %b aw %b w %b r %b b %b)",
            m_axi_arvalid,
            m_axi_awvalid,
            m_axi_wvalid,
            m_axi_rready,
            m_axi_bready
            ));
    end
  endfunction

  // Hold stage steps: take what the memory model presents, hand on the oldest when not held
  function automatic void step_r_stage();
    if (r_stage_on && r_stage_valid && m_axi_rready === 1'b1) begin
      if (hold_r && r_held[0].last && release_r_bursts > 0) release_r_bursts--;
      void'(r_held.pop_front());
    end else if (r_stage_on && r_stage_valid) begin
      error("RREADY low with a held beat presented");
    end
    if (r_stage_on && memory_rvalid === 1'b1) begin
      r_held.push_back('{memory_rid, memory_rdata, memory_rresp, memory_rlast});
    end
    r_stage_valid <= r_held.size() > 0 && (!hold_r || release_r_bursts > 0);
    r_stage_beat <= r_held.size() > 0 ? r_held[0] : '0;
    r_stage_on <= hold_r || r_held.size() > 0;
  endfunction

  function automatic void step_b_stage();
    if (b_stage_on && b_stage_valid && m_axi_bready === 1'b1) begin
      if (hold_b && release_b_responses > 0) release_b_responses--;
      void'(b_held.pop_front());
    end else if (b_stage_on && b_stage_valid) begin
      error("BREADY low with a held response presented");
    end
    if (b_stage_on && memory_bvalid === 1'b1) b_held.push_back('{memory_bid, memory_bresp});
    b_stage_valid <= b_held.size() > 0 && (!hold_b || release_b_responses > 0);
    b_stage_rsp <= b_held.size() > 0 ? b_held[0] : '0;
    b_stage_on <= hold_b || b_held.size() > 0;
  endfunction

  // Response queue drain toward the port
  function automatic bit drain(int port);
    if (rsp_fill[port] == 0 || hold_drain[port]) return 1'b0;
    if (chance(drain_stall_permille)) return 1'b0;
    rsp_fill[port]--;
    return 1'b1;
  endfunction

  // Count the replay slots the pipeline takes, by the kind of target
  always @(posedge clk) begin
    if (dut_rst_n && u_slice.tag_mshr_replay_take_s0) begin
      if (u_slice.mshr_tag_replay.target.write && u_slice.mshr_tag_replay.fill_err) begin
        failed_write_replays++;
      end else if (u_slice.mshr_tag_replay.target.write) write_replays++;
      else if (!u_slice.mshr_tag_replay.target.prefill) read_replays++;
    end
  end

  // Log the lines of MSHRs re-armed by a replay that missed
  always @(posedge clk) begin
    if (dut_rst_n && u_slice.tag_mshr_op_valid_s2 && u_slice.tag_mshr_op_s2.op == lnd_slice_pkg::MshrOpRearm) begin
      rearm_log.push_back('{u_slice.tag_mshr_op_s2.line_addr, cycle});
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!dut_rst_n) begin
      xbar_slice_req_valid  <= '0;
      xbar_slice_req        <= '0;
      xbar_slice_rsp_credit <= '0;
      r_stage_on            <= 1'b0;
      r_stage_valid         <= 1'b0;
      r_stage_beat          <= '0;
      b_stage_on            <= 1'b0;
      b_stage_valid         <= 1'b0;
      b_stage_rsp           <= '0;
      stash_slice_pf_valid  <= 1'b0;
      stash_slice_pf        <= '0;
      r_held.delete();
      b_held.delete();

      // Every VALID and READY output is low in reset
      if (cycle > 2 && ({m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready} !== '0
                        || slice_xbar_rsp_valid !== '0 || slice_xbar_wack_valid !== '0)) begin
        error("a VALID or READY output is not low in reset");
      end
    end else begin
      check_known();
      if (cycle % 1024 == 0) model.check_obligations(cycle, 4000);
      watch_memory();
      watch_wb_errors();
      watch_control();
      step_r_stage();
      step_b_stage();
      for (int port = 0; port < NumPorts; port++) begin
        bit credit;
        step_queue(port);
        if (slice_xbar_rsp_valid[port] === 1'b1) take_beat(port, slice_xbar_rsp_beat[port]);
        else if (slice_xbar_rsp_valid[port] !== 1'b0) error("response valid unknown");
        if (slice_xbar_wack_valid[port] === 1'b1) take_wack(port, slice_xbar_wack[port]);
        else if (slice_xbar_wack_valid[port] !== 1'b0) error("write ack valid unknown");
        credit = drain(port);
        xbar_slice_rsp_credit[port] <= credit;
        push_request(port);
        xbar_slice_req_valid[port] <= issue_ptr[port] < inq[port].size();
        xbar_slice_req[port] <= issue_ptr[port] < inq[port].size() ? inq[port][issue_ptr[port]].req : '0;
      end
    end
  end

  // Waits and bus lookups

  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // Wait until the negedge before cycle target, so a request sent then is pushed in cycle target
  task automatic until_cycle(longint unsigned target);
    @(negedge clk);
    while (cycle + 1 < target && !hung) @(negedge clk);
  endtask

  function automatic int open_count();
    int count;
    count = open_reads.num() + open_writes.num();
    for (int port = 0; port < NumPorts; port++) count += pending[port].size();
    return count;
  endfunction

  function automatic int port_load(int port);
    int count;
    count = pending[port].size();
    foreach (open_reads[key]) if (open_reads[key].port == port) count++;
    foreach (open_writes[key]) if (open_writes[key].port == port) count++;
    return count;
  endfunction

  function automatic bit is_done(int unsigned id);
    return done_cycle.exists(id);
  endfunction

  task automatic wait_done(int unsigned id, int timeout, output bit ok);
    int waited;
    waited = 0;
    while (!done_cycle.exists(
        id
    ) && waited < timeout && !hung) begin
      tick();
      waited++;
    end
    ok = done_cycle.exists(id);
    if (!ok && !hung) begin
      hung = 1'b1;
      show_open();
    end
  endtask

  // Wait for all requests and memory traffic to finish
  task automatic wait_idle(int timeout, output bit ok);
    int waited;
    int quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 8 && waited < timeout && !hung) begin
      tick();
      waited++;
      if (open_count() == 0 && memory_open_reads == 0 && memory_open_writes == 0) quiet++;
      else quiet = 0;
    end
    ok = quiet >= 8;
    if (!ok && !hung) begin
      hung = 1'b1;
      show_open();
    end
  endtask

  function automatic void show_open();
    int shown;
    shown = 0;
    $display("%s: hang at cycle %0d: %0d reads, %0d writes open, memory %0d reads %0d writes", name,
             cycle, open_reads.num(), open_writes.num(), memory_open_reads, memory_open_writes);
    for (int port = 0; port < NumPorts; port++) begin
      $display("%s:   port %0d pending %0d queued %0d issued %0d response fill %0d hold %0d", name,
               port, pending[port].size(), inq[port].size(), issue_ptr[port], rsp_fill[port],
               hold_drain[port]);
    end
    foreach (open_reads[key]) begin
      if (shown < 8) begin
        $display("%s:   read %0d port %0d line %h halves %b got %b committed %0d pushed %0d", name,
                 open_reads[key].id, open_reads[key].port, open_reads[key].line,
                 open_reads[key].halves, open_reads[key].got, open_reads[key].committed,
                 open_reads[key].push_cycle);
      end
      shown++;
    end
    foreach (open_writes[key]) begin
      if (shown < 16) begin
        $display("%s:   write %0d port %0d line %h committed %0d pushed %0d", name,
                 open_writes[key].id, open_writes[key].port, open_writes[key].line,
                 open_writes[key].committed, open_writes[key].push_cycle);
      end
      shown++;
    end
  endfunction

  function automatic int unsigned count_events(ref bus_event_t log[$], line_addr_t line,
                                               longint unsigned since);
    int unsigned count;
    count = 0;
    foreach (log[index]) if (log[index].line == line && log[index].cycle >= since) count++;
    return count;
  endfunction

  task automatic wait_event(ref bus_event_t log[$], input line_addr_t line,
                            input longint unsigned since, input int timeout,
                            output longint unsigned when);
    int waited;
    waited = 0;
    when   = 0;
    while (waited < timeout && !hung) begin
      foreach (log[index]) begin
        if (when == 0 && log[index].line == line && log[index].cycle >= since) begin
          when = log[index].cycle;
        end
      end
      if (when != 0) break;
      tick();
      waited++;
    end
  endtask

  // Memory settings
  task automatic memory_fixed(int unsigned latency);
    mem.latency_min = latency;
    mem.latency_max = latency;
    mem.ar_stall_permille = 0;
    mem.aw_stall_permille = 0;
    mem.w_stall_permille = 0;
    mem.read_error_permille = 0;
    mem.write_error_permille = 0;
    mem.interleave_r = 1'b0;
  endtask

  task automatic memory_random(int unsigned stall, int unsigned read_errors,
                               int unsigned write_errors);
    mem.latency_min = 60;
    mem.latency_max = 200;
    mem.ar_stall_permille = stall;
    mem.aw_stall_permille = stall;
    mem.w_stall_permille = stall;
    mem.read_error_permille = read_errors;
    mem.write_error_permille = write_errors;
    mem.interleave_r = 1'b0;
  endtask

  task automatic quiet_knobs();
    drain_stall_permille = 0;
    push_stall_permille = 0;
    hold_r = 1'b0;
    hold_b = 1'b0;
    release_r_bursts = 0;
    release_b_responses = 0;
    for (int port = 0; port < NumPorts; port++) hold_drain[port] = 1'b0;
  endtask

  // Reset the slice and memory model after a hang, dropping everything in flight
  task automatic recover();
    $display("%s: resetting the slice after a hang", name);
    reset_slice();
  endtask

  // Reset the slice and memory model; the slice is empty afterwards
  task automatic reset_slice();
    @(negedge clk);
    local_rst_n = 1'b0;
    tick(4);
    for (int port = 0; port < NumPorts; port++) begin
      inq[port].delete();
      pending[port].delete();
      issue_ptr[port]  = 0;
      link_busy[port]  = 0;
      rsp_fill[port]   = 0;
      hold_drain[port] = 1'b0;
      for (int tag = 0; tag < ReadTags; tag++) read_tag_busy[port][tag] = 1'b0;
      for (int tag = 0; tag < WriteTags; tag++) write_tag_busy[port][tag] = 1'b0;
    end
    open_reads.delete();
    open_writes.delete();
    aw_order.delete();
    pf_pending.delete();
    maint_slice_start = 1'b0;
    wb_err_expect.delete();
    memory_open_reads  = 0;
    memory_open_writes = 0;
    model.cache_reset(cycle);
    hung = 1'b0;
    local_rst_n = 1'b1;
    wait_clear();
  endtask

  task automatic wait_clear();
    int waited;
    waited = 0;
    tick();
    while (slice_ctrl_clear_done !== 1'b1 && waited < ClearTimeout) begin
      tick();
      waited++;
    end
    if (slice_ctrl_clear_done !== 1'b1) error("state clear did not finish");
    else $display("%s: state clear done after %0d cycles", name, waited);
  endtask

  // Test bookkeeping
  string test_name;
  int unsigned test_base_model;
  int unsigned test_base_protocol;
  int unsigned test_base_memory;
  int unsigned test_notes;
  longint unsigned test_start;

  task automatic test_begin(string test);
    test_name = test;
    test_base_model = model.errors;
    test_base_protocol = protocol_errors;
    test_base_memory = image.protocol_errors;
    test_notes = 0;
    test_start = cycle;
    for (int port = 0; port < NumPorts; port++) begin
      rewinds[port] = 0;
      commits[port] = 0;
    end
    $display("%s: test %s started at cycle %0d", name, test, cycle);
  endtask

  // A failed expectation of the test itself
  function automatic void expect_true(bit condition, string message);
    if (!condition && !hung) begin
      test_notes++;
      $display("ERROR %s %s cycle %0d: %s", name, test_name, cycle, message);
    end
  endfunction

  task automatic test_end();
    bit ok;
    bit clean;
    int unsigned rewind_total;
    wait_idle(20000, ok);
    if (hung) test_notes++;
    else model.check_obligations(cycle, 0);
    expect_true(wb_err_expect.size() == 0, $sformatf(
                "%0d failed write-backs not reported", wb_err_expect.size()));
    wb_err_expect.delete();
    rewind_total = 0;
    for (int port = 0; port < NumPorts; port++) rewind_total += rewinds[port];
    clean = model.errors == test_base_model && protocol_errors == test_base_protocol &&
        image.protocol_errors == test_base_memory && test_notes == 0;
    if (clean) tests_passed++;
    else tests_failed++;
    $display(
        "%s: test %s %s in %0d cycles (model errors %0d, protocol errors %0d, memory errors %0d, notes %0d, rewinds %0d)",
        name, test_name, clean ? "PASS" : "FAIL", cycle - test_start,
        model.errors - test_base_model, protocol_errors - test_base_protocol,
        image.protocol_errors - test_base_memory, test_notes, rewind_total);
    if (hung) recover();
    quiet_knobs();
  endtask

  `include "tb_slice_tests.svh"

  initial begin
    name  = $sformatf("slice%0d_sets%0d", SliceIndex, SetsPerSlice);
    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", run_seed)) run_seed = 1;
    rng = 64'h9E37_79B9_7F4A_7C15 ^ (64'(Seed) << 8) ^ 64'(SetsPerSlice) ^ (64'(run_seed) << 32);
    $display("%s: seed %0d", name, run_seed);
    finished = 1'b0;
    tests_passed = 0;
    tests_failed = 0;
    local_rst_n = 1'b1;
    maint_slice_start = 1'b0;
    maint_slice_cmd = '0;
    cycle = 0;
    next_id = 0;
    model = new(name);
    image = dram_image();
    mem = mem_cfg(MemIndex);
    memory_random(0, 0, 0);
    quiet_knobs();
    for (int port = 0; port < NumPorts; port++) begin
      issue_ptr[port] = 0;
      link_busy[port] = 0;
      rsp_fill[port]  = 0;
    end
    @(posedge rst_n);
    wait_clear();
    run_tests();
    $display(
        "%s: %0d reads and %0d writes answered, %0d read checks over %0d bytes, %0d bytes with SLVERR",
        name, reads_done, writes_done, model.checks, model.bytes_checked, model.bytes_skipped);
    $display(
        "%s: %0d replays of read targets, %0d of write targets after an install, %0d after a failed fill",
        name, read_replays, write_replays, failed_write_replays);
    finished = 1'b1;
  end

endmodule
/* verilator lint_on BLKSEQ */
