// AXI4 port monitor against the reference model

module lnd_dmc_axi_monitor
  import lnd_dmc_pkg::*;
  import lnd_dmc_ref_model_pkg::*;
#(
    parameter int Port = 0
) (
    input logic                 aclk,
    input logic                 aresetn,
    input logic                 awvalid,
    input logic                 awready,
    input logic [  IdWidth-1:0] awid,
    input logic [AddrWidth-1:0] awaddr,
    input logic [          7:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic                 wvalid,
    input logic                 wready,
    input logic [DataWidth-1:0] wdata,
    input logic [StrbWidth-1:0] wstrb,
    input logic                 wlast,
    input logic                 bvalid,
    input logic                 bready,
    input logic [  IdWidth-1:0] bid,
    input logic [          1:0] bresp,
    input logic                 arvalid,
    input logic                 arready,
    input logic [  IdWidth-1:0] arid,
    input logic [AddrWidth-1:0] araddr,
    input logic [          7:0] arlen,
    input logic [          2:0] arsize,
    input logic [          1:0] arburst,
    input logic                 rvalid,
    input logic                 rready,
    input logic [  IdWidth-1:0] rid,
    input logic [DataWidth-1:0] rdata,
    input logic [          1:0] rresp,
    input logic                 rlast
);

  // One burst as seen at the pins
  class burst_c;
    longint key;
    logic [IdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    int beats;
    logic [1:0] expect_resp;
    logic [AddrWidth-1:0] beat_addr[$];
    logic [StrbWidth-1:0] beat_lanes[$];
    longint ar_cycle;
    longint ar_time;
    longint first_cycle;
    int beats_seen;
    ref_data_t data;
    ref_strb_t strb;
    int w_beats;
    write_rec rec;
  endclass

  // Shared model and configuration, set by the testbench
  lnd_dmc_ref_model model;
  logic [8:0] window_base = 9'h001;
  bit row17 = 1'b0;
  bit slverr_ok = 1'b0;
  longint slverr_before = -1;
  bit check_data = 1'b1;

  // Counts and figures
  int errors = 0;
  longint cycle = 0;
  longint reads = 0;
  longint writes = 0;
  longint read_beats = 0;
  longint read_lines_okay = 0;
  longint error_reads = 0;
  longint error_writes = 0;
  longint slverr_reads = 0;
  longint slverr_writes = 0;
  longint read_wait_max = 0;
  longint write_wait_max = 0;
  longint read_wait_sum = 0;
  longint last_read_latency = 0;
  longint next_key = 0;

  burst_c rd_q[NumIds][$];
  burst_c aw_q[$];
  burst_c b_q[$];
  longint aw_cycle_q[$];

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("monitor %0d: %s (aclk cycle %0d)", Port, what, cycle);
  endfunction

  // Response the specification gives a burst, before any DRAM access
  function automatic logic [1:0] burst_resp(logic [AddrWidth-1:0] addr, int len, int size,
                                            logic [1:0] kind);
    logic [AddrWidth-1:0] first;
    logic [AddrWidth-1:0] last;
    int bytes;
    bit in_window;
    in_window = row17 ? addr[39:32] == window_base[8:1] : addr[39:31] == window_base;
    if (!in_window) return RespDecErr;
    case (kind)
      BurstFixed: if (len != 0) return RespSlvErr;
      BurstWrap: begin
        if (len != 1 && len != 3 && len != 7 && len != 15) return RespSlvErr;
        bytes = (len + 1) << size;
        if (bytes > LineBytes) return RespSlvErr;
        return RespOkay;
      end
      BurstIncr: ;
      default: return RespSlvErr;
    endcase
    first = addr;
    last  = ((addr >> size) << size) + ((AddrWidth'(len) + 1) << size) - 1;
    if (first[AddrWidth-1:6] != last[AddrWidth-1:6]) return RespSlvErr;
    return RespOkay;
  endfunction

  // Beat addresses and byte lanes as AXI4 defines them
  function automatic void plan(burst_c b, int size, logic [1:0] kind);
    logic [AddrWidth-1:0] aligned;
    logic [AddrWidth-1:0] wrap_bytes;
    logic [AddrWidth-1:0] wrap_base;
    logic [AddrWidth-1:0] address;
    int lower;
    int upper;
    logic [StrbWidth-1:0] lanes;
    aligned = (b.addr >> size) << size;
    wrap_bytes = AddrWidth'(b.beats) << size;
    wrap_base = b.addr & ~(wrap_bytes - 1);
    for (int beat = 0; beat < b.beats; beat++) begin
      case (kind)
        BurstFixed: address = b.addr;
        BurstWrap:
        address = wrap_base + ((b.addr - wrap_base + (AddrWidth'(beat) << size)) & (wrap_bytes - 1));
        default: address = (beat == 0) ? b.addr : aligned + (AddrWidth'(beat) << size);
      endcase
      lower = int'(address % StrbWidth);
      upper = int'(((address >> size) << size) % StrbWidth) + (1 << size) - 1;
      lanes = '0;
      for (int lane = lower; lane <= upper; lane++) lanes[lane] = 1'b1;
      b.beat_addr.push_back(address);
      b.beat_lanes.push_back(lanes);
    end
  endfunction

  function automatic burst_c new_burst(logic [IdWidth-1:0] id, logic [AddrWidth-1:0] addr, int len,
                                       int size, logic [1:0] kind);
    burst_c b;
    b = new();
    b.key = (longint'(Port) << 40) | next_key++;
    b.id = id;
    b.addr = addr;
    b.beats = len + 1;
    b.expect_resp = burst_resp(addr, len, size, kind);
    b.ar_cycle = cycle;
    b.ar_time = $time;
    b.beats_seen = 0;
    b.data = '0;
    b.strb = '0;
    b.w_beats = 0;
    plan(b, size, kind);
    return b;
  endfunction

  // SLVERR may stand for OKAY while slverr_ok is set, or for a burst whose address handshake came
  // before the time slverr_before
  function automatic bit resp_fits(burst_c b, logic [1:0] seen);
    if (seen == b.expect_resp) return 1;
    if (b.expect_resp != RespOkay || seen != RespSlvErr) return 0;
    return slverr_ok || b.ar_time < slverr_before;
  endfunction

  // Read address
  function automatic void step_ar();
    burst_c b;
    if (!(arvalid && arready)) return;
    b = new_burst(arid, araddr, int'(arlen), int'(arsize), arburst);
    rd_q[arid].push_back(b);
    reads++;
    if (model != null) model.read_open(b.key, $time);
  endfunction

  // Read data, in AR order per ID
  function automatic void step_r();
    burst_c b;
    int beat;
    ref_strb_t lanes;
    ref_data_t data;
    if (!(rvalid && rready)) return;
    read_beats++;
    if (rd_q[rid].size() == 0) begin
      fail($sformatf("R beat of ID %h with no read outstanding", rid));
      return;
    end
    b = rd_q[rid][0];
    beat = b.beats_seen++;
    if (beat == 0) b.first_cycle = cycle;
    if (rlast !== (b.beats_seen == b.beats)) begin
      fail($sformatf("RLAST %b on beat %0d of %0d, ID %h addr %h", rlast, beat, b.beats, rid, b.addr
           ));
    end
    if (!resp_fits(b, rresp)) begin
      fail($sformatf(
           "RRESP %0d where %0d is due, ID %h addr %h beat %0d",
           rresp,
           b.expect_resp,
           rid,
           b.addr,
           beat
           ));
    end
    if (rresp == RespOkay && b.expect_resp == RespOkay && model != null && check_data) begin
      lanes = ref_strb_t'(b.beat_lanes[beat]) << (b.beat_addr[beat][5] * StrbWidth);
      data  = ref_data_t'(rdata) << (b.beat_addr[beat][5] * DataWidth);
      if (!model.read_check(
              b.beat_addr[beat][AddrWidth-1:6],
              lanes,
              data,
              b.ar_time,
              $time,
              $sformatf(
                  "port %0d ID %h addr %h beat %0d", Port, rid, b.addr, beat)
          )) begin
        errors++;
      end
    end
    if (b.beats_seen == b.beats || rlast) begin
      void'(rd_q[rid].pop_front());
      if (model != null) model.read_close(b.key);
      if (b.expect_resp != RespOkay) error_reads++;
      else if (rresp == RespSlvErr) slverr_reads++;
      else read_lines_okay++;
      last_read_latency = b.first_cycle - b.ar_cycle;
      if (cycle - b.ar_cycle > read_wait_max) read_wait_max = cycle - b.ar_cycle;
      read_wait_sum += cycle - b.ar_cycle;
    end
  endfunction

  // Write address and data, in AW order
  function automatic void step_aw();
    burst_c b;
    if (!(awvalid && awready)) return;
    b = new_burst(awid, awaddr, int'(awlen), int'(awsize), awburst);
    aw_q.push_back(b);
    writes++;
  endfunction

  function automatic void step_w();
    burst_c b;
    int beat;
    if (!(wvalid && wready)) return;
    if (aw_q.size() == 0) begin
      fail("W beat before its AW");
      return;
    end
    b = aw_q[0];
    beat = b.w_beats++;
    if (beat < b.beats && b.beat_addr[beat][AddrWidth-1:6] == b.addr[AddrWidth-1:6]) begin
      for (int lane = 0; lane < StrbWidth; lane++) begin
        int index;
        index = lane + b.beat_addr[beat][5] * StrbWidth;
        if (wstrb[lane] && b.beat_lanes[beat][lane]) begin
          b.strb[index] = 1'b1;
          b.data[index*8+:8] = wdata[lane*8+:8];
        end
      end
    end
    if (wlast !== (b.w_beats == b.beats)) begin
      fail($sformatf("WLAST %b on beat %0d of %0d", wlast, beat, b.beats));
    end
    if (b.w_beats == b.beats) begin
      void'(aw_q.pop_front());
      if (b.expect_resp == RespOkay && model != null) begin
        b.rec = model.write_data(Port, b.addr[AddrWidth-1:6], b.data, b.strb, $time);
      end
      b.first_cycle = cycle;
      b_q.push_back(b);
    end
  endfunction

  // Write response, in W order for the whole port
  function automatic void step_b();
    burst_c b;
    if (!(bvalid && bready)) return;
    if (b_q.size() == 0) begin
      fail($sformatf("B of ID %h with no write complete", bid));
      return;
    end
    b = b_q.pop_front();
    if (bid !== b.id) fail($sformatf("B of ID %h where ID %h is next in write order", bid, b.id));
    if (!resp_fits(b, bresp)) begin
      fail($sformatf("BRESP %0d where %0d is due, ID %h addr %h", bresp, b.expect_resp, bid, b.addr
           ));
    end
    if (b.rec != null) model.write_done(b.addr[AddrWidth-1:6], b.rec, bresp, $time);
    if (b.expect_resp != RespOkay) error_writes++;
    else if (bresp == RespSlvErr) slverr_writes++;
    if (cycle - b.ar_cycle > write_wait_max) write_wait_max = cycle - b.ar_cycle;
  endfunction

  // Forget everything in flight at a port reset; accepted writes stay possible in the model
  function automatic void reset_state();
    for (int id = 0; id < NumIds; id++) begin
      while (rd_q[id].size() != 0) begin
        burst_c b;
        b = rd_q[id].pop_front();
        if (model != null) model.read_close(b.key);
      end
    end
    aw_q.delete();
    b_q.delete();
  endfunction

  function automatic int outstanding();
    int count;
    count = aw_q.size() + b_q.size();
    for (int id = 0; id < NumIds; id++) count += rd_q[id].size();
    return count;
  endfunction

  always @(posedge aclk or negedge aresetn) begin
    if (!aresetn) begin
      reset_state();
    end else begin
      step_ar();
      step_r();
      step_aw();
      step_w();
      step_b();
      cycle <= cycle + 1;
    end
  end

  function automatic void report();
    $display(
        "monitor %0d: %0d reads (%0d lines returned, %0d refused, %0d SLVERR), %0d writes (%0d refused, %0d SLVERR), longest read %0d and write %0d aclk cycles, %0d open, %0d errors",
        Port, reads, read_lines_okay, error_reads, slverr_reads, writes, error_writes,
        slverr_writes, read_wait_max, write_wait_max, outstanding(), errors);
  endfunction

endmodule
