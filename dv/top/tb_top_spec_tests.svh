// Directed tests of the port and register specification

// Masks of these tests: a one-way partition, so that a second line of a set evicts the first,
// and a partition that never allocates
function automatic part_masks_t spec_masks();
  part_masks_t masks;
  masks = '1;
  masks[PartOne] = 16'h0001;
  masks[PartEmpty] = 16'h0000;
  return masks;
endfunction

// Response code of the errors that the memory models inject
function automatic void spec_error_resp(logic [1:0] read_resp, logic [1:0] write_resp);
  g_slice[0].u_memory.cfg_read_error_resp  = read_resp;
  g_slice[1].u_memory.cfg_read_error_resp  = read_resp;
  g_slice[2].u_memory.cfg_read_error_resp  = read_resp;
  g_slice[3].u_memory.cfg_read_error_resp  = read_resp;
  g_slice[0].u_memory.cfg_write_error_resp = write_resp;
  g_slice[1].u_memory.cfg_write_error_resp = write_resp;
  g_slice[2].u_memory.cfg_write_error_resp = write_resp;
  g_slice[3].u_memory.cfg_write_error_resp = write_resp;
endfunction

// DECERR responses seen on the memory side, to show that the injection took effect
int spec_mem_decerr_reads = 0;
int spec_mem_decerr_writes = 0;
always @(posedge clk) begin
  for (int s = 0; s < NumSlices; s++) begin
    if (m_axi_rvalid[s] && m_axi_rready[s] && m_axi_rresp[s] == RespDecErr) spec_mem_decerr_reads++;
    if (m_axi_bvalid[s] && m_axi_bready[s] && m_axi_bresp[s] == RespDecErr)
      spec_mem_decerr_writes++;
  end
end

function automatic string spec_resp_name(logic [1:0] resp);
  case (resp)
    RespOkay: return "OKAY";
    RespExOkay: return "EXOKAY";
    RespSlvErr: return "SLVERR";
    default: return "DECERR";
  endcase
endfunction

