// Invariant probes

// Hierarchical paths into the design, fixed at integration. With LND_TOP_PROBES defined the
// probes read them; without it they see nothing and report that they are not connected.
//   Request link of port p: valid, destination slice, ready per slice, flit (req_flit_t)
`define LND_PROBE_REQ_VALID(p) tb_top.u_dut.g_port[p].u_port.port_xbar_req_valid
`define LND_PROBE_REQ_SLICE(p) tb_top.u_dut.g_port[p].u_port.port_xbar_req_slice
`define LND_PROBE_REQ_READY(p) tb_top.u_dut.g_port[p].u_port.xbar_port_req_ready
`define LND_PROBE_REQ_FLIT(p) tb_top.u_dut.g_port[p].u_port.port_xbar_req_flit
//   Allocation in slice s at S2: valid, victim way (way_idx_t), mask of the request (way_mask_t)
`define LND_PROBE_ALLOC_VALID(s) \
  (tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_mshr_op_valid_s2 \
   && (tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_mshr_op_s2.op == lnd_slice_pkg::MshrOpAlloc) \
   && tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_mshr_op_s2.allocating)
`define LND_PROBE_ALLOC_WAY(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_mshr_op_s2.way
`define LND_PROBE_ALLOC_MASK(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.slot_s2_q.hdr.mask
//   Line of that allocation and whether its MSHR was allocated by a prefill
`define LND_PROBE_ALLOC_LINE(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_mshr_op_s2.line_addr
`define LND_PROBE_ALLOC_PREFILL(s) \
  tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_mshr_op_s2.target.prefill
//   Prefill lines and active masks, in the shared path list
`ifndef LND_PROBE_PF_VALID
`include "lnd_probe_paths.svh"
`endif

module lnd_top_probes
  import lnd_pkg::*;
  import lnd_ref_model_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input longint                               cycle,
    input logic   [NumPorts-1:0]                s_axi_awvalid,
    input logic   [NumPorts-1:0]                s_axi_awready,
    input logic   [NumPorts-1:0][AddrWidth-1:0] s_axi_awaddr,
    input logic   [NumPorts-1:0][          7:0] s_axi_awlen,
    input logic   [NumPorts-1:0][          2:0] s_axi_awsize,
    input logic   [NumPorts-1:0][          1:0] s_axi_awburst,
    input logic   [NumPorts-1:0][UserWidth-1:0] s_axi_awuser,
    input logic   [NumPorts-1:0]                s_axi_wvalid,
    input logic   [NumPorts-1:0]                s_axi_wready,
    input logic   [NumPorts-1:0][StrbWidth-1:0] s_axi_wstrb,
    input logic   [NumPorts-1:0]                s_axi_arvalid,
    input logic   [NumPorts-1:0]                s_axi_arready,
    input logic   [NumPorts-1:0][AddrWidth-1:0] s_axi_araddr,
    input logic   [NumPorts-1:0][          7:0] s_axi_arlen,
    input logic   [NumPorts-1:0][          2:0] s_axi_arsize,
    input logic   [NumPorts-1:0][          1:0] s_axi_arburst,
    input logic   [NumPorts-1:0][UserWidth-1:0] s_axi_aruser
);

  typedef logic [BeatsPerLine-1:0] halves_t;

  // One burst from its address handshake until its last line request. Its line requests are
  // listed in the order they must leave the port. A write request lists the halves its strobes
  // reach, filled in as its W beats arrive; one whose beats carry no strobe is never sent.
  typedef struct {
    longint key;
    part_id_t part;
    logic [2:0] size;
    logic [AddrWidth-1:0] beat_addr[$];
    int beat_request[$];
    line_addr_t request_line[$];
    halves_t request_halves[$];
    int request_last_beat[$];
    int beats_in;
    int next_request;
  } txn_t;

  lnd_ref_model model;
  int errors = 0;
  bit connected;
  longint line_requests = 0;
  longint allocations = 0;
  longint transactions = 0;
  longint next_key = 1;
  txn_t read_txns[NumPorts][$];
  txn_t write_txns[NumPorts][$];
  int request_flits[NumPorts];

  logic [NumPorts-1:0] req_valid;
  slice_idx_t req_slice[NumPorts];
  logic [NumSlices-1:0] req_ready[NumPorts];
  req_flit_t req_flit[NumPorts];
  logic [NumSlices-1:0] alloc_valid;
  way_idx_t alloc_way[NumSlices];
  way_mask_t alloc_mask[NumSlices];
  line_addr_t alloc_line[NumSlices];
  logic [NumSlices-1:0] alloc_prefill;
  logic [NumSlices-1:0] pf_valid;
  logic [NumSlices-1:0] pf_ready;
  pf_req_t pf_req[NumSlices];
  part_masks_t active_masks;

  // Prefill lines: sends, the masks sent with and not yet allocated, and the lines that the
  // tests' descriptors must send (count) or must not send (negative)
  longint pf_sent = 0;
  longint pf_sent_slice[NumSlices];
  longint pf_allocations = 0;
  longint pf_first_send = -1;
  bit pf_check_epochs = 1'b0;
  way_mask_t pf_sent_masks[line_addr_t][$];
  int pf_expected[line_addr_t];
  part_id_t pf_expected_part[line_addr_t];

`ifdef LND_TOP_PROBES
  assign connected = 1'b1;
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_probe
    assign req_valid[p] = `LND_PROBE_REQ_VALID(p);
    assign req_slice[p] = `LND_PROBE_REQ_SLICE(p);
    assign req_ready[p] = `LND_PROBE_REQ_READY(p);
    assign req_flit[p]  = `LND_PROBE_REQ_FLIT(p);
  end
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_probe
    assign alloc_valid[s]   = `LND_PROBE_ALLOC_VALID(s);
    assign alloc_way[s]     = `LND_PROBE_ALLOC_WAY(s);
    assign alloc_mask[s]    = `LND_PROBE_ALLOC_MASK(s);
    assign alloc_line[s]    = `LND_PROBE_ALLOC_LINE(s);
    assign alloc_prefill[s] = `LND_PROBE_ALLOC_PREFILL(s);
    assign pf_valid[s]      = `LND_PROBE_PF_VALID(s);
    assign pf_ready[s]      = `LND_PROBE_PF_READY(s);
    assign pf_req[s]        = `LND_PROBE_PF_REQ(s);
  end
  assign active_masks = `LND_PROBE_ACTIVE_MASKS;
`else
  assign connected     = 1'b0;
  assign req_valid     = '0;
  assign alloc_valid   = '0;
  assign alloc_prefill = '0;
  assign pf_valid      = '0;
  assign pf_ready      = '0;
  assign active_masks  = '0;
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_idle
    assign req_slice[p] = '0;
    assign req_ready[p] = '0;
    assign req_flit[p]  = '0;
  end
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_idle
    assign alloc_way[s]  = '0;
    assign alloc_mask[s] = '0;
    assign alloc_line[s] = '0;
    assign pf_req[s]     = '0;
  end
`endif

  function automatic void fail(string what);
    errors++;
    $display("ERROR: probe: %s (cycle %0d)", what, cycle);
  endfunction

  // Byte lanes of a beat, from its lowest byte to the top of its size window
  function automatic logic [StrbWidth-1:0] beat_lanes(logic [AddrWidth-1:0] addr, logic [2:0] size);
    logic [StrbWidth-1:0] lanes;
    int lower;
    int upper;
    lower = int'(addr % StrbWidth);
    upper = int'(((addr >> size) << size) % StrbWidth) + (1 << size) - 1;
    lanes = '0;
    for (int lane = lower; lane <= upper; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  // Open a burst: beat addresses as AXI4 defines them, then its line requests. Beats in a row
  // in one line form one request, so a WRAP inside one line makes one request and a WRAP over
  // several lines that starts inside a line comes back to it with a second one. Every beat of
  // a FIXED burst makes its own request.
  function automatic void open_burst(logic [AddrWidth-1:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst, bit write, output txn_t txn);
    logic [AddrWidth-1:0] aligned;
    logic [AddrWidth-1:0] wrap_bytes;
    logic [AddrWidth-1:0] wrap_base;
    logic [AddrWidth-1:0] address;
    int request;
    txn.size = size;
    txn.beats_in = 0;
    txn.next_request = 0;
    aligned = (addr >> size) << size;
    wrap_bytes = (AddrWidth'(len) + 1) << size;
    wrap_base = addr & ~(wrap_bytes - 1);
    for (int beat = 0; beat <= int'(len); beat++) begin
      case (burst)
        BurstFixed: address = addr;
        BurstWrap:
        address = wrap_base + ((addr - wrap_base + (AddrWidth'(beat) << size)) & (wrap_bytes - 1));
        default: address = (beat == 0) ? addr : aligned + (AddrWidth'(beat) << size);
      endcase
      txn.beat_addr.push_back(address);

      // Start a request at a new line or at every FIXED beat
      request = txn.request_line.size() - 1;
      if (request < 0 || burst == BurstFixed ||
          txn.request_line[request] != address[AddrWidth-1:LineOffsetBits]) begin
        txn.request_line.push_back(address[AddrWidth-1:LineOffsetBits]);
        txn.request_halves.push_back('0);
        txn.request_last_beat.push_back(beat);
        request++;
      end
      txn.request_last_beat[request] = beat;
      txn.beat_request.push_back(request);

      // A read names every half its beats touch
      if (!write) txn.request_halves[request][address[LineOffsetBits-1]] = 1'b1;
    end
  endfunction

  // Whether a burst has nothing left to send: every request sent, or a write whose remaining
  // requests have all their beats and no strobe
  function automatic bit burst_done(bit write, txn_t txn);
    if (!write) return txn.next_request >= txn.request_line.size();
    if (txn.beats_in < txn.beat_addr.size()) return 1'b0;
    for (int request = txn.next_request; request < txn.request_line.size(); request++) begin
      if (txn.request_halves[request] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Close finished bursts at the head of a port's queue
  function automatic void close_done(int port, bit write);
    if (write) begin
      while (write_txns[port].size() > 0) begin
        if (!burst_done(1'b1, write_txns[port][0])) break;
        model.txn_end(write_txns[port][0].key);
        void'(write_txns[port].pop_front());
      end
    end else begin
      while (read_txns[port].size() > 0) begin
        if (!burst_done(1'b0, read_txns[port][0])) break;
        model.txn_end(read_txns[port][0].key);
        void'(read_txns[port].pop_front());
      end
    end
  endfunction

  // A W beat belongs to the oldest write burst still short of beats
  function automatic void take_w_beat(int port, logic [StrbWidth-1:0] strb);
    txn_t txn;
    int   beat;
    int   request;
    for (int index = 0; index < write_txns[port].size(); index++) begin
      txn = write_txns[port][index];
      if (txn.beats_in < txn.beat_addr.size()) begin
        beat = txn.beats_in;
        request = txn.beat_request[beat];
        if ((strb & beat_lanes(txn.beat_addr[beat], txn.size)) != '0) begin
          txn.request_halves[request][txn.beat_addr[beat][LineOffsetBits-1]] = 1'b1;
        end
        txn.beats_in++;
        write_txns[port][index] = txn;
        return;
      end
    end
    fail($sformatf("port %0d W beat without an open write burst", port));
  endfunction

  // A flit on the request link must be the next request of the oldest open burst of its
  // direction, with the line, halves, partition and mask of that burst
  function automatic void take_flit(int port, req_flit_t flit);
    txn_t txn;
    bit write;
    int request;
    int flits;
    int expected_beat;
    string where;
    write = flit.hdr.write;
    where = $sformatf("port %0d %s line %h", port, write ? "write" : "read", flit.hdr.line_addr);
    if (request_flits[port] > 0 && !write) begin
      fail($sformatf("%s between the flits of a write", where));
    end
    close_done(port, write);
    if ((write ? write_txns[port].size() : read_txns[port].size()) == 0) begin
      fail($sformatf("%s belongs to no open burst", where));
      return;
    end
    txn = write ? write_txns[port][0] : read_txns[port][0];

    // Skip the requests of a write that carry no strobe
    request = txn.next_request;
    if (write) begin
      while (request < txn.request_line.size() && txn.request_halves[request] == '0 &&
             txn.beats_in > txn.request_last_beat[request]) begin
        request++;
      end
    end
    if (request >= txn.request_line.size()) begin
      fail($sformatf("%s after the last request of its burst", where));
      return;
    end
    if (write && txn.beats_in <= txn.request_last_beat[request]) begin
      fail($sformatf("%s sent before the last W beat of its line", where));
    end

    // Line, halves, epoch and partition of the expected request
    if (flit.hdr.line_addr != txn.request_line[request]) begin
      fail($sformatf(
           "%s out of order, expected line %h (request %0d of its burst)",
           where,
           txn.request_line[request],
           request
           ));
    end
    if (flit.hdr.halves != txn.request_halves[request]) begin
      fail($sformatf(
           "%s carries halves %b, its beats give %b",
           where,
           flit.hdr.halves,
           txn.request_halves[request]
           ));
    end
    model.txn_mask(txn.key, flit.hdr.mask, where);
    if (flit.hdr.part != txn.part) begin
      fail($sformatf("%s carries partition %0d, its burst %0d", where, flit.hdr.part, txn.part));
    end

    // One flit per half carried, lowest half first, the last one marked
    flits = 0;
    expected_beat = -1;
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (txn.request_halves[request][half]) begin
        if (flits == request_flits[port]) expected_beat = half;
        flits++;
      end
    end
    if (int'(flit.beat) != expected_beat) begin
      fail($sformatf(
           "%s flit %0d carries beat %0d, expected %0d",
           where,
           request_flits[port],
           flit.beat,
           expected_beat
           ));
    end
    request_flits[port]++;
    if (flit.last != (!write || request_flits[port] == flits)) begin
      fail($sformatf("%s flit %0d has last %0b", where, request_flits[port] - 1, flit.last));
    end
    if (!flit.last) return;
    request_flits[port] = 0;
    line_requests++;
    txn.next_request = request + 1;
    if (write) write_txns[port][0] = txn;
    else read_txns[port][0] = txn;
    close_done(port, write);
  endfunction

  // Lines of a descriptor that must each be sent once, or never when sends is clear
  function automatic void pf_expect(line_addr_t base, int lines, part_id_t part, bit sends);
    for (int index = 0; index < lines; index++) begin
      line_addr_t line;
      line = base + line_addr_t'(index);
      if (!pf_expected.exists(line)) pf_expected[line] = 0;
      if (sends) pf_expected[line]++;
      else pf_expected[line] = -1;
      pf_expected_part[line] = part;
    end
  endfunction

  // A prefill line handshaken into slice s: its slice, its partition, and the active mask of
  // this cycle, which is also the mask of the model's epoch when the test keeps the model's
  // epochs
  function automatic void take_prefill(int slice, pf_req_t req);
    string where;
    where = $sformatf("prefill line %h into slice %0d", req.line_addr, slice);
    pf_sent++;
    pf_sent_slice[slice]++;
    if (pf_first_send < 0) pf_first_send = cycle;
    if (slice_of(req.line_addr) != slice_idx_t'(slice))
      fail($sformatf("%s of slice %0d", where, slice_of(req.line_addr)));
    if (req.mask != active_masks[req.part]) begin
      fail($sformatf(
           "%s carries mask %h, partition %0d has active mask %h",
           where,
           req.mask,
           req.part,
           active_masks[req.part]
           ));
    end
    if (pf_check_epochs && model != null && req.mask != model.mask_at(
            req.part, cycle_t'(cycle)
        )) begin
      fail($sformatf(
           "%s carries mask %h, the epoch of its send cycle gives %h",
           where,
           req.mask,
           model.mask_at(
               req.part, cycle_t'(cycle)
           )
           ));
    end
    if (req.mask == '0) fail($sformatf("%s sent with an empty mask", where));
    if (pf_expected.exists(req.line_addr)) begin
      if (pf_expected[req.line_addr] <= 0)
        fail($sformatf("%s sent more often than described", where));
      else pf_expected[req.line_addr]--;
      if (pf_expected_part[req.line_addr] != req.part) begin
        fail($sformatf(
             "%s carries partition %0d, its descriptor %0d",
             where,
             req.part,
             pf_expected_part[req.line_addr]
             ));
      end
    end
    pf_sent_masks[req.line_addr].push_back(req.mask);
  endfunction

  // A prefill allocation chooses a way inside a mask its line was sent with
  function automatic void take_prefill_allocation(int slice, line_addr_t line, way_idx_t way);
    bit found;
    int match;
    way_mask_t masks[$];
    pf_allocations++;
    match = -1;
    if (pf_sent_masks.exists(line)) masks = pf_sent_masks[line];
    foreach (masks[index]) if (match < 0 && masks[index][way]) match = index;
    found = match >= 0;
    if (found) begin
      masks.delete(match);
      pf_sent_masks[line] = masks;
    end
    if (!found) begin
      fail($sformatf(
           "prefill allocation of line %h in slice %0d way %0d, outside every mask the line was sent with",
           line,
           slice,
           way
           ));
    end
  endfunction

  // Descriptor lines still owed a send
  function automatic int pf_unsent();
    int count;
    count = 0;
    foreach (pf_expected[line]) if (pf_expected[line] > 0) count += pf_expected[line];
    return count;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        read_txns[p].delete();
        write_txns[p].delete();
        request_flits[p] = 0;
      end
      pf_sent_masks.delete();
      pf_expected.delete();
      pf_expected_part.delete();
      pf_first_send = -1;
    end else if (model != null) begin
      for (int p = 0; p < NumPorts; p++) begin

        // Address handshakes open bursts
        if (s_axi_arvalid[p] && s_axi_arready[p]) begin
          txn_t txn;
          open_burst(s_axi_araddr[p], s_axi_arlen[p], s_axi_arsize[p], s_axi_arburst[p], 1'b0, txn);
          txn.key  = next_key++;
          txn.part = part_id_t'(s_axi_aruser[p][PartIdxWidth-1:0]);
          model.txn_begin(txn.key, txn.part, cycle_t'(cycle));
          read_txns[p].push_back(txn);
          transactions++;
        end
        if (s_axi_awvalid[p] && s_axi_awready[p]) begin
          txn_t txn;
          open_burst(s_axi_awaddr[p], s_axi_awlen[p], s_axi_awsize[p], s_axi_awburst[p], 1'b1, txn);
          txn.key  = next_key++;
          txn.part = part_id_t'(s_axi_awuser[p][PartIdxWidth-1:0]);
          model.txn_begin(txn.key, txn.part, cycle_t'(cycle));
          write_txns[p].push_back(txn);
          transactions++;
        end

        // W beats fill in the halves of write requests
        if (s_axi_wvalid[p] && s_axi_wready[p]) begin
          take_w_beat(p, s_axi_wstrb[p]);
          close_done(p, 1'b1);
        end

        // Line requests on the request link
        if (req_valid[p] && req_ready[p][req_slice[p]]) take_flit(p, req_flit[p]);
      end

      // Prefill lines carry the active mask of their send cycle
      for (int s = 0; s < NumSlices; s++) begin
        if (pf_valid[s] && pf_ready[s]) take_prefill(s, pf_req[s]);
      end

      // Victims inside the mask of their request, and a prefill's inside the mask it was sent with
      for (int s = 0; s < NumSlices; s++) begin
        if (alloc_valid[s]) begin
          allocations++;
          model.check_alloc(alloc_mask[s], alloc_way[s], $sformatf("slice %0d", s));
          if (alloc_prefill[s]) take_prefill_allocation(s, alloc_line[s], alloc_way[s]);
        end
      end
    end
  end

  // End of test: a connected probe must have seen traffic
  function automatic void final_checks();
    if (!connected) begin
      $display("probe: not connected; the mask and epoch invariants were not checked");
      return;
    end
    $display("probe: %0d transactions, %0d line requests, %0d allocations checked", transactions,
             line_requests, allocations);
    $display("probe: %0d prefill lines sent, %0d prefill allocations checked", pf_sent,
             pf_allocations);
    if (pf_unsent() != 0) fail($sformatf("%0d described prefill lines never sent", pf_unsent()));
    if (pf_allocations > pf_sent) fail("more prefill allocations than prefill lines sent");
    if (transactions > 0 && line_requests == 0) fail("no line request seen on any request link");
    for (int p = 0; p < NumPorts; p++) begin
      close_done(p, 1'b0);
      close_done(p, 1'b1);
      if (read_txns[p].size() > 0 || write_txns[p].size() > 0) begin
        fail($sformatf(
             "port %0d ends with %0d read and %0d write bursts short of line requests",
             p,
             read_txns[p].size(),
             write_txns[p].size()
             ));
      end
    end
  endfunction

endmodule
