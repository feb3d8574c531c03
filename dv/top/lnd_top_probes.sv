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
    input logic   [NumPorts-1:0]                s_axi_arvalid,
    input logic   [NumPorts-1:0]                s_axi_arready,
    input logic   [NumPorts-1:0][AddrWidth-1:0] s_axi_araddr,
    input logic   [NumPorts-1:0][          7:0] s_axi_arlen,
    input logic   [NumPorts-1:0][          2:0] s_axi_arsize,
    input logic   [NumPorts-1:0][          1:0] s_axi_arburst,
    input logic   [NumPorts-1:0][UserWidth-1:0] s_axi_aruser
);

  // One transaction between its address handshake and its last line request
  typedef struct {
    longint     key;
    part_id_t   part;
    line_addr_t lines[$];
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

  logic [NumPorts-1:0] req_valid;
  slice_idx_t req_slice[NumPorts];
  logic [NumSlices-1:0] req_ready[NumPorts];
  req_flit_t req_flit[NumPorts];
  logic [NumSlices-1:0] alloc_valid;
  way_idx_t alloc_way[NumSlices];
  way_mask_t alloc_mask[NumSlices];

`ifdef LND_TOP_PROBES
  assign connected = 1'b1;
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_probe
    assign req_valid[p] = `LND_PROBE_REQ_VALID(p);
    assign req_slice[p] = `LND_PROBE_REQ_SLICE(p);
    assign req_ready[p] = `LND_PROBE_REQ_READY(p);
    assign req_flit[p]  = `LND_PROBE_REQ_FLIT(p);
  end
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_probe
    assign alloc_valid[s] = `LND_PROBE_ALLOC_VALID(s);
    assign alloc_way[s]   = `LND_PROBE_ALLOC_WAY(s);
    assign alloc_mask[s]  = `LND_PROBE_ALLOC_MASK(s);
  end
`else
  assign connected   = 1'b0;
  assign req_valid   = '0;
  assign alloc_valid = '0;
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_idle
    assign req_slice[p] = '0;
    assign req_ready[p] = '0;
    assign req_flit[p]  = '0;
  end
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_idle
    assign alloc_way[s]  = '0;
    assign alloc_mask[s] = '0;
  end
`endif

  function automatic void fail(string what);
    errors++;
    $display("ERROR: probe: %s (cycle %0d)", what, cycle);
  endfunction

  // Lines a burst makes line requests for: each line once, or each beat of a FIXED burst
  function automatic void burst_lines(logic [AddrWidth-1:0] addr, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst, output line_addr_t lines[$]);
    logic [AddrWidth-1:0] aligned;
    logic [AddrWidth-1:0] bytes;
    logic [AddrWidth-1:0] first;
    lines.delete();
    aligned = (addr >> size) << size;
    bytes   = (AddrWidth'(len) + 1) << size;
    if (burst == BurstFixed) begin
      for (int beat = 0; beat <= int'(len); beat++)
      lines.push_back(addr[AddrWidth-1:LineOffsetBits]);
      return;
    end
    first = (burst == BurstWrap) ? (addr & ~(bytes - 1)) : aligned;
    for (
        logic [AddrWidth-1:0] line = first >> LineOffsetBits;
        line <= (first + bytes - 1) >> LineOffsetBits;
        line++
    ) begin
      lines.push_back(line_addr_t'(line));
    end

    // A WRAP burst that wraps back into its first line makes a second request there
    if (burst == BurstWrap && addr != first && addr[LineOffsetBits-1:0] != '0) begin
      lines.push_back(addr[AddrWidth-1:LineOffsetBits]);
    end
  endfunction

  // Whether a line is in a list
  function automatic int find_line(line_addr_t lines[$], line_addr_t line);
    foreach (lines[index]) if (lines[index] == line) return index;
    return -1;
  endfunction

  // A line request on the link of a port: match it to the oldest transaction holding its line
  function automatic void take_request(int port, bit write, req_flit_t flit, bit ends_request);
    txn_t txns[$];
    int found;
    string where;
    txns  = write ? write_txns[port] : read_txns[port];
    where = $sformatf("port %0d %s line %h", port, write ? "write" : "read", flit.hdr.line_addr);

    // An older transaction whose remaining lines do not hold this one made no request for them
    found = -1;
    while (txns.size() > 0 && found < 0) begin
      found = find_line(txns[0].lines, flit.hdr.line_addr);
      if (found < 0) begin
        model.txn_end(txns[0].key);
        void'(txns.pop_front());
      end
    end
    if (found < 0) begin
      fail($sformatf("%s belongs to no open transaction", where));
      store(port, write, txns);
      return;
    end

    // Same epoch on every line request
    model.txn_mask(txns[0].key, flit.hdr.mask, where);
    if (flit.hdr.part != txns[0].part) begin
      fail($sformatf(
           "%s carries partition %0d, its transaction %0d", where, flit.hdr.part, txns[0].part));
    end
    if (ends_request) begin
      line_requests++;
      txns[0].lines.delete(found);
      if (txns[0].lines.size() == 0) begin
        model.txn_end(txns[0].key);
        void'(txns.pop_front());
      end
    end
    store(port, write, txns);
  endfunction

  function automatic void store(int port, bit write, txn_t txns[$]);
    if (write) write_txns[port] = txns;
    else read_txns[port] = txns;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        read_txns[p].delete();
        write_txns[p].delete();
      end
    end else if (model != null) begin
      for (int p = 0; p < NumPorts; p++) begin

        // Address handshakes open transactions
        if (s_axi_arvalid[p] && s_axi_arready[p]) begin
          txn_t txn;
          txn.key  = next_key++;
          txn.part = part_id_t'(s_axi_aruser[p][PartIdxWidth-1:0]);
          burst_lines(s_axi_araddr[p], s_axi_arlen[p], s_axi_arsize[p], s_axi_arburst[p],
                      txn.lines);
          model.txn_begin(txn.key, txn.part, cycle_t'(cycle));
          read_txns[p].push_back(txn);
          transactions++;
        end
        if (s_axi_awvalid[p] && s_axi_awready[p]) begin
          txn_t txn;
          txn.key  = next_key++;
          txn.part = part_id_t'(s_axi_awuser[p][PartIdxWidth-1:0]);
          burst_lines(s_axi_awaddr[p], s_axi_awlen[p], s_axi_awsize[p], s_axi_awburst[p],
                      txn.lines);
          model.txn_begin(txn.key, txn.part, cycle_t'(cycle));
          write_txns[p].push_back(txn);
          transactions++;
        end

        // Line requests on the request link
        if (req_valid[p] && req_ready[p][req_slice[p]]) begin
          if (req_flit[p].hdr.write) begin
            take_request(p, 1'b1, req_flit[p], req_flit[p].last);
          end else begin
            take_request(p, 1'b0, req_flit[p], 1'b1);
          end
        end
      end

      // Victims inside the mask of their request
      for (int s = 0; s < NumSlices; s++) begin
        if (alloc_valid[s]) begin
          allocations++;
          model.check_alloc(alloc_mask[s], alloc_way[s], $sformatf("slice %0d", s));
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
    if (transactions > 0 && line_requests == 0) fail("no line request seen on any request link");
  endfunction

endmodule