// Blocking two-beat read of 32-byte beats, all results kept
task automatic spec_read(int port, logic [AddrWidth-1:0] address, int part,
                         output port_result_t result);
  int handle;
  handle = port_request(port, 1'b0, port, address, 1, 5, BurstIncr, part);
  port_wait(port, handle);
  result = port_results[port][handle];
  port_release(port, handle);
endtask

// Blocking two-beat write of 32-byte beats with given data and strobes
task automatic spec_write(int port, logic [AddrWidth-1:0] address, int part,
                          logic [2*DataWidth-1:0] data, logic [2*StrbWidth-1:0] strb,
                          output logic [1:0] resp);
  int handle;
  handle = port_request(port, 1'b1, port, address, 1, 5, BurstIncr, part, 1'b1, data, strb);
  port_wait(port, handle);
  resp = port_results[port][handle].resp;
  port_release(port, handle);
endtask

// Line data with some bytes replaced
function automatic line_data_t spec_merge_bytes(line_data_t base, logic [2*DataWidth-1:0] data,
                                                line_strb_t strb);
  line_data_t merged;
  merged = base;
  for (int index = 0; index < LineBytes; index++) begin
    if (strb[index]) merged[index*8+:8] = data[index*8+:8];
  end
  return merged;
endfunction

// Bytes of a returned line that differ from the reference model where it allows one value
function automatic int spec_model_mismatch(logic [AddrWidth-1:0] address,
                                           logic [2*DataWidth-1:0] data);
  line_data_t expected;
  line_strb_t known;
  int count;
  model.settled_line(line_of(address), expected, known);
  count = 0;
  for (int index = 0; index < LineBytes; index++) begin
    if (known[index] && data[index*8+:8] !== expected[index*8+:8]) count++;
  end
  return count;
endfunction

// Wait for irq with a limit; returns whether it rose
task automatic spec_wait_irq(int limit, output bit seen);
  longint start;
  start = cycle;
  while (irq !== 1'b1 && cycle - start < limit) @(posedge clk);
  seen = irq === 1'b1;
endtask

// Error responses

// Every error response that the specification lists, each source on its own line and port.
// Read data is checked on every beat answered OKAY, and the state after each error is read back.
task automatic test_spec_errors();
  require_probes();
  check(u_cache_probe.connected, "cache state probe connected to the design");
  commit_masks(spec_masks(), 1'b0);
  apb_put(RegIrqStatus, '1);
  spec_fill_error_split();
  spec_fill_decerr();
  spec_fill_two_readers();
  spec_fill_merged_write();
  spec_fill_write_split();
  spec_fill_no_alloc();
  spec_wb_error(RespDecErr);
  spec_wb_error(RespSlvErr);
  spec_wb_error_no_alloc();
  spec_exclusive();
  spec_apb_errors();
  progress("spec_errors: done");
endtask

// A read over two lines whose fills are answered SLVERR one at a time: SLVERR on the beat of
// the failed line only, DRAM data on the other, and the failed line not installed
task automatic spec_fill_error_split();
  for (int failing = 0; failing < 2; failing++) begin
    logic [AddrWidth-1:0] first;
    logic [AddrWidth-1:0] bad;
    logic [AddrWidth-1:0] good;
    line_data_t good_line;
    port_result_t result;
    int unsigned reads_before;
    first = line_address(failing, 3, 40000 + failing);
    bad = failing == 0 ? first : first + LineBytes;
    good = failing == 0 ? first + LineBytes : first;
    good_line = dram.read_line(line_of(good));
    dram.read_error_lines[line_of(bad)] = 1;
    spec_read(failing, first + 32, PartAll, result);
    check(result.beat_resp[failing] == RespSlvErr, $sformatf(
          "fill error on line %0d of a two-line read: its beat answers SLVERR, got %s",
          failing,
          spec_resp_name(
              result.beat_resp[failing]
          )
          ));
    if (failing == 0) begin
      check(
          result.beat_resp[1] == RespOkay && result.data[2*DataWidth-1:DataWidth] ==
              good_line[DataWidth-1:0],
          $sformatf(
          "fill error on the first line: the second line's beat OKAY with DRAM data, got %s",
          spec_resp_name(
              result.beat_resp[1]
          )
          ));
    end else begin
      check(
          result.beat_resp[0] == RespOkay && result.data[DataWidth-1:0] ==
              good_line[2*DataWidth-1:DataWidth],
          $sformatf(
          "fill error on the second line: the first line's beat OKAY with DRAM data, got %s",
          spec_resp_name(
              result.beat_resp[0]
          )
          ));
    end
    wait_quiet();
    check(!u_cache_probe.line_cached(line_of(bad)), "the failed fill installed nothing");
    reads_before = dram.reads_of(line_of(bad));
    spec_read(2, bad, PartAll, result);
    check(result.resp == RespOkay && result.data == dram.read_line(line_of(bad)) && dram.reads_of(
          line_of(bad)) == reads_before + 1,
          "a later read of the failed line fetches it again and returns DRAM");
  end
  progress("spec_errors: fill SLVERR on one line of a two-line read");
endtask

// A fill answered DECERR gives the read SLVERR on both beats, never DECERR
task automatic spec_fill_decerr();
  logic [AddrWidth-1:0] address;
  port_result_t result;
  address = line_address(2, 4, 40010);
  spec_error_resp(RespDecErr, RespSlvErr);
  dram.read_error_lines[line_of(address)] = 1;
  spec_mem_decerr_reads = 0;
  spec_read(1, address, PartAll, result);
  check(spec_mem_decerr_reads == 2, $sformatf(
        "the memory answered the fill with two DECERR beats, saw %0d", spec_mem_decerr_reads));
  check(result.beat_resp[0] == RespSlvErr && result.beat_resp[1] == RespSlvErr, $sformatf(
        "fill answered DECERR: the read gets SLVERR on both beats, got %s and %s",
        spec_resp_name(
            result.beat_resp[0]
        ),
        spec_resp_name(
            result.beat_resp[1]
        )
        ));
  spec_error_resp(RespSlvErr, RespSlvErr);
  wait_quiet();
  check(!u_cache_probe.line_cached(line_of(address)), "the fill answered DECERR installed nothing");
  spec_read(3, address, PartAll, result);
  check(result.resp == RespOkay && result.data == dram.read_line(line_of(address)),
        "the line answered DECERR reads DRAM afterwards");
  progress("spec_errors: fill DECERR");
endtask

// Two ports read one line while its fill is out; the fill fails and both reads are its targets
task automatic spec_fill_two_readers();
  logic [AddrWidth-1:0] address;
  int handles[2];
  int unsigned reads_before;
  longint start;
  address = line_address(3, 5, 40020);
  memory_latency(300, 300);
  reads_before = dram.reads_of(line_of(address));
  dram.read_error_lines[line_of(address)] = 1;
  handles[0] = port_request(0, 1'b0, 4, address, 1, 5, BurstIncr, PartAll);
  start = cycle;
  while (dram.reads_of(line_of(address)) == reads_before && cycle - start < 1000) @(posedge clk);
  repeat (40) @(posedge clk);
  handles[1] = port_request(1, 1'b0, 5, address, 1, 5, BurstIncr, PartAll);
  port_wait(0, handles[0]);
  port_wait(1, handles[1]);
  $display("spec_errors: two readers of a failed fill: %0d DRAM reads, RRESP %s/%s and %s/%s",
           dram.reads_of(line_of(address)) - reads_before, spec_resp_name(
           port_results[0][handles[0]].beat_resp[0]), spec_resp_name(
           port_results[0][handles[0]].beat_resp[1]), spec_resp_name(
           port_results[1][handles[1]].beat_resp[0]), spec_resp_name(
           port_results[1][handles[1]].beat_resp[1]));
  check(
      port_results[0][handles[0]].beat_resp[0] == RespSlvErr &&
          port_results[0][handles[0]].beat_resp[1] == RespSlvErr,
      "the read that started the failed fill gets SLVERR on both beats");
  check(
      port_results[1][handles[1]].beat_resp[0] == RespSlvErr &&
        port_results[1][handles[1]].beat_resp[1] == RespSlvErr,
      "a read of another port that waited on the failed fill gets SLVERR on both beats");
  port_release(0, handles[0]);
  port_release(1, handles[1]);
  memory_latency(60, 200);
  wait_quiet();
  progress("spec_errors: two reads of one failed fill");
endtask

// A partial write of another port merged into a failed fill: SLVERR in its B, not applied
task automatic spec_fill_merged_write();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] patch;
  line_data_t old_line;
  port_result_t result;
  int handles[2];
  int unsigned reads_before;
  longint start;
  address = line_address(0, 6, 40030);
  old_line = dram.read_line(line_of(address));
  patch = ~old_line;
  memory_latency(300, 300);
  reads_before = dram.reads_of(line_of(address));
  dram.read_error_lines[line_of(address)] = 1;
  handles[0] = port_request(2, 1'b0, 6, address, 1, 5, BurstIncr, PartAll);
  start = cycle;
  while (dram.reads_of(line_of(address)) == reads_before && cycle - start < 1000) @(posedge clk);
  repeat (30) @(posedge clk);
  handles[1] = port_request(3, 1'b1, 7, address, 1, 5, BurstIncr, PartAll, 1'b1, patch,
                            {32'h0, 32'h00FF_FF00});
  port_wait(2, handles[0]);
  port_wait(3, handles[1]);
  check(
      port_results[2][handles[0]].beat_resp[0] == RespSlvErr &&
          port_results[2][handles[0]].beat_resp[1] == RespSlvErr,
      "the read whose fill failed gets SLVERR on both beats");
  check(port_results[3][handles[1]].resp == RespSlvErr, $sformatf(
        "a partial write merged into the failed fill gets SLVERR in its B, got %s",
        spec_resp_name(
            port_results[3][handles[1]].resp
        )
        ));
  port_release(2, handles[0]);
  port_release(3, handles[1]);
  memory_latency(60, 200);
  wait_quiet();
  spec_read(0, address, PartAll, result);
  check(result.resp == RespOkay && result.data == old_line,
        "the write merged into the failed fill was not applied, the line reads DRAM");
  check(dram.read_line(line_of(address)) == old_line, "DRAM never received the failed write");
  progress("spec_errors: write merged into a failed fill");
endtask

// A write burst over two lines whose second fill fails: B SLVERR, the first line written
task automatic spec_fill_write_split();
  logic [AddrWidth-1:0] first;
  logic [2*DataWidth-1:0] data;
  line_data_t first_old;
  line_data_t second_old;
  port_result_t result;
  logic [1:0] resp;
  first = line_address(1, 7, 40040);
  first_old = dram.read_line(line_of(first));
  second_old = dram.read_line(line_of(first + LineBytes));
  data = random_line();
  dram.read_error_lines[line_of(first+LineBytes)] = 1;

  // The B is SLVERR for the whole burst, so the model may see the first line's write
  model.error_writes_may_land = 1'b1;
  spec_write(1, first + 32, PartAll, data, {32'h0000_FFFF, 32'hFFFF_0000}, resp);
  check(resp == RespSlvErr, $sformatf(
        "write burst over two lines whose second fill fails answers SLVERR, got %s",
        spec_resp_name(
            resp
        )
        ));
  wait_quiet();
  spec_read(2, first, PartAll, result);
  check(result.resp == RespOkay && result.data == spec_merge_bytes(
        first_old, data << (32 * 8), 64'hFFFF_0000_0000_0000),
        "the first line of the burst holds its bytes of the write");
  spec_read(3, first + LineBytes, PartAll, result);
  check(result.resp == RespOkay && result.data == second_old,
        "the second line, whose fill failed, reads DRAM without the write");
  model.error_writes_may_land = 1'b0;
  progress("spec_errors: write burst over a failed fill");
endtask

// A read miss of a partition that never allocates, whose fill fails
task automatic spec_fill_no_alloc();
  logic [AddrWidth-1:0] address;
  port_result_t result;
  address = line_address(2, 8, 40050);
  dram.read_error_lines[line_of(address)] = 1;
  spec_read(0, address, PartEmpty, result);
  check(result.beat_resp[0] == RespSlvErr && result.beat_resp[1] == RespSlvErr, $sformatf(
        "non-allocating read whose fill fails gets SLVERR on both beats, got %s and %s",
        spec_resp_name(
            result.beat_resp[0]
        ),
        spec_resp_name(
            result.beat_resp[1]
        )
        ));
  spec_read(1, address, PartEmpty, result);
  check(result.resp == RespOkay && result.data == dram.read_line(line_of(address)),
        "the next non-allocating read returns DRAM with OKAY");
  check(!u_cache_probe.line_cached(line_of(address)), "the non-allocating reads installed nothing");
  progress("spec_errors: non-allocating fill SLVERR");
endtask

// A dirty victim whose write-back is answered with an error: the write that made it dirty was
// answered OKAY, and the error is logged with the line address and raises irq
task automatic spec_wb_error(logic [1:0] code);
  logic [AddrWidth-1:0] victim;
  logic [ApbDataWidth-1:0] value;
  line_data_t old_line;
  port_result_t result;
  logic [1:0] resp;
  bit seen;
  victim   = line_address(code == RespDecErr ? 1 : 2, 9, code == RespDecErr ? 40060 : 40070);
  old_line = dram.read_line(line_of(victim));
  spec_error_resp(RespSlvErr, code);
  apb_put(RegIrqStatus, '1);
  apb_put(RegIrqEnable, 32'(1) << IrqWbErrBit);
  dram.write_error_lines[line_of(victim)] = 1;
  spec_mem_decerr_writes = 0;
  spec_write(0, victim, PartOne, random_line(), '1, resp);
  check(resp == RespOkay, "the write that makes the victim dirty answers OKAY");
  spec_read(1, victim + 40'h0100_0000, PartOne, result);
  check(result.resp == RespOkay && result.data == dram.read_line(line_of(victim + 40'h0100_0000)),
        "the miss that evicts the victim answers OKAY with DRAM data");
  spec_wait_irq(3000, seen);
  check(seen, $sformatf("irq rises after a write-back answered %s", spec_resp_name(code)));
  check(spec_mem_decerr_writes == (code == RespDecErr ? 1 : 0), $sformatf(
        "the memory answered %0d write-backs DECERR", spec_mem_decerr_writes));
  apb_get(RegIrqStatus, value);
  check(value[IrqWbErrBit], $sformatf("IRQ_STATUS.WB_ERR set, IRQ_STATUS %h", value));
  expect_reg(RegWbErrAddrLo, {victim[31:6], 6'd0}, "WB_ERR_ADDR_LO of the failed write-back");
  expect_reg(RegWbErrAddrHi, 32'(victim[39:32]), "WB_ERR_ADDR_HI of the failed write-back");
  expect_reg(RegWbErrCount, 32'd1, "WB_ERR_COUNT after one failed write-back");
  check(dram.read_line(line_of(victim)) == old_line, "the failed write-back left DRAM as it was");
  apb_put(RegIrqStatus, 32'(1) << IrqWbErrBit);
  repeat (2) @(posedge clk);
  expect_reg(RegWbErrCount, 32'd0, "WB_ERR_COUNT cleared with IRQ_STATUS.WB_ERR");
  check(irq === 1'b0, "irq falls when WB_ERR is cleared");
  apb_put(RegIrqEnable, 0);
  spec_error_resp(RespSlvErr, RespSlvErr);
  wait_quiet();
  progress($sformatf("spec_errors: write-back answered %s", spec_resp_name(code)));
endtask

// A write miss of a partition that never allocates goes to DRAM through the eviction buffer;
// its B is OKAY before the write-back, whose error is only logged
task automatic spec_wb_error_no_alloc();
  logic [AddrWidth-1:0] address;
  logic [ApbDataWidth-1:0] value;
  line_data_t old_line;
  port_result_t result;
  logic [1:0] resp;
  bit seen;
  address  = line_address(3, 10, 40080);
  old_line = dram.read_line(line_of(address));
  apb_put(RegIrqStatus, '1);
  apb_put(RegIrqEnable, 32'(1) << IrqWbErrBit);
  dram.write_error_lines[line_of(address)] = 1;
  spec_write(2, address, PartEmpty, random_line(), {32'h0, 32'hFFFF_FFFF}, resp);
  check(resp == RespOkay, $sformatf(
        "non-allocating write answers OKAY before its write-back, got %s", spec_resp_name(resp)));
  spec_wait_irq(3000, seen);
  check(seen, "irq rises after the non-allocating write-back fails");
  apb_get(RegIrqStatus, value);
  check(value[IrqWbErrBit], $sformatf("IRQ_STATUS.WB_ERR set, IRQ_STATUS %h", value));
  expect_reg(RegWbErrAddrLo, {address[31:6], 6'd0}, "WB_ERR_ADDR_LO of the non-allocating write");
  expect_reg(RegWbErrCount, 32'd1, "WB_ERR_COUNT after the non-allocating write-back");
  wait_quiet();
  spec_read(3, address, PartEmpty, result);
  check(result.resp == RespOkay && result.data == old_line,
        "the lost non-allocating write leaves the line as DRAM held it");
  apb_put(RegIrqStatus, 32'(1) << IrqWbErrBit);
  apb_put(RegIrqEnable, 0);
  progress("spec_errors: non-allocating write-back SLVERR");
endtask

// Exclusive accesses are normal accesses answered OKAY, never EXOKAY
task automatic spec_exclusive();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  int handle;
  longint start;
  address = line_address(0, 11, 40090);
  data = random_line();
  handle = g_port[2].u_master.new_burst(1'b1, 8'h33, address, 1, 5, BurstIncr, UserWidth'(PartAll));
  g_port[2].u_master.set_beat(handle, 0, data[DataWidth-1:0], '1);
  g_port[2].u_master.set_beat(handle, 1, data[2*DataWidth-1:DataWidth], '1);
  g_port[2].u_master.set_lock(handle, 1'b1);
  g_port[2].u_master.submit(handle);
  start = cycle;
  while (!g_port[2].u_master.is_done(handle) && cycle - start < 5000) @(posedge clk);
  check(
      g_port[2].u_master.is_done(handle) && g_port[2].u_master.get_bresp(handle) == RespOkay,
      $sformatf(
      "exclusive write answered OKAY, got %s", spec_resp_name(g_port[2].u_master.get_bresp(handle))
      ));
  g_port[2].u_master.release_burst(handle);
  handle = g_port[2].u_master.new_burst(1'b0, 8'h34, address, 1, 5, BurstIncr, UserWidth'(PartAll));
  g_port[2].u_master.set_lock(handle, 1'b1);
  g_port[2].u_master.submit(handle);
  start = cycle;
  while (!g_port[2].u_master.is_done(handle) && cycle - start < 5000) @(posedge clk);
  check(g_port[2].u_master.is_done(handle) && g_port[2].u_master.get_resp(handle, 0
        ) == RespOkay && g_port[2].u_master.get_resp(handle, 1) == RespOkay,
        "exclusive read answered OKAY on both beats");
  check({g_port[2].u_master.get_data(handle, 1), g_port[2].u_master.get_data(handle, 0)} == data,
        "exclusive read returns the exclusive write's data");
  g_port[2].u_master.release_burst(handle);
  progress("spec_errors: exclusive accesses");
endtask

// PSLVERR: reserved and misaligned addresses read zero and change nothing, read-only registers
// keep their value, and a command written while one runs is refused
task automatic spec_apb_errors();
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] status;
  logic slverr;
  bit seen;

  // Reserved and misaligned reads answer PSLVERR with zero data
  u_apb.read(12'h0A4, value, slverr);
  check(slverr && value == 0, $sformatf("reserved read: PSLVERR %0d, data %h", slverr, value));
  u_apb.read(RegId + 12'h1, value, slverr);
  check(slverr && value == 0, $sformatf("misaligned read of ID: PSLVERR %0d, data %h", slverr, value
        ));

  // Writes to reserved, misaligned and read-only addresses answer PSLVERR and change nothing
  u_apb.write(RegShadowMask0 + 12'h1, 32'h0, slverr);
  check(slverr, "misaligned write answers PSLVERR");
  expect_reg(RegShadowMask0, 32'h0000_FFFF, "SHADOW_MASK0 after a misaligned write");
  u_apb.write(RegActiveMask0, 32'h0, slverr);
  check(slverr, "write to ACTIVE_MASK0, read-only, answers PSLVERR");
  expect_reg(RegActiveMask0, 32'h0000_FFFF, "ACTIVE_MASK0 after the refused write");
  u_apb.write(RegVersion, 32'h0, slverr);
  check(slverr, "write to VERSION, read-only, answers PSLVERR");
  expect_reg(RegVersion, VersionValue, "VERSION after the refused write");

  // PF_CTRL with LINES zero
  u_apb.write(RegPfCtrl, 32'h0001_0000, slverr);
  check(slverr, "PF_CTRL with LINES zero answers PSLVERR");
  apb_get(RegStatus, status);
  check(status[StatusPrefillBusyBit] == 1'b0, "the refused PF_CTRL queued nothing");

  // A command while the memory side is slow and dirty lines wait to be written back
  memory_latency(400, 400);
  for (int index = 0; index < 32; index++) begin
    void'(port_request(
        index % NumPorts,
        1'b1,
        9,
        line_address(
            index % NumSlices, index % 16, 40200 + index
        ),
        1,
        5,
        BurstIncr,
        PartAll,
        1'b0,
        '0,
        '0,
        1'b0
    ));
  end
  for (int p = 0; p < NumPorts; p++) port_wait_idle(p);
  apb_put(RegIrqStatus, '1);
  apb_put(RegIrqEnable, 32'(1) << IrqMaintDoneBit);
  u_apb.write(RegMaintCmd, 32'h0000_0001, slverr);
  check(!slverr, "clean of partition 0 accepted");
  apb_get(RegStatus, status);
  check(status[StatusMaintBusyBit], "STATUS.MAINT_BUSY while the clean waits for write-backs");
  u_apb.write(RegMaintCmd, 32'h0000_0012, slverr);
  check(slverr, "MAINT_CMD written while STATUS.MAINT_BUSY is set answers PSLVERR");
  spec_wait_irq(20000, seen);
  check(seen, "MAINT_DONE of the accepted clean");
  apb_get(RegIrqStatus, value);
  check(value[IrqMaintDoneBit], $sformatf("IRQ_STATUS.MAINT_DONE set, IRQ_STATUS %h", value));
  apb_put(RegIrqStatus, 32'(1) << IrqMaintDoneBit);
  repeat (3000) @(posedge clk);
  apb_get(RegIrqStatus, value);
  apb_get(RegStatus, status);
  check(!value[IrqMaintDoneBit] && !status[StatusMaintBusyBit],
        "the refused command never ran: no second MAINT_DONE and not busy");
  apb_put(RegIrqEnable, 0);
  memory_latency(60, 200);
  progress("spec_errors: PSLVERR sources");
endtask

// Response queues full

// Each port in turn holds RREADY and BREADY low with reads and writes outstanding, until its
// queues in the slices are full; the other ports' traffic must finish meanwhile, and the held
// port's reads and writes must be right once it takes them
task automatic test_spec_rsp_full();
  int count;
  if (!$value$plusargs("txns=%d", count)) count = 150;
  masters_timing(0, 100, 0);
  for (int held = 0; held < NumPorts; held++) spec_hold_round(held, count);
  progress("spec_rsp_full: done");
endtask

task automatic spec_hold_round(int held, int count);
  logic [AddrWidth-1:0] base;
  logic [AddrWidth-1:0] known[$];
  logic [2*DataWidth-1:0] known_data[$];
  logic [AddrWidth-1:0] written[$];
  logic [2*DataWidth-1:0] written_data[$];
  int read_handles[$];
  logic [AddrWidth-1:0] read_address[$];
  int write_handles[$];
  int prep[$];
  longint start;
  longint held_lines;
  longint held_taken;
  longint others_before;
  longint others_done;
  int addr_waits;
  bit finished;
  base = 40'h0800_0000 + AddrWidth'(held) * 40'h0040_0000;

  // Lines the held port writes first and reads back during the hold
  for (int index = 0; index < 16; index++) begin
    known.push_back(base + AddrWidth'(index * LineBytes));
    known_data.push_back(random_line());
    prep.push_back(
        port_request(
        held, 1'b1, index, known[index], 1, 5, BurstIncr, PartAll, 1'b1, known_data[index], '1));
  end
  foreach (prep[index]) begin
    port_wait(held, prep[index]);
    port_release(held, prep[index]);
  end
  wait_quiet();

  // Hold both response channels, then ask for hits, four-line misses and writes
  `LND_PORT(held, cfg_rready_pct = 0)
  `LND_PORT(held, cfg_bready_pct = 0)
  `LND_PORT(held, cfg_stall_limit = 200000)
  addr_wait_channel_max[held] = 0;
  case (held)
    0: held_lines = g_port[0].u_master.lines_done;
    1: held_lines = g_port[1].u_master.lines_done;
    2: held_lines = g_port[2].u_master.lines_done;
    default: held_lines = g_port[3].u_master.lines_done;
  endcase
  foreach (known[index]) begin
    read_address.push_back(known[index]);
    read_handles.push_back(port_request(
                           held, 1'b0, 16 + index, known[index], 1, 5, BurstIncr, PartAll));
  end
  for (int index = 0; index < 24; index++) begin
    logic [AddrWidth-1:0] address;
    address = base + 40'h0001_0000 + AddrWidth'(index * 4 * LineBytes);
    read_address.push_back(address);
    read_handles.push_back(port_request(
                           held, 1'b0, 32 + index % 8, address, 7, 5, BurstIncr, PartAll));
  end
  for (int index = 0; index < 24; index++) begin
    written.push_back(base + 40'h0002_0000 + AddrWidth'(index * LineBytes));
    written_data.push_back(random_line());
    write_handles.push_back(port_request(
                            held,
                            1'b1,
                            48 + index % 4,
                            written[index],
                            1,
                            5,
                            BurstIncr,
                            PartAll,
                            1'b1,
                            written_data[index],
                            '1
                            ));
  end
  repeat (1500) @(posedge clk);
  addr_waits = addr_wait_channel_max[held];
  $display("spec_rsp_full: port %0d holds RREADY and BREADY, longest AR wait %0d cycles", held,
           addr_waits);
  check(addr_waits >= 500, $sformatf(
        "port %0d: its queues filled, so that its AR waited at least 500 cycles, waited %0d",
        held,
        addr_waits
        ));

  // The other ports run random traffic in their own windows while the port holds
  others_before = lines_done();
  start = cycle;
  finished = 1'b0;
  fork
    begin
      fork
        if (held != 0) port_traffic(0, count, base + 40'h0010_0000, 40'h0002_0000);
        if (held != 1) port_traffic(1, count, base + 40'h0014_0000, 40'h0002_0000);
        if (held != 2) port_traffic(2, count, base + 40'h0018_0000, 40'h0002_0000);
        if (held != 3) port_traffic(3, count, base + 40'h001C_0000, 40'h0002_0000);
      join
      finished = 1'b1;
    end
    begin
      while (!finished && cycle - start < 60000) @(posedge clk);
    end
  join_any
  others_done = lines_done() - others_before;
  case (held)
    0: held_taken = g_port[0].u_master.lines_done - held_lines;
    1: held_taken = g_port[1].u_master.lines_done - held_lines;
    2: held_taken = g_port[2].u_master.lines_done - held_lines;
    default: held_taken = g_port[3].u_master.lines_done - held_lines;
  endcase
  $display("spec_rsp_full: port %0d held, the other ports did %0d lines in %0d cycles", held,
           others_done - held_taken, cycle - start);
  check(finished, $sformatf(
        "port %0d held: the other ports finished %0d bursts each within 60000 cycles", held, count
        ));
  check(held_taken == 0, $sformatf(
        "port %0d took no R beat or B while holding, took %0d lines", held, held_taken));

  // Release and check what the held port receives
  `LND_PORT(held, cfg_rready_pct = 100)
  `LND_PORT(held, cfg_bready_pct = 100)
  foreach (read_handles[index]) begin
    logic [2*DataWidth-1:0] expected;
    port_wait(held, read_handles[index]);
    expected = index < 16 ? known_data[index] : dram.read_line(line_of(read_address[index]));
    check(
        port_results[held][read_handles[index]].resp == RespOkay &&
            port_results[held][read_handles[index]].data == expected,
        $sformatf(
        "port %0d read %0d after the hold: OKAY with %s",
        held,
        index,
        index < 16 ? "the data it wrote" : "DRAM data"
        ));
    port_release(held, read_handles[index]);
  end
  foreach (write_handles[index]) begin
    port_wait(held, write_handles[index]);
    check(port_results[held][write_handles[index]].resp == RespOkay, $sformatf(
          "port %0d write %0d answered OKAY after the hold", held, index));
    port_release(held, write_handles[index]);
  end
  foreach (written[index]) begin
    port_result_t result;
    spec_read((held + 1) % NumPorts, written[index], PartAll, result);
    check(result.resp == RespOkay && result.data == written_data[index], $sformatf(
          "line written by port %0d during its hold reads back from another port", held));
  end
  `LND_PORT(held, cfg_stall_limit = 20000)
  wait_quiet();
  progress($sformatf("spec_rsp_full: port %0d", held));
endtask

// Consume-once reads

// A consume-once read returns the line as it is, then drops it without write-back, and the
// address reads what DRAM held: on a clean line, a dirty line, a line with a partial write from
// another port that was never written back, a miss, and a burst over two lines
task automatic test_spec_consume();
  require_probes();
  check(u_cache_probe.connected, "cache state probe connected to the design");
  commit_masks(spec_masks(), 1'b0);
  spec_consume_case(0, "clean line");
  spec_consume_case(1, "dirty line");
  spec_consume_case(2, "clean line with another port's partial write");
  spec_consume_case(3, "miss with another port's partial write");
  spec_consume_case(4, "miss");
  spec_consume_burst();
  spec_consume_evicted();
  progress("spec_consume: done");
endtask

task automatic spec_consume_case(int kind, string name);
  for (int trial = 0; trial < 4; trial++) begin
    logic [AddrWidth-1:0] address;
    logic [2*DataWidth-1:0] data;
    logic [2*DataWidth-1:0] patch;
    line_strb_t patch_strb;
    line_data_t dram_before;
    line_data_t expected;
    port_result_t result;
    logic [1:0] resp;
    int unsigned writes_before;
    int unsigned reads_before;
    int handle;
    address = line_address(trial, 2 + kind, 41000 + 10 * kind + trial);
    dram_before = dram.read_line(line_of(address));
    expected = dram_before;
    patch = random_line();
    patch_strb = 64'h0000_00FF_FF00_0000 << (8 * trial);

    // Bring the line to its state
    case (kind)
      0: spec_read(0, address, PartAll, result);
      1: begin
        data = random_line();
        spec_write(0, address, PartAll, data, '1, resp);
        expected = data;
      end
      2: begin
        spec_read(0, address, PartAll, result);
        spec_write(1, address, PartAll, patch, patch_strb, resp);
        expected = spec_merge_bytes(dram_before, patch, patch_strb);
      end
      3: begin
        spec_write(1, address, PartAll, patch, patch_strb, resp);
        expected = spec_merge_bytes(dram_before, patch, patch_strb);
      end
      default: ;
    endcase
    wait_quiet();
    if (kind != 4) begin
      check(
          u_cache_probe.line_cached(line_of(address)) && u_cache_probe.line_dirty(line_of(address)
          ) == (kind != 0), $sformatf(
          "%s: line cached and %s before the consume-once read", name, kind == 0 ? "clean" : "dirty"
          ));
    end
    check(dram.read_line(line_of(address)) == dram_before, $sformatf(
          "%s: nothing written back before the consume-once read", name));

    // Consume-once read from another port
    writes_before = dram.writes_of(line_of(address));
    handle = port_request(2, 1'b0, 12, address, 1, 5, BurstIncr, PartAll | UserConsume);
    port_wait(2, handle);
    check(port_results[2][handle].resp == RespOkay && port_results[2][handle].data == expected,
          $sformatf("%s: the consume-once read returns the line as it was", name));
    port_release(2, handle);
    wait_quiet();
    check(!u_cache_probe.line_cached(line_of(address)), $sformatf(
          "%s: the line is dropped after the consume-once read", name));
    check(dram.writes_of(line_of(address)) == writes_before && dram.read_line(line_of(address)
          ) == dram_before, $sformatf("%s: the drop wrote nothing back", name));

    // The address reads what DRAM held, fetched again
    reads_before = dram.reads_of(line_of(address));
    spec_read(3, address, PartAll, result);
    check(result.resp == RespOkay && result.data == dram_before && dram.reads_of(line_of(address)
          ) == reads_before + 1, $sformatf(
          "%s: the address then reads what DRAM held, fetched again", name));
    check(spec_model_mismatch(address, result.data) == 0, $sformatf(
          "%s: the reference model agrees on the line after the drop", name));
  end
  progress($sformatf("spec_consume: %s", name));
endtask

// A consume-once burst over two dirty lines drops both
task automatic spec_consume_burst();
  logic [AddrWidth-1:0] first;
  logic [2*DataWidth-1:0] data[2];
  line_data_t dram_before[2];
  port_result_t result;
  logic [1:0] resp;
  int handle;
  first = line_address(1, 9, 41100);
  for (int line = 0; line < 2; line++) begin
    logic [AddrWidth-1:0] address;
    address = first + AddrWidth'(line * LineBytes);
    dram_before[line] = dram.read_line(line_of(address));
    data[line] = random_line();
    spec_write(line, address, PartAll, data[line], '1, resp);
  end
  wait_quiet();
  handle = port_request(2, 1'b0, 13, first + 32, 1, 5, BurstIncr, PartAll | UserConsume);
  port_wait(2, handle);
  check(
      port_results[2][handle].resp == RespOkay && port_results[2][handle].data ==
          {data[1][DataWidth-1:0], data[0][2*DataWidth-1:DataWidth]},
      "consume-once burst over two lines returns the upper half of one and the lower of the next");
  port_release(2, handle);
  wait_quiet();
  for (int line = 0; line < 2; line++) begin
    logic [AddrWidth-1:0] address;
    address = first + AddrWidth'(line * LineBytes);
    check(!u_cache_probe.line_cached(line_of(address)), $sformatf(
          "consume-once burst: line %0d it touched is dropped", line));
    spec_read(3, address, PartAll, result);
    check(result.resp == RespOkay && result.data == dram_before[line], $sformatf(
          "consume-once burst: line %0d then reads what DRAM held", line));
  end
  progress("spec_consume: burst over two lines");
endtask

// Wait until a line has left the cache; returns whether it did within the limit
task automatic spec_wait_gone(logic [AddrWidth-1:0] address, int limit, output bit gone);
  longint start;
  start = cycle;
  while (u_cache_probe.line_cached(line_of(address)) && cycle - start < limit) @(posedge clk);
  gone = !u_cache_probe.line_cached(line_of(address));
endtask

// A consume-once read that misses on a dirty line whose write-back is still in flight returns
// the dirty data, and the address keeps it, because DRAM holds every write-back started before
task automatic spec_consume_evicted();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  port_result_t result;
  logic [1:0] resp;
  int unsigned writes_before;
  int handles[2];
  bit gone;
  address = line_address(2, 11, 41200);
  data = random_line();
  spec_write(0, address, PartOne, data, '1, resp);
  wait_quiet();
  memory_latency(400, 400);
  writes_before = dram.writes_of(line_of(address));

  // Evict it by a miss of the one-way partition in its set
  handles[0] = port_request(1, 1'b0, 14, address + 40'h0100_0000, 1, 5, BurstIncr, PartOne);
  spec_wait_gone(address, 3000, gone);
  check(gone, "the dirty line of the one-way partition was evicted");
  check(dram.writes_of(line_of(address)) == writes_before,
        "the consume-once read starts before the write-back of the victim has landed");
  handles[1] = port_request(2, 1'b0, 15, address, 1, 5, BurstIncr, PartAll | UserConsume);
  port_wait(2, handles[1]);
  check(port_results[2][handles[1]].resp == RespOkay && port_results[2][handles[1]].data == data,
        "consume-once read of a line being written back returns its dirty data");
  port_wait(1, handles[0]);
  port_release(1, handles[0]);
  port_release(2, handles[1]);
  memory_latency(60, 200);
  wait_quiet();
  check(!u_cache_probe.line_cached(line_of(address)), "the consume-once miss allocated nothing");
  check(dram.writes_of(line_of(address)) == writes_before + 1 && dram.read_line(line_of(address)
        ) == data, "the write-back started before the consume-once read reached DRAM");
  spec_read(3, address, PartAll, result);
  check(result.resp == RespOkay && result.data == data,
        "the address then reads DRAM, which holds the written-back data");
  progress("spec_consume: line in the eviction buffer");
endtask

// Stash writes

// A write with the stash bit that covers a whole line allocates it without a DRAM read, on a
// miss and on a hit; narrow beats that cover the line count as a whole line; a partial stash
// write is an ordinary write; a partition that never allocates still does not
task automatic test_spec_stash();
  require_probes();
  check(u_cache_probe.connected, "cache state probe connected to the design");
  commit_masks(spec_masks(), 1'b0);
  for (int trial = 0; trial < 4; trial++) begin
    spec_stash_miss(trial);
    spec_stash_hit(trial, trial % 2 == 1);
  end
  progress("spec_stash: whole-line stash writes on misses and hits");
  spec_stash_narrow();
  spec_stash_partial();
  spec_stash_no_alloc();
  spec_stash_one_way();
  spec_stash_during_fill();
  spec_stash_during_writeback();
  progress("spec_stash: done");
endtask

task automatic spec_stash_miss(int trial);
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  port_result_t result;
  logic [1:0] resp;
  int unsigned reads_before;
  int unsigned writes_before;
  address = line_address(trial, 4 + trial, 42000 + trial);
  data = random_line();
  reads_before = dram.reads_of(line_of(address));
  writes_before = dram.writes_of(line_of(address));
  spec_write(trial, address, PartAll | UserStash, data, '1, resp);
  check(resp == RespOkay, "stash write on a miss answers OKAY");
  wait_quiet();
  check(dram.reads_of(line_of(address)) == reads_before, $sformatf(
        "stash write on a miss of %h read nothing from DRAM", address));
  check(u_cache_probe.line_cached(line_of(address)) && u_cache_probe.line_dirty(line_of(address)
        ) && u_cache_probe.line_owner(line_of(address)) == PartAll,
        "stash write on a miss allocated the line, dirty, owned by the writer's partition");
  check(dram.writes_of(line_of(address)) == writes_before,
        "the stash write was not written through");
  spec_read((trial + 1) % NumPorts, address, PartAll, result);
  check(result.resp == RespOkay && result.data == data && dram.reads_of(line_of(address)
        ) == reads_before, "stash-written line reads back from the cache");
endtask

task automatic spec_stash_hit(int trial, bit dirty_first);
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  port_result_t result;
  logic [1:0] resp;
  int unsigned reads_before;
  int way;
  address = line_address(trial, 9 + trial, 42100 + trial);
  if (dirty_first) spec_write(0, address, PartAll, random_line(), 64'hFFFF_0000_0000_FFFF, resp);
  else spec_read(0, address, PartAll, result);
  wait_quiet();
  way = u_cache_probe.line_way(line_of(address));
  check(way >= 0, "line cached before the stash write hits it");
  reads_before = dram.reads_of(line_of(address));
  data = random_line();
  spec_write(1, address, PartAll | UserStash, data, '1, resp);
  check(resp == RespOkay, "stash write on a hit answers OKAY");
  wait_quiet();
  check(dram.reads_of(line_of(address)) == reads_before, "stash write on a hit read no DRAM");
  check(
      u_cache_probe.line_way(line_of(address)) == way && u_cache_probe.line_dirty(line_of(address)),
      $sformatf(
      "stash write on a %s hit updates the line in its way, dirty", dirty_first ? "dirty" : "clean"
      ));
  spec_read(2, address, PartAll, result);
  check(result.resp == RespOkay && result.data == data, "stash-written hit reads back");
endtask

// Four 16-byte beats over one line with the stash bit: a whole line without a DRAM read
task automatic spec_stash_narrow();
  logic [AddrWidth-1:0] address;
  port_result_t result;
  int unsigned reads_before;
  int handle;
  address = line_address(2, 13, 42200);
  reads_before = dram.reads_of(line_of(address));
  handle = port_request(3, 1'b1, 21, address, 3, 4, BurstIncr, PartAll | UserStash);
  port_wait(3, handle);
  check(port_results[3][handle].resp == RespOkay, "narrow stash burst over a whole line OKAY");
  port_release(3, handle);
  wait_quiet();
  check(dram.reads_of(line_of(address)) == reads_before && u_cache_probe.line_cached(
        line_of(address)), "narrow beats that cover the line allocate it without a DRAM read");
  spec_read(0, address, PartAll, result);
  check(result.resp == RespOkay && spec_model_mismatch(address, result.data) == 0,
        "narrow stash line reads back as the reference model holds it");
  progress("spec_stash: whole line in narrow beats");
endtask

// A stash write that leaves bytes out is merged with the line from DRAM
task automatic spec_stash_partial();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  line_data_t dram_before;
  port_result_t result;
  logic [1:0] resp;
  int unsigned reads_before;
  address = line_address(3, 14, 42300);
  dram_before = dram.read_line(line_of(address));
  data = random_line();
  reads_before = dram.reads_of(line_of(address));
  spec_write(1, address, PartAll | UserStash, data, 64'hFFFF_FFFF_FFFF_FFFE, resp);
  check(resp == RespOkay, "partial stash write answers OKAY");
  spec_read(2, address, PartAll, result);
  check(result.resp == RespOkay && result.data == spec_merge_bytes(
        dram_before, data, 64'hFFFF_FFFF_FFFF_FFFE),
        "partial stash write keeps the DRAM byte it left out");
  $display("spec_stash: partial stash write made %0d DRAM reads", dram.reads_of(line_of(address)
           ) - reads_before);
  progress("spec_stash: partial stash write");
endtask

// A whole-line stash write of a partition with an empty mask allocates nothing and reaches DRAM
task automatic spec_stash_no_alloc();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  port_result_t result;
  logic [1:0] resp;
  address = line_address(0, 15, 42400);
  data = random_line();
  spec_write(0, address, PartEmpty | UserStash, data, '1, resp);
  check(resp == RespOkay, "stash write of the empty partition answers OKAY");
  wait_quiet();
  check(!u_cache_probe.line_cached(line_of(address)),
        "stash write of a partition with an empty mask allocates nothing");
  check(dram.read_line(line_of(address)) == data,
        "stash write of a partition with an empty mask reaches DRAM");
  spec_read(1, address, PartAll, result);
  check(result.resp == RespOkay && result.data == data, "that line reads the stash write");
  progress("spec_stash: empty mask");
endtask

// In a one-way partition the stash line takes way 0 and evicts the line there
task automatic spec_stash_one_way();
  logic [AddrWidth-1:0] first;
  logic [AddrWidth-1:0] second;
  logic [2*DataWidth-1:0] data[2];
  port_result_t result;
  logic [1:0] resp;
  int unsigned reads_before;
  first  = line_address(1, 12, 42500);
  second = line_address(1, 12, 42501);
  for (int line = 0; line < 2; line++) begin
    data[line]   = random_line();
    reads_before = dram.reads_of(line_of(line == 0 ? first : second));
    spec_write(2, line == 0 ? first : second, PartOne | UserStash, data[line], '1, resp);
    check(resp == RespOkay, "stash write of the one-way partition answers OKAY");
    wait_quiet();
    check(u_cache_probe.line_way(line_of(line == 0 ? first : second)) == 0 && dram.reads_of(
          line_of(line == 0 ? first : second)) == reads_before,
          "one-way stash write allocates way 0 without a DRAM read");
  end
  check(!u_cache_probe.line_cached(line_of(first)) && dram.read_line(line_of(first)) == data[0],
        "the second stash line evicted the first, which reached DRAM");
  spec_read(3, first, PartAll, result);
  check(result.resp == RespOkay && result.data == data[0], "the evicted stash line reads back");
  progress("spec_stash: one-way partition");
endtask

// A whole-line stash write that meets a fill of its line started by another port's read: a read
// after its B returns the stash data, never the fill's
task automatic spec_stash_during_fill();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  line_data_t dram_before;
  port_result_t result;
  logic [1:0] resp;
  int unsigned reads_before;
  int handle;
  longint start;
  address = line_address(3, 10, 42600);
  dram_before = dram.read_line(line_of(address));
  memory_latency(300, 300);
  reads_before = dram.reads_of(line_of(address));
  handle = port_request(0, 1'b0, 15, address, 1, 5, BurstIncr, PartAll);
  start = cycle;
  while (dram.reads_of(line_of(address)) == reads_before && cycle - start < 1000) @(posedge clk);
  repeat (30) @(posedge clk);
  data = random_line();
  spec_write(1, address, PartAll | UserStash, data, '1, resp);
  check(resp == RespOkay, "stash write during the fill of its line answers OKAY");
  spec_read(2, address, PartAll, result);
  check(result.resp == RespOkay && result.data == data,
        "a read after the stash write's B returns the stash data, not the fill's");
  port_wait(0, handle);
  check(
      port_results[0][handle].resp == RespOkay && (port_results[0][handle].data == dram_before ||
        port_results[0][handle].data == data),
      "the read that started the fill returns DRAM or the whole stash line");
  port_release(0, handle);
  memory_latency(60, 200);
  wait_quiet();
  check(u_cache_probe.line_dirty(line_of(address)), "the line is dirty after the stash write");
  spec_read(3, address, PartAll, result);
  check(result.resp == RespOkay && result.data == data, "the stash data stays in the line");
  progress("spec_stash: during a fill of the line");
endtask

// A whole-line stash write to a line whose dirty data is still being written back: the line
// reads the stash data, and DRAM ends with it after a clean, so the write-backs land in order
task automatic spec_stash_during_writeback();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] old_data;
  logic [2*DataWidth-1:0] data;
  port_result_t result;
  logic [1:0] resp;
  int handle;
  longint accept;
  bit gone;
  bit seen;
  address  = line_address(0, 11, 42700);
  old_data = random_line();
  spec_write(0, address, PartOne, old_data, '1, resp);
  wait_quiet();
  memory_latency(400, 400);
  handle = port_request(1, 1'b0, 16, address + 40'h0100_0000, 1, 5, BurstIncr, PartOne);
  spec_wait_gone(address, 3000, gone);
  check(gone, "the dirty line of the one-way partition was evicted");
  data = random_line();
  spec_write(2, address, PartAll | UserStash, data, '1, resp);
  check(resp == RespOkay, "stash write to a line being written back answers OKAY");
  spec_read(3, address, PartAll, result);
  check(result.resp == RespOkay && result.data == data,
        "the line reads the stash data while its old data is written back");
  port_wait(1, handle);
  port_release(1, handle);
  memory_latency(60, 200);
  wait_quiet();
  check(dram.read_line(line_of(address)) == old_data,
        "the old dirty data reached DRAM by its write-back");

  // Clean the one line by range and expect the stash data in DRAM
  apb_put(RegIrqStatus, '1);
  apb_put(RegIrqEnable, 32'(1) << IrqMaintDoneBit);
  maint_set_range(line_of(address), line_of(address));
  maint_start(32'h0000_0005, accept);
  spec_wait_irq(20000, seen);
  check(seen, "the clean by range of the stash line is done");
  wait_quiet();
  check(dram.read_line(line_of(address)) == data,
        "after the clean DRAM holds the stash data, written back after the old data");
  apb_put(RegIrqStatus, '1);
  apb_put(RegIrqEnable, 0);
  progress("spec_stash: during a write-back of the line");
endtask

// Reset alone

// Checks at the pins while the reset test runs. Before the clear, no READY or VALID may be high,
// pready follows the bus timing, and pslverr stays low outside an access phase.
bit spec_reset_watch = 1'b0;
int spec_reset_faults = 0;
int spec_reset_prints = 0;
longint spec_open_edge = -1;
longint spec_apb_edge = -1;
int spec_apb_waits = 0;

function automatic void spec_reset_fault(string what);
  spec_reset_faults++;
  if (spec_reset_prints < 20) $display("ERROR: [cycle %0d] reset: %s", cycle, what);
  spec_reset_prints++;
endfunction

// Values in the cycle after an edge: edge is the count of rising edges since the release, from
// 0, or -1 while rst_n is low
function automatic void spec_reset_sample(longint edge_index);
  bit in_reset;
  in_reset = edge_index < 1;
  if (in_reset && (s_axi_awready != '0 || s_axi_wready != '0 || s_axi_arready != '0 ||
                   s_axi_bvalid != '0 || s_axi_rvalid != '0)) begin
    spec_reset_fault($sformatf("slave READY or VALID high %0d edges after the release", edge_index
                     ));
  end
  if (in_reset && (m_axi_awvalid != '0 || m_axi_wvalid != '0 || m_axi_arvalid != '0 ||
                   m_axi_bready != '0 || m_axi_rready != '0)) begin
    spec_reset_fault($sformatf("master VALID or READY high %0d edges after the release", edge_index
                     ));
  end
  if (edge_index < 2 && pready !== 1'b0) begin
    spec_reset_fault($sformatf("pready high %0d edges after the release", edge_index));
  end
  if (edge_index >= 2 && pready !== 1'b1) begin
    spec_reset_fault($sformatf("pready low %0d edges after the release", edge_index));
  end
  if (edge_index >= 0 && psel && penable) begin
    if (pready !== 1'b1) spec_apb_waits++;
    else if (spec_apb_edge < 0) spec_apb_edge = edge_index + 1;
  end
  if (pslverr !== 1'b0 && !(psel && penable && edge_index >= 2)) begin
    spec_reset_fault($sformatf("pslverr high outside an access phase, %0d edges", edge_index));
  end

  // The slave ports stay closed while each slice clears its sets after the release
  if (edge_index >= 0 && edge_index <= longint'(SetsPerSlice) &&
      (s_axi_awready != '0 || s_axi_wready != '0 || s_axi_arready != '0)) begin
    spec_reset_fault($sformatf(
                     "slave READY %0d edges after the release, before the clear", edge_index));
  end
  if (spec_open_edge < 0 && edge_index >= 0 && (s_axi_awready != '0 || s_axi_wready != '0 ||
                                                s_axi_arready != '0)) begin
    spec_open_edge = edge_index;
  end
  if (spec_open_edge < 0 && (m_axi_awvalid != '0 || m_axi_wvalid != '0 || m_axi_arvalid != '0))
    spec_reset_fault(
        $sformatf("memory request %0d edges after the release, before any port opened", edge_index
        ));
endfunction

always @(negedge rst_n) begin
  if (spec_reset_watch) begin
    #1;
    if (s_axi_awready != '0 || s_axi_wready != '0 || s_axi_arready != '0 || s_axi_bvalid != '0 ||
        s_axi_rvalid != '0 || m_axi_awvalid != '0 || m_axi_wvalid != '0 || m_axi_arvalid != '0 ||
        m_axi_bready != '0 || m_axi_rready != '0 || pready !== 1'b0) begin
      spec_reset_fault("READY, VALID or pready still high 1 ns after rst_n fell");
    end
  end
end

always @(posedge clk) begin
  if (spec_reset_watch) begin
    #1;
    spec_reset_sample(rst_n ? cycle - reset_release_cycle - 1 : -1);
  end
end

// With no traffic, rst_n is held low for several lengths. Each port offers a read and a write
// from the release, and APB transfers start in the first cycles the bus timing allows.
task automatic test_spec_reset();
  int lengths[4];
  int offsets[4];
  lengths = '{1, 2, 9, 40};
  offsets = '{0, 3, 0, 7};
  masters_timing(0, 100, 0);
  for (int round = 0; round < 4; round++) spec_reset_round(round, lengths[round], offsets[round]);
  check(
      spec_reset_faults == 0, $sformatf(
      "no READY, VALID, pready or pslverr out of turn around any reset, %0d seen", spec_reset_faults
      ));
  progress("spec_reset: done");
endtask

task automatic spec_reset_round(int round, int low_cycles, int offset);
  logic [AddrWidth-1:0] reads[NumPorts];
  logic [AddrWidth-1:0] writes[NumPorts];
  logic [2*DataWidth-1:0] data[NumPorts];
  int handles[NumPorts][2];
  logic [ApbDataWidth-1:0] value;
  logic slverr;
  int faults_before;
  wait_quiet();
  repeat (20) @(posedge clk);
  faults_before = spec_reset_faults;
  spec_reset_watch = 1'b1;
  apply_reset(low_cycles, offset, 1'b0);
  spec_open_edge = -1;

  // Requests offered on every port from the release
  for (int p = 0; p < NumPorts; p++) begin
    reads[p] = line_address(p, round, 43000 + 10 * round + p);
    writes[p] = line_address((p + 1) % NumSlices, round + 4, 43100 + 10 * round + p);
    data[p] = random_line();
    handles[p][0] = port_request(p, 1'b0, p, reads[p], 1, 5, BurstIncr, PartAll);
    handles[p][1] =
        port_request(p, 1'b1, p, writes[p], 1, 5, BurstIncr, PartAll, 1'b1, data[p], '1);
  end

  // APB setup phase in the cycle after the first edge of the release, while the block is still
  // in reset, or in the first cycle after the synchronized release. Counting the first edge
  // after the release as edge 0, both complete at edge 3, the first after one wait state.
  rst_n = 1'b1;
  reset_release_cycle = cycle;
  spec_apb_edge = -1;
  spec_apb_waits = 0;
  if (round % 2 == 0) begin
    u_apb.read(RegActiveMask0, value, slverr);
  end else begin
    @(posedge clk);
    #1;
    u_apb.read(RegActiveMask0, value, slverr);
  end
  check(!slverr && value == 32'h0000_FFFF, $sformatf(
        "reset %0d: APB read right after the release returns ACTIVE_MASK0, got %h%s",
        round,
        value,
        slverr ? " with PSLVERR" : ""
        ));
  check(spec_apb_edge == 3 && spec_apb_waits == (round % 2 == 0 ? 1 : 0), $sformatf(
        "reset %0d: APB read with its setup %s completes at edge 3 after %0d wait states, completed at edge %0d after %0d",
        round,
        round % 2 == 0 ? "in reset" : "in the first cycle after the synchronized release",
        round % 2 == 0 ? 1 : 0,
        spec_apb_edge,
        spec_apb_waits
        ));

  // Write then read back a register with no wait state
  spec_apb_waits = 0;
  u_apb.write(RegShadowMask0 + 12'h8, 32'h0000_0F0F, slverr);
  check(!slverr && spec_apb_waits == 0, $sformatf(
        "reset %0d: APB write after the release has no wait state, had %0d", round, spec_apb_waits
        ));
  expect_reg(RegShadowMask0 + 12'h8, 32'h0000_0F0F, "SHADOW_MASK2 written after the release");
  reg_write(RegShadowMask0 + 12'h8, 32'h0000_FFFF);

  // Each port's first read and write are taken in the first READY cycle, after the clear
  for (int p = 0; p < NumPorts; p++) begin
    port_wait(p, handles[p][0]);
    port_wait(p, handles[p][1]);
    check(port_addr_cycle(p, handles[p][0]) == ar_ready_rise[p] && port_addr_cycle(p, handles[p][1]
          ) == aw_ready_rise[p], $sformatf(
          "reset %0d: port %0d read and write offered since the release are taken in the first READY cycle",
          round,
          p
          ));
    check(
        port_results[p][handles[p][0]].resp == RespOkay &&
            port_results[p][handles[p][0]].data == dram.read_line(
        line_of(reads[p])), $sformatf("reset %0d: port %0d first read returns DRAM", round, p));
    check(port_results[p][handles[p][1]].resp == RespOkay, $sformatf(
          "reset %0d: port %0d first write answered OKAY", round, p));
    port_release(p, handles[p][0]);
    port_release(p, handles[p][1]);
  end
  $display("spec_reset: reset %0d of %0d cycles, slave ports opened %0d edges after the release",
           round, low_cycles, spec_open_edge);
  check(spec_open_edge > longint'(SetsPerSlice) && spec_open_edge <= longint'(SetsPerSlice) + 64,
        $sformatf(
        "reset %0d: slave ports open after the clear and within 64 more cycles, at edge %0d",
        round,
        spec_open_edge
        ));
  for (int p = 0; p < NumPorts; p++) begin
    port_result_t result;
    spec_read((p + 2) % NumPorts, writes[p], PartAll, result);
    check(result.resp == RespOkay && result.data == data[p], $sformatf(
          "reset %0d: the write of port %0d reads back from another port", round, p));
  end
  spec_reset_watch = 1'b0;
  check(spec_reset_faults == faults_before, $sformatf(
        "reset %0d: pins quiet in reset and until the clear, %0d faults",
        round,
        spec_reset_faults - faults_before
        ));
  progress($sformatf("spec_reset: reset %0d of %0d cycles", round, low_cycles));
endtask

// Writes of several ports to one line

// Every port writes its own bytes of a line that is not cached within a few cycles of the
// others; every B is OKAY and every port then reads the merged line
task automatic test_spec_merge();
  commit_masks(spec_masks(), 1'b0);
  for (int trial = 0; trial < 16; trial++) spec_merge_trial(trial);
  progress("spec_merge: done");
endtask

task automatic spec_merge_trial(int trial);
  logic [AddrWidth-1:0] address;
  line_data_t dram_before;
  line_data_t expected;
  logic [2*DataWidth-1:0] patch[NumPorts];
  line_strb_t strb[NumPorts];
  int handles[NumPorts];
  int part;
  bit narrow;
  string where;
  part = trial < 10 ? PartAll : trial < 13 ? PartOne : PartEmpty;
  narrow = trial % 2 == 1;
  address = line_address(trial % NumSlices, trial % 16, 44000 + trial);
  dram_before = dram.read_line(line_of(address));
  expected = dram_before;
  where = $sformatf("merge trial %0d (partition %0d, %s beats)", trial, part,
                    narrow ? "16-byte" : "32-byte");

  // Each port owns 16 bytes of the line, interleaved by 4 bytes when the trial is odd
  for (int p = 0; p < NumPorts; p++) begin
    patch[p] = random_line();
    strb[p]  = '0;
    for (int index = 0; index < LineBytes; index++) begin
      if (narrow ? (index / 4) % NumPorts == p : index / 16 == p) strb[p][index] = 1'b1;
    end
    expected = spec_merge_bytes(expected, patch[p], strb[p]);
  end
  fork
    spec_merge_post(0, (trial * 7) % 5, address, part, patch[0], strb[0], handles[0]);
    spec_merge_post(1, (trial * 7 + 3) % 5, address, part, patch[1], strb[1], handles[1]);
    spec_merge_post(2, (trial * 7 + 6) % 5, address, part, patch[2], strb[2], handles[2]);
    spec_merge_post(3, (trial * 7 + 9) % 5, address, part, patch[3], strb[3], handles[3]);
  join
  for (int p = 0; p < NumPorts; p++) begin
    port_wait(p, handles[p]);
    check(port_results[p][handles[p]].resp == RespOkay, $sformatf(
          "%s: port %0d write answered OKAY", where, p));
    port_release(p, handles[p]);
  end

  // Every port reads the line after all the B responses, at once
  for (int p = 0; p < NumPorts; p++) begin
    handles[p] = port_request(p, 1'b0, 44 + p, address, 1, 5, BurstIncr, part);
  end
  for (int p = 0; p < NumPorts; p++) begin
    port_wait(p, handles[p]);
    check(
        port_results[p][handles[p]].resp == RespOkay &&
            port_results[p][handles[p]].data == expected,
        $sformatf("%s: port %0d reads every port's bytes merged", where, p));
    check(spec_model_mismatch(address, port_results[p][handles[p]].data) == 0, $sformatf(
          "%s: port %0d read agrees with the reference model", where, p));
    port_release(p, handles[p]);
  end
  if (trial % 4 == 3) progress($sformatf("spec_merge: trial %0d", trial));
endtask

// One port's write of the merge test, after a delay in cycles
task automatic spec_merge_post(int port, int delay, logic [AddrWidth-1:0] address, int part,
                               logic [2*DataWidth-1:0] data, line_strb_t strb, output int handle);
  repeat (delay) @(posedge clk);
  handle = port_request(port, 1'b1, 40 + port, address, 1, 5, BurstIncr, part, 1'b1, data, strb);
endtask

// Test dispatch; found is set if the name is one of these tests
task automatic run_spec_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "spec_errors": test_spec_errors();
    "spec_rsp_full": test_spec_rsp_full();
    "spec_consume": test_spec_consume();
    "spec_stash": test_spec_stash();
    "spec_reset": test_spec_reset();
    "spec_merge": test_spec_merge();
    default: found = 1'b0;
  endcase
endtask
