// Top-level tests, included in tb_top

// The invariant probes must be connected for tests that rely on them
function automatic void require_probes();
  check(u_probes.connected, "invariant probes connected to the design");
endfunction

// Windows of the random tests: two shared regions that overlap, larger than the cache
task automatic random_windows(output logic [AddrWidth-1:0] base[NumPorts],
                              output logic [AddrWidth-1:0] span[NumPorts]);
  logic [AddrWidth-1:0] region;
  region = AddrWidth'(LinesPerCache) * LineBytes;

  // One small shared window on request, for contention on few lines
  if ($value$plusargs("window=%h", region)) begin
    foreach (base[port]) begin
      base[port] = '0;
      span[port] = region;
    end
    return;
  end

  base[0] = 40'h00_0000_0000;
  span[0] = region;
  base[1] = 40'h00_0000_0000;
  span[1] = region;
  base[2] = region / 2;
  span[2] = region;
  base[3] = region / 2;
  span[3] = region / 4;
endtask

// Random mixed traffic on every port, all bursts kinds, IDs, gaps and backpressure, with stash
// writes over whole lines and consume-once reads
task automatic test_random(bit program_masks);
  logic [AddrWidth-1:0] base[NumPorts];
  logic [AddrWidth-1:0] span[NumPorts];
  int count;
  int stash_pct;
  int consume_pct;
  if (!$value$plusargs("txns=%d", count)) count = 400;
  if (!$value$plusargs("stash_pct=%d", stash_pct)) stash_pct = 10;
  if (!$value$plusargs("consume_pct=%d", consume_pct)) consume_pct = 5;
  if (program_masks) begin
    part_masks_t masks;
    masks = '1;
    masks[PartLow] = 16'h00FF;
    masks[PartHigh] = 16'hFF00;
    masks[PartWide] = 16'h0FFF;
    masks[PartUpper] = 16'hF000;
    masks[PartOne] = 16'h0001;
    masks[PartEmpty] = 16'h0000;
    commit_masks(masks);
  end
  random_windows(base, span);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_parts = program_masks ? 8'hFF : 8'h01)
    `LND_PORT(p, cfg_id_min = 0)
    `LND_PORT(p, cfg_id_max = (p == 3) ? 3 : 31)
    `LND_PORT(p, cfg_max_len = (p == 0) ? 63 : 15)
    `LND_PORT(p, cfg_lock_pct = 5)
    `LND_PORT(p, cfg_stash_pct = stash_pct)
    `LND_PORT(p, cfg_consume_pct = consume_pct)
  end

  // Smooth phase, then gaps, backpressure and stalls, with the counters checked when quiet
  masters_timing(0, 100, 0);
  traffic_all(count / 4, base, span);
  wait_quiet();
  check_occupancy("random: smooth phase");
  progress("random: smooth phase");
  masters_timing(30, 60, 1);
  memory_stalls(200);
  traffic_all(count, base, span);
  memory_stalls(0);
  wait_quiet();
  check_occupancy("random: backpressure phase");
  progress("random: backpressure phase");
  masters_timing(0, 100, 0);
  traffic_all(count / 4, base, span);
  wait_quiet();
  check_occupancy("random: last phase");
  progress("random: done");
  $display("random: %0d stash bursts over whole lines, %0d consume-once bursts", stash_bursts(),
           consume_bursts());
  check(lines_done() > 0, "random traffic completed line requests");
  check(stash_pct == 0 || stash_bursts() > 0, "random traffic made whole-line stash writes");
  check(consume_pct == 0 || consume_bursts() > 0, "random traffic made consume-once reads");
endtask

// Read after write across ports: a read whose AR follows the write's B sees the write
task automatic test_raw_ports();
  int rounds;
  if (!$value$plusargs("txns=%d", rounds)) rounds = 200;
  fork
    raw_lane(0, rounds);
    raw_lane(1, rounds);
    raw_lane(2, rounds);
    raw_lane(3, rounds);
  join
  progress("raw_ports: across ports done");

  // Two writes from one port to one line with different IDs apply in AW order
  for (int round = 0; round < 32; round++) begin
    logic [AddrWidth-1:0] address;
    logic [2*DataWidth-1:0] data;
    logic [1:0] resp;
    int first;
    int second;
    address = line_address(round % NumSlices, round % SetsPerSlice, 17000 + round);
    first = port_fill_write(round % NumPorts, 2 * round, address, 1, 5, BurstIncr, PartAll, 8'h11);
    second =
        port_fill_write(round % NumPorts, 2 * round + 1, address, 1, 5, BurstIncr, PartAll, 8'h22);
    port_wait(round % NumPorts, first);
    port_wait(round % NumPorts, second);
    port_release(round % NumPorts, first);
    port_release(round % NumPorts, second);
    line_read((round + 1) % NumPorts, address, PartAll, data, resp);
    check(data == {LineBytes{8'h22}}, $sformatf(
          "two writes of one port with IDs %0d and %0d land in AW order", 2 * round, 2 * round + 1
          ));
  end
  progress("raw_ports: done");
endtask

// One writer-reader pair per lane, lines of the lane only
task automatic raw_lane(int lane, int rounds);
  for (int round = 0; round < rounds; round++) begin
    logic [AddrWidth-1:0] address;
    logic [2*DataWidth-1:0] data;
    logic [2*DataWidth-1:0] back;
    logic [2*StrbWidth-1:0] strb;
    logic [1:0] resp;
    int writer;
    int reader;
    bit same;
    address = line_address(
        $urandom_range(
            NumSlices - 1
        ),
        $urandom_range(
            SetsPerSlice - 1
        ),
        64 * lane + $urandom_range(
            47)
    );
    writer = $urandom_range(NumPorts - 1);
    reader = (writer + 1 + $urandom_range(NumPorts - 2)) % NumPorts;
    data = random_line();
    strb = ($urandom_range(1) == 0) ? '1 : {$urandom(), $urandom()};
    line_write(writer, address, PartAll, data, strb, resp);
    line_read(reader, address, PartAll, back, resp);
    same = 1'b1;
    for (int index = 0; index < LineBytes; index++) begin
      if (strb[index] && back[index*8+:8] !== data[index*8+:8]) same = 1'b0;
    end
    check(same && resp == RespOkay, $sformatf(
          "line %h written by port %0d reads back on port %0d", address, writer, reader));
  end
endtask

// Same-ID bursts spanning slices, reads and writes, with backpressure
task automatic test_same_id();
  int count;
  if (!$value$plusargs("txns=%d", count)) count = 300;
  masters_timing(20, 50, 0);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_id_min = 0)
    `LND_PORT(p, cfg_id_max = (p < 2) ? 0 : 1)
    `LND_PORT(p, cfg_incr_pct = 100)
    `LND_PORT(p, cfg_narrow_pct = 10)
    `LND_PORT(p, cfg_max_len = 31)
  end
  fork
    port_traffic(0, count, 40'h0000, 40'h8000);
    port_traffic(1, count, 40'h4000, 40'h8000);
    port_traffic(2, count, 40'h0000, 40'h4000);
    port_traffic(3, count, 40'h6000, 40'h4000);
  join
  progress("same_id: done");
  check(lines_done() > 4 * count, "same-ID bursts made several line requests each");
endtask

// Reset in mid-traffic, three times, each at a random point and for a random length
task automatic test_reset_mid();
  logic [AddrWidth-1:0] base[NumPorts];
  logic [AddrWidth-1:0] span[NumPorts];
  int count;
  if (!$value$plusargs("txns=%d", count)) count = 300;
  random_windows(base, span);
  masters_timing(20, 70, 1);
  for (int round = 0; round < 3; round++) begin
    fork
      traffic_all(count, base, span);
      begin
        repeat ($urandom_range(2000, 300)) @(posedge clk);
        apply_reset($urandom_range(4, 1), $urandom_range(9, 1));
        progress($sformatf("reset_mid: reset %0d released", round));
      end
    join
    wait_ports_open();
    check(ready_rise_cycle - reset_release_cycle >= longint'(SetsPerSlice), $sformatf(
          "READY rose %0d cycles after release, not before the clear",
          ready_rise_cycle - reset_release_cycle
          ));
    wait_quiet();
  end

  // Traffic after the last reset is checked against DRAM as the base
  traffic_all(count / 2, base, span);

  // A dirty line is lost at reset: the line reads what DRAM held
  begin
    logic [AddrWidth-1:0] address;
    logic [2*DataWidth-1:0] data;
    logic [2*DataWidth-1:0] written;
    line_data_t dram_value;
    logic [1:0] resp;
    address = line_address(1, 2, 13000);
    wait_quiet();
    dram_value = dram.read_line(line_of(address));
    written = ~dram_value;
    line_write(0, address, PartAll, written, '1, resp);
    wait_quiet();
    check(dram.read_line(line_of(address)) == dram_value, "written line is dirty in the cache");
    apply_reset(2);
    wait_ports_open();
    line_read(1, address, PartAll, data, resp);
    check(data == dram_value && resp == RespOkay,
          "after reset the dirty line reads what DRAM held");
  end
  progress("reset_mid: done");
endtask

// Random masks for every partition: empty, full or random
function automatic part_masks_t random_masks();
  part_masks_t masks;
  for (int part = 0; part < NumParts; part++) begin
    case ($urandom_range(
        3
    ))
      0: masks[part] = 16'h0000;
      1: masks[part] = 16'hFFFF;
      default: masks[part] = 16'($urandom());
    endcase
  end
  return masks;
endfunction

// Commit random masks at frame sync every few hundred cycles while a flag is set
task automatic commit_while(ref bit running, input int low, input int high, output int commits);
  commits = 0;
  while (running) begin
    repeat ($urandom_range(high, low)) @(posedge clk);
    if (!running) break;
    commit_masks(random_masks());
    commits++;
  end
endtask

// Commits at frame sync under traffic: one epoch per transaction, no long stall at a commit
task automatic test_commit_traffic();
  logic [AddrWidth-1:0] base[NumPorts];
  logic [AddrWidth-1:0] span[NumPorts];
  logic [AddrWidth-1:0] lines[$];
  int commits;
  bit running;
  require_probes();

  // Random traffic from every partition across commits
  random_windows(base, span);
  masters_timing(30, 90, 0);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_parts = 8'hFF)
    `LND_PORT(p, cfg_max_len = 31)
  end
  running = 1'b1;
  addr_wait_max = 0;
  fork
    begin
      traffic_all(300, base, span);
      running = 1'b0;
    end
    commit_while(running, 100, 400, commits);
  join
  $display("commit_traffic: %0d commits under random traffic, longest address wait %0d cycles",
           commits, addr_wait_max);
  check(commits >= 3, "several commits under random traffic");
  wait_quiet();

  // Hits only, so that nothing but a commit could hold an address handshake back
  commit_masks('1);
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int set = 0; set < SetsPerSlice; set++) begin
      for (int tag = 0; tag < 4; tag++) lines.push_back(line_address(slice, set, 40 + tag));
    end
  end
  prewarm(0, lines);
  wait_quiet();
  masters_timing(30, 100, 0);
  running = 1'b1;
  addr_wait_max = 0;
  fork
    begin
      fork
        hit_stream(0, 1500, lines);
        hit_stream(1, 1500, lines);
        hit_stream(2, 1500, lines);
        hit_stream(3, 1500, lines);
      join
      running = 1'b0;
    end
    commit_while(running, 50, 150, commits);
  join
  $display("commit_traffic: %0d commits under hit traffic, longest address wait %0d cycles",
           commits, addr_wait_max);
  check(commits >= 5, "several commits under hit traffic");
  check(addr_wait_max <= 16, $sformatf(
        "no address handshake waits over 16 cycles across commits, longest %0d", addr_wait_max));
  progress("commit_traffic: done");
endtask

// An access in the first cycle after each reset ends, and READY low until the slices are clear
task automatic test_first_cycle();
  for (int round = 0; round < 3; round++) begin
    int handles[NumPorts][2];
    logic [ApbDataWidth-1:0] value;
    logic slverr;
    if (round == 1) begin
      fork
        port_traffic(0, 200, 40'h0, 40'h10000);
        begin
          repeat (400) @(posedge clk);
          apply_reset(2, 0, 1'b0);
        end
      join
    end else begin
      wait_quiet();
      apply_reset(3, 0, 1'b0);
    end

    // Offer a read and a write on every port before the release
    for (int p = 0; p < NumPorts; p++) begin
      port_submit(p, 1'b0, p, line_address(p, round, 7000 + p), 1, 5, BurstIncr, PartAll,
                  handles[p][0]);
      port_submit(p, 1'b1, p, line_address(p, round, 7000 + p), 1, 5, BurstIncr, PartAll,
                  handles[p][1]);
    end
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;

    // Register read in the first cycle after the synchronized release, before the clear
    @(posedge clk);
    #1;
    u_apb.read(RegActiveMask0, value, slverr);
    check(!slverr && value == 32'h0000_FFFF, $sformatf(
          "register read right after the synchronized release gives %h", value));
    u_apb.read(RegStatus, value, slverr);
    check(!slverr && value[StatusClearDoneBit] == 1'b0 && s_axi_arready == '0,
          "STATUS.CLEAR_DONE low while the slave ports are closed");
    wait_ports_open();
    u_apb.read(RegStatus, value, slverr);
    check(!slverr && value[StatusClearDoneBit] == 1'b1, "STATUS.CLEAR_DONE high once ports open");

    for (int p = 0; p < NumPorts; p++) begin
      port_wait(p, handles[p][0]);
      port_wait(p, handles[p][1]);
      check(port_addr_cycle(p, handles[p][0]) - reset_release_cycle >= longint'(SetsPerSlice),
            $sformatf(
            "port %0d AR accepted %0d cycles after release, after the clear",
            p,
            port_addr_cycle(
                p, handles[p][0]
            ) - reset_release_cycle
            ));
      check(port_addr_cycle(p, handles[p][0]) - reset_release_cycle <= longint'(SetsPerSlice) + 64,
            $sformatf(
            "port %0d AR accepted %0d cycles after release, within the clear and 64",
            p,
            port_addr_cycle(
                p, handles[p][0]
            ) - reset_release_cycle
            ));
      check(port_addr_cycle(p, handles[p][0]) == ar_ready_rise[p], $sformatf(
            "port %0d AR offered since release is taken in the first ARREADY cycle", p));
      check(port_addr_cycle(p, handles[p][1]) == aw_ready_rise[p], $sformatf(
            "port %0d AW offered since release is taken in the first AWREADY cycle", p));
      port_release(p, handles[p][0]);
      port_release(p, handles[p][1]);
    end
    progress($sformatf("first_cycle: reset %0d", round));
  end
endtask

// Static masks: disjoint, overlapping and empty
task automatic test_masks();
  part_masks_t masks;
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  logic [1:0] resp;
  bit present;
  int count;
  int unsigned reads_before;
  int unsigned writes_before;
  require_probes();
  masks = '1;
  masks[PartLow] = 16'h00FF;
  masks[PartHigh] = 16'hFF00;
  masks[PartWide] = 16'h0FFF;
  masks[PartUpper] = 16'hFF00;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);

  // Disjoint: the high partition thrashes a set without touching the low partition's lines
  for (int index = 0; index < 8; index++) begin
    line_write(0, line_address(0, 1, 1000 + index), PartLow, random_line(), '1, resp);
  end
  wait_quiet();
  for (int index = 0; index < 40; index++) begin
    line_read(1, line_address(0, 1, 2000 + index), PartHigh, data, resp);
  end
  wait_quiet();
  count = 0;
  for (int index = 0; index < 8; index++) begin
    line_present(2, PartEmpty, line_address(0, 1, 1000 + index), present);
    count += present;
  end
  check(count == 8, $sformatf("all 8 lines of the low half survive, %0d do", count));
  count = 0;
  for (int index = 0; index < 40; index++) begin
    line_present(2, PartEmpty, line_address(0, 1, 2000 + index), present);
    count += present;
  end
  check(count <= 8, $sformatf("at most 8 lines of the high half are in the set, %0d are", count));

  // Overlapping: ways 0-7 are the wide partition's own and survive
  for (int index = 0; index < 12; index++) begin
    line_write(0, line_address(1, 2, 3000 + index), PartWide, random_line(), '1, resp);
  end
  wait_quiet();
  for (int index = 0; index < 40; index++) begin
    line_read(1, line_address(1, 2, 4000 + index), PartUpper, data, resp);
  end
  wait_quiet();
  count = 0;
  for (int index = 0; index < 12; index++) begin
    line_present(2, PartEmpty, line_address(1, 2, 3000 + index), present);
    count += present;
  end
  check(count >= 8 && count <= 12, $sformatf(
        "at least 8 of 12 wide-partition lines survive the overlap, %0d do", count));

  // Empty mask: read misses fetch for the request only
  address = line_address(2, 3, 5000);
  reads_before = dram.reads_of(line_of(address));
  line_read(3, address, PartEmpty, data, resp);
  line_read(3, address, PartEmpty, data, resp);
  check(dram.reads_of(line_of(address)) == reads_before + 2,
        "two empty-mask reads of a missing line read DRAM twice");

  // Empty mask: a write miss goes to DRAM and does not allocate
  address = line_address(2, 3, 5001);
  writes_before = dram.writes_of(line_of(address));
  line_write(3, address, PartEmpty, random_line(), '1, resp);
  wait_quiet();
  check(dram.writes_of(line_of(address)) == writes_before + 1,
        "an empty-mask write miss is written to DRAM");
  line_present(2, PartEmpty, address, present);
  check(!present, "an empty-mask write miss does not allocate");

  // Empty mask: a write hit updates the line where it is
  address = line_address(2, 3, 5002);
  line_write(0, address, PartAll, random_line(), '1, resp);
  wait_quiet();
  writes_before = dram.writes_of(line_of(address));
  line_write(3, address, PartEmpty, random_line(), {$urandom(), $urandom()}, resp);
  wait_quiet();
  check(dram.writes_of(line_of(address)) == writes_before,
        "an empty-mask write hit stays in the cache");
  line_present(2, PartEmpty, address, present);
  check(present, "the line is still present after an empty-mask write hit");
  progress("masks: done");
endtask

// A read of a line in the eviction buffer while another port writes it
task automatic test_evict_race();
  part_masks_t masks;
  int refetched;
  masks = '1;
  masks[PartOne] = 16'h0001;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);
  memory_latency(150, 200);
  refetched = 0;
  for (int offset = 0; offset < 32; offset += 2) begin
    logic [AddrWidth-1:0] victim;
    logic [AddrWidth-1:0] other;
    logic [2*DataWidth-1:0] data;
    logic [1:0] resp;
    int handles[4];
    int unsigned reads_before;
    victim = line_address(offset % NumSlices, 4, 6000 + 2 * offset);
    other  = line_address(offset % NumSlices, 4, 6001 + 2 * offset);
    line_write(0, victim, PartOne, random_line(), '1, resp);
    wait_quiet();
    reads_before = dram.reads_of(line_of(victim));
    fork
      port_submit(0, 1'b0, 1, other, 1, 5, BurstIncr, PartOne, handles[0]);
      begin
        repeat (offset) @(posedge clk);
        port_submit(1, 1'b0, 2, victim, 1, 5, BurstIncr, PartOne, handles[1]);
      end
      begin
        repeat (offset + $urandom_range(3)) @(posedge clk);
        port_submit(2, 1'b1, 3, victim + 40'h8, 0, 3, BurstIncr,
                    (offset % 4 == 0) ? PartEmpty : PartAll, handles[2]);
      end
      begin
        repeat (offset + 6) @(posedge clk);
        port_submit(3, 1'b0, 4, victim, 1, 5, BurstIncr, PartOne, handles[3]);
      end
    join
    for (int p = 0; p < NumPorts; p++) begin
      port_wait(p, handles[p]);
      port_release(p, handles[p]);
    end
    wait_quiet();
    if (dram.reads_of(line_of(victim)) != reads_before) refetched++;
    line_read(3, victim, PartEmpty, data, resp);
  end
  $display("evict_race: the evicted line was read again from DRAM in %0d of 16 rounds", refetched);
  memory_latency(60, 200);
  progress("evict_race: done");
endtask

// A non-allocating partial write to a line just evicted dirty reaches DRAM after the eviction
task automatic test_review3();
  part_masks_t masks;
  int mismatches;
  masks = '1;
  masks[PartOne] = 16'h0001;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);
  memory_latency(20, 200);
  mismatches = 0;
  for (int offset = 0; offset < 24; offset++) begin
    logic [AddrWidth-1:0] victim;
    logic [AddrWidth-1:0] other;
    logic [2*DataWidth-1:0] data;
    line_data_t expected;
    line_strb_t known;
    line_data_t dram_value;
    logic [1:0] resp;
    int handles[2];
    victim = line_address(offset % NumSlices, 5, 8000 + 2 * offset);
    other  = line_address(offset % NumSlices, 5, 8001 + 2 * offset);
    line_write(0, victim, PartOne, random_line(), '1, resp);
    wait_quiet();
    fork
      port_submit(0, 1'b0, 1, other, 1, 5, BurstIncr, PartOne, handles[0]);
      begin
        repeat (offset) @(posedge clk);
        port_submit(1, 1'b1, 2, victim + 40'(8 * $urandom_range(7)), 0, 2, BurstIncr, PartEmpty,
                    handles[1]);
      end
    join
    port_wait(0, handles[0]);
    port_wait(1, handles[1]);
    port_release(0, handles[0]);
    port_release(1, handles[1]);
    wait_quiet();

    // DRAM holds the evicted line with the partial write on top
    model.settled_line(line_of(victim), expected, known);
    dram_value = dram.read_line(line_of(victim));
    for (int index = 0; index < LineBytes; index++) begin
      if (known[index] && dram_value[index*8+:8] !== expected[index*8+:8]) mismatches++;
    end
    check(known == '1, $sformatf("line %h settled to one value", victim));
    line_read(2, victim, PartEmpty, data, resp);
  end
  check(mismatches == 0, $sformatf(
        "DRAM holds the last write of every line, %0d bytes differ", mismatches));
  memory_latency(60, 200);
  progress("review3: done");
endtask

// Read a register and compare it with an expected value
task automatic expect_reg(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] expected,
                          string name);
  logic [ApbDataWidth-1:0] value;
  logic slverr;
  u_apb.read(address, value, slverr);
  check(!slverr && value == expected, $sformatf(
        "%s reads %h%s, expected %h", name, value, slverr ? " with PSLVERR" : "", expected));
endtask

// Access that must answer PSLVERR and change nothing
task automatic expect_slverr(bit write, logic [ApbAddrWidth-1:0] address, string name);
  logic [ApbDataWidth-1:0] value;
  logic slverr;
  if (write) u_apb.write(address, 32'hFFFF_FFFF, slverr);
  else u_apb.read(address, value, slverr);
  check(slverr, $sformatf("%s %s answers PSLVERR", write ? "write to" : "read of", name));
  if (!write) check(value == 0, $sformatf("refused read of %s reads zero, reads %h", name, value));
endtask

// Every register at its reset value
task automatic check_reset_values(bit clear_done);
  expect_reg(RegId, IdValue, "ID");
  expect_reg(RegVersion, VersionValue, "VERSION");
  expect_reg(RegStatus, ApbDataWidth'(clear_done) << StatusClearDoneBit, "STATUS");
  expect_reg(RegCommitCtrl, 0, "COMMIT_CTRL");
  expect_reg(RegIrqStatus, 0, "IRQ_STATUS");
  expect_reg(RegIrqEnable, 0, "IRQ_ENABLE");
  expect_reg(RegWbErrAddrLo, 0, "WB_ERR_ADDR_LO");
  expect_reg(RegWbErrAddrHi, 0, "WB_ERR_ADDR_HI");
  expect_reg(RegWbErrCount, 0, "WB_ERR_COUNT");
  expect_reg(RegShadowReclaim, 0, "SHADOW_RECLAIM");
  expect_reg(RegMaintCmd, 0, "MAINT_CMD");
  expect_reg(RegMaintLoLo, 0, "MAINT_LO_LO");
  expect_reg(RegMaintLoHi, 0, "MAINT_LO_HI");
  expect_reg(RegMaintHiLo, 0, "MAINT_HI_LO");
  expect_reg(RegMaintHiHi, 0, "MAINT_HI_HI");
  expect_reg(RegPfBaseLo, 0, "PF_BASE_LO");
  expect_reg(RegPfBaseHi, 0, "PF_BASE_HI");
  expect_reg(RegPfCtrl, 0, "PF_CTRL, write-only");
  expect_reg(RegEccErrAddrLo, 0, "ECC_ERR_ADDR_LO");
  expect_reg(RegEccErrAddrHi, 0, "ECC_ERR_ADDR_HI");
  expect_reg(RegEccErrCount, 0, "ECC_ERR_COUNT");
  expect_reg(RegEccCorrCount, 0, "ECC_CORR_COUNT");
  expect_reg(RegCounterCtrl, 0, "COUNTER_CTRL, write-only");
  for (int part = 0; part < NumParts; part++) begin
    expect_reg(RegShadowMask0 + ApbAddrWidth'(4 * part), 32'h0000_FFFF, $sformatf(
               "SHADOW_MASK%0d", part));
    expect_reg(RegActiveMask0 + ApbAddrWidth'(4 * part), 32'h0000_FFFF, $sformatf(
               "ACTIVE_MASK%0d", part));
    expect_reg(RegOccupancy0 + ApbAddrWidth'(4 * part), 0, $sformatf("OCCUPANCY%0d", part));
    expect_reg(RegHitCount0 + ApbAddrWidth'(4 * part), 0, $sformatf("HIT_COUNT%0d", part));
  end
  check(irq == 1'b0, "irq low after reset");
endtask

// Register reset values, field widths and PSLVERR
task automatic test_regs();
  logic [ApbAddrWidth-1:0] reserved[$];
  logic [ApbAddrWidth-1:0] address_regs[6];
  logic [ApbDataWidth-1:0] address_widths[6];
  address_regs = '{
      RegMaintLoLo,
      RegMaintLoHi,
      RegMaintHiLo,
      RegMaintHiHi,
      RegPfBaseLo,
      RegPfBaseHi
  };
  address_widths = '{
      32'hFFFF_FFC0,
      32'h0000_00FF,
      32'hFFFF_FFC0,
      32'h0000_00FF,
      32'hFFFF_FFC0,
      32'h0000_00FF
  };
  check_reset_values(1'b1);

  // Read-only registers refuse writes and keep their values
  expect_slverr(1'b1, RegId, "ID");
  expect_slverr(1'b1, RegVersion, "VERSION");
  expect_slverr(1'b1, RegStatus, "STATUS");
  expect_slverr(1'b1, RegWbErrAddrLo, "WB_ERR_ADDR_LO");
  expect_slverr(1'b1, RegWbErrAddrHi, "WB_ERR_ADDR_HI");
  expect_slverr(1'b1, RegWbErrCount, "WB_ERR_COUNT");
  expect_slverr(1'b1, RegActiveMask0 + 12'h1C, "ACTIVE_MASK7");
  expect_slverr(1'b1, RegEccErrAddrLo, "ECC_ERR_ADDR_LO");
  expect_slverr(1'b1, RegEccErrAddrHi, "ECC_ERR_ADDR_HI");
  expect_slverr(1'b1, RegEccErrCount, "ECC_ERR_COUNT");
  expect_slverr(1'b1, RegEccCorrCount, "ECC_CORR_COUNT");
  for (int part = 0; part < NumParts; part += 7) begin
    expect_slverr(1'b1, RegOccupancy0 + ApbAddrWidth'(4 * part), $sformatf("OCCUPANCY%0d", part));
    expect_slverr(1'b1, RegHitCount0 + ApbAddrWidth'(4 * part), $sformatf("HIT_COUNT%0d", part));
    expect_reg(RegOccupancy0 + ApbAddrWidth'(4 * part), 0, $sformatf(
               "OCCUPANCY%0d after the refused write", part));
    expect_reg(RegHitCount0 + ApbAddrWidth'(4 * part), 0, $sformatf(
               "HIT_COUNT%0d after the refused write", part));
  end
  expect_reg(RegId, IdValue, "ID after the refused write");
  expect_reg(RegActiveMask0 + 12'h1C, 32'h0000_FFFF, "ACTIVE_MASK7 after the refused write");
  expect_reg(RegEccCorrCount, 0, "ECC_CORR_COUNT after the refused write");

  // Write-only registers read as zero without an error
  reg_write(RegCounterCtrl, ClearHits | ClearCorr);
  expect_reg(RegCounterCtrl, 0, "COUNTER_CTRL after a write");

  // PF_CTRL with LINES zero is refused and queues nothing
  begin
    logic slverr;
    u_apb.write(RegPfCtrl, 32'h0000_0000, slverr);
    check(slverr, "PF_CTRL with LINES zero answers PSLVERR");
    u_apb.write(RegPfCtrl, 32'h0007_0000, slverr);
    check(slverr, "PF_CTRL with LINES zero and a partition answers PSLVERR");
  end
  repeat (20) @(posedge clk);
  expect_reg(RegStatus, 32'(1) << StatusClearDoneBit, "STATUS after refused prefill writes");
  expect_reg(RegIrqStatus, 0, "IRQ_STATUS after refused prefill writes");
  expect_reg(RegPfCtrl, 0, "PF_CTRL reads zero");

  // Reserved and misaligned addresses
  reserved = '{
      12'h00C,
      12'h018,
      12'h01C,
      12'h028,
      12'h02C,
      12'h03C,
      12'h0A0,
      12'h0BC,
      12'h0D4,
      12'h0FC,
      12'h140,
      12'h1FC,
      12'h800,
      12'hFFC
  };
  foreach (reserved[index]) begin
    expect_slverr(1'b0, reserved[index], $sformatf("reserved %h", reserved[index]));
    expect_slverr(1'b1, reserved[index], $sformatf("reserved %h", reserved[index]));
  end
  expect_slverr(1'b1, RegShadowMask0 + 12'h1, "misaligned SHADOW_MASK0");
  expect_slverr(1'b0, RegShadowMask0 + 12'h2, "misaligned SHADOW_MASK0");
  expect_slverr(1'b1, RegIrqEnable + 12'h3, "misaligned IRQ_ENABLE");
  expect_reg(RegShadowMask0, 32'h0000_FFFF, "SHADOW_MASK0 after the misaligned write");
  expect_reg(RegIrqEnable, 0, "IRQ_ENABLE after the misaligned write");

  // Writable fields only
  reg_write(RegShadowMask0 + 12'h8, 32'hABCD_1234);
  expect_reg(RegShadowMask0 + 12'h8, 32'h0000_1234, "SHADOW_MASK2 keeps 16 bits");
  expect_reg(RegActiveMask0 + 12'h8, 32'h0000_FFFF, "ACTIVE_MASK2 unchanged by a shadow write");
  reg_write(RegIrqEnable, 32'hFFFF_FFFF);
  expect_reg(RegIrqEnable, 32'h0000_00FF, "IRQ_ENABLE keeps its eight bits");
  reg_write(RegIrqEnable, 32'h0);
  reg_write(RegShadowReclaim, 32'hFFFF_FFFF);
  expect_reg(RegShadowReclaim, 32'h0000_00FF, "SHADOW_RECLAIM keeps its eight bits");
  reg_write(RegShadowReclaim, 32'h0);
  expect_reg(RegShadowReclaim, 32'h0, "SHADOW_RECLAIM written back to zero");
  foreach (address_regs[index]) begin
    reg_write(address_regs[index], 32'hFFFF_FFFF);
    expect_reg(address_regs[index], address_widths[index], $sformatf(
               "address register %h keeps its field", address_regs[index]));
    reg_write(address_regs[index], 32'h0);
  end
  reg_write(RegCommitCtrl, CommitArm);
  expect_reg(RegCommitCtrl, CommitArm, "COMMIT_CTRL holds ARM");
  reg_write(RegCommitCtrl, 32'h0);
  expect_reg(RegCommitCtrl, 32'h0, "COMMIT_CTRL ARM withdrawn");
  reg_write(RegShadowMask0 + 12'h8, 32'h0000_FFFF);

  // Commit command: copies at once, reads as zero, sets COMMIT_DONE
  reg_write(RegShadowMask0 + 12'h4, 32'h0000_00F0);
  reg_write(RegCommitCtrl, CommitNow);
  active_masks[1] = 16'h00F0;
  void'(model.commit_masks(active_masks, cycle_t'(u_apb.last_complete_cycle)));
  expect_reg(RegActiveMask0 + 12'h4, 32'h0000_00F0, "ACTIVE_MASK1 after the commit command");
  expect_reg(RegCommitCtrl, 32'h0, "COMMIT_CTRL after the commit command");
  expect_reg(RegIrqStatus, 32'(1) << IrqCommitDoneBit, "IRQ_STATUS.COMMIT_DONE set");
  check(irq == 1'b0, "irq stays low while COMMIT_DONE is not enabled");
  reg_write(RegIrqEnable, 32'(1) << IrqCommitDoneBit);
  repeat (2) @(posedge clk);
  check(irq == 1'b1, "irq rises when COMMIT_DONE is enabled");
  reg_write(RegIrqStatus, 32'(1) << IrqCommitDoneBit);
  repeat (2) @(posedge clk);
  check(irq == 1'b0, "irq falls when COMMIT_DONE is cleared");
  expect_reg(RegIrqStatus, 0, "IRQ_STATUS after the clearing write");
  reg_write(RegIrqEnable, 32'h0);
  progress("regs: done");
endtask

// Shadow masks commit on frame sync only when armed, and a transaction keeps one epoch
task automatic test_epoch();
  part_masks_t masks;
  logic [ApbDataWidth-1:0] value;
  logic [1:0] resp;
  logic [2*DataWidth-1:0] data;
  bit present;
  require_probes();

  // Empty partition for presence probes
  masks = '1;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);

  // A shadow write without arming is not committed by frame sync
  reg_write(RegShadowMask0 + 4 * PartHigh, 32'h0000);
  u_frame_sync.pulse();
  repeat (4) @(posedge clk);
  reg_read(RegActiveMask0 + 4 * PartHigh, value);
  check(value == 32'h0000_FFFF, $sformatf("unarmed shadow not committed, active reads %h", value));
  line_read(0, line_address(0, 6, 9000), PartHigh, data, resp);
  wait_quiet();
  line_present(1, PartEmpty, line_address(0, 6, 9000), present);
  check(present, "a read miss still allocates after an unarmed frame sync");

  // Armed, nothing happens before the pulse
  reg_write(RegCommitCtrl, CommitArm);
  repeat (20) @(posedge clk);
  reg_read(RegActiveMask0 + 4 * PartHigh, value);
  check(value == 32'h0000_FFFF, "armed shadow waits for frame sync");
  u_frame_sync.pulse();
  masks[PartHigh] = 16'h0000;
  void'(model.commit_masks(masks, cycle_t'(u_frame_sync.last_sample_cycle)));
  repeat (2) @(posedge clk);
  reg_read(RegActiveMask0 + 4 * PartHigh, value);
  check(value == 32'h0000_0000, $sformatf("armed shadow committed by frame sync, reads %h", value));
  line_read(0, line_address(0, 6, 9001), PartHigh, data, resp);
  wait_quiet();
  line_present(1, PartEmpty, line_address(0, 6, 9001), present);
  check(!present, "a read miss of the emptied partition does not allocate");

  // Frame-sync commit sets COMMIT_DONE
  reg_read(RegIrqStatus, value);
  check(value[IrqCommitDoneBit], "a frame-sync commit sets IRQ_STATUS.COMMIT_DONE");
  reg_write(RegIrqStatus, 32'(1) << IrqCommitDoneBit);

  // Ways a partition loses keep their lines until a partition owning the ways evicts them
  begin
    int count;
    masks[PartLow]  = 16'h00F0;
    masks[PartWide] = 16'h000F;
    commit_masks(masks);
    for (int index = 0; index < 4; index++) begin
      line_write(0, line_address(2, 7, 9100 + index), PartLow, random_line(), '1, resp);
    end
    wait_quiet();
    masks[PartLow]  = 16'h0F00;
    masks[PartWide] = 16'h00F0;
    commit_masks(masks);
    for (int index = 0; index < 12; index++) begin
      line_read(0, line_address(2, 7, 9200 + index), PartLow, data, resp);
    end
    wait_quiet();
    count = 0;
    for (int index = 0; index < 4; index++) begin
      line_present(1, PartEmpty, line_address(2, 7, 9100 + index), present);
      count += present;
    end
    check(count == 4, $sformatf("lines in ways the partition lost stay hittable, %0d of 4", count));
    for (int index = 0; index < 12; index++) begin
      line_read(0, line_address(2, 7, 9300 + index), PartWide, data, resp);
    end
    wait_quiet();
    count = 0;
    for (int index = 0; index < 4; index++) begin
      line_present(1, PartEmpty, line_address(2, 7, 9100 + index), present);
      count += present;
    end
    check(count == 0, $sformatf(
          "the partition now owning those ways evicts them by thrashing, %0d of 4 left", count));
  end

  // Long bursts across a commit, both directions
  active_masks = masks;
  epoch_bursts(16'hFFFF, 40'h10_0000);
  epoch_bursts(16'h0000, 40'h20_0000);

  // Single-line reads with their handshakes around a commit
  epoch_boundary(16'hFFFF, 40'h30_0000);
  progress("epoch: done");
endtask

// Two 64-line bursts whose address handshakes come before a commit that splits them
task automatic epoch_bursts(way_mask_t next, logic [AddrWidth-1:0] base);
  int read_handle;
  int write_handle;
  bit expect_read;
  bit expect_write;
  int count_read;
  int count_write;
  bit present;
  reg_write(RegShadowMask0 + 4 * PartHigh, ApbDataWidth'(next));
  for (int part = 0; part < NumParts; part++) begin
    if (part != PartHigh)
      reg_write(RegShadowMask0 + ApbAddrWidth'(4 * part), ApbDataWidth'(active_masks[part]));
  end
  reg_write(RegCommitCtrl, CommitArm);

  // Read responses held back and write data trickling, so both bursts are split slowly
  g_port[0].u_master.cfg_rready_pct = 0;
  g_port[1].u_master.cfg_w_gap_pct = 100;
  g_port[1].u_master.cfg_gap_max = 8;
  port_submit(0, 1'b0, 9, base, 127, 5, BurstIncr, PartHigh, read_handle);
  port_submit(1, 1'b1, 9, base + 40'h1000, 127, 5, BurstIncr, PartHigh, write_handle);
  repeat (24) @(posedge clk);
  u_frame_sync.pulse();
  active_masks[PartHigh] = next;
  void'(model.commit_masks(active_masks, cycle_t'(u_frame_sync.last_sample_cycle)));
  repeat (40) @(posedge clk);
  g_port[0].u_master.cfg_rready_pct = 100;
  g_port[1].u_master.cfg_w_gap_pct = 0;
  g_port[1].u_master.cfg_gap_max = 4;
  port_wait(0, read_handle);
  port_wait(1, write_handle);
  wait_quiet();

  // The commit fell inside the split of both bursts: a port makes at most one line request per
  // cycle, and the write's data trickles in over hundreds of cycles
  $display("epoch: read burst handshake %0d, write burst handshake %0d, commit %0d, write done %0d",
           port_addr_cycle(0, read_handle), port_addr_cycle(1, write_handle),
           u_frame_sync.last_sample_cycle, port_results[1][write_handle].done_cycle);
  check(u_frame_sync.last_sample_cycle > port_addr_cycle(0, read_handle
        ) && u_frame_sync.last_sample_cycle < port_addr_cycle(0, read_handle) + 60,
        "commit within 60 cycles of the 64-line read burst's handshake");
  check(u_frame_sync.last_sample_cycle > port_addr_cycle(1, write_handle
        ) && u_frame_sync.last_sample_cycle + 100 < port_results[1][write_handle].done_cycle,
        "commit over 100 cycles before the 64-line write burst's B");

  // Every line of a burst follows the mask of its handshake
  expect_read  = model.mask_at(PartHigh, cycle_t'(port_addr_cycle(0, read_handle))) != '0;
  expect_write = model.mask_at(PartHigh, cycle_t'(port_addr_cycle(1, write_handle))) != '0;
  count_read   = 0;
  count_write  = 0;
  for (int line = 0; line < 64; line++) begin
    line_present(2, PartEmpty, base + AddrWidth'(64 * line), present);
    count_read += present;
    line_present(2, PartEmpty, base + 40'h1000 + AddrWidth'(64 * line), present);
    count_write += present;
  end
  check(count_read == (expect_read ? 64 : 0), $sformatf(
        "read burst handshaken at %0d, commit at %0d: %0d of 64 lines allocated, expected %0d",
        port_addr_cycle(
            0, read_handle
        ),
        u_frame_sync.last_sample_cycle,
        count_read,
        expect_read ? 64 : 0
        ));
  check(count_write == (expect_write ? 64 : 0), $sformatf(
        "write burst handshaken at %0d, commit at %0d: %0d of 64 lines allocated, expected %0d",
        port_addr_cycle(
            1, write_handle
        ),
        u_frame_sync.last_sample_cycle,
        count_write,
        expect_write ? 64 : 0
        ));
  port_release(0, read_handle);
  port_release(1, write_handle);
endtask

// A stream of single-line reads with handshakes on every cycle around a commit
task automatic epoch_boundary(way_mask_t next, logic [AddrWidth-1:0] base);
  int handles [$];
  int wrong;
  bit present;
  reg_write(RegShadowMask0 + 4 * PartHigh, ApbDataWidth'(next));
  reg_write(RegCommitCtrl, CommitArm);
  for (int line = 0; line < 40; line++) begin
    int handle;
    port_submit(0, 1'b0, line, base + AddrWidth'(64 * line), 0, 5, BurstIncr, PartHigh, handle);
    handles.push_back(handle);
  end
  repeat (14) @(posedge clk);
  u_frame_sync.pulse();
  active_masks[PartHigh] = next;
  void'(model.commit_masks(active_masks, cycle_t'(u_frame_sync.last_sample_cycle)));
  foreach (handles[line]) port_wait(0, handles[line]);
  wait_quiet();
  wrong = 0;
  foreach (handles[line]) begin
    bit expect_alloc;
    expect_alloc = model.mask_at(PartHigh, cycle_t'(port_addr_cycle(0, handles[line]))) != '0;
    line_present(2, PartEmpty, base + AddrWidth'(64 * line), present);
    if (present != expect_alloc) begin
      wrong++;
      $display("ERROR: read handshaken at %0d (commit at %0d) allocated %0d, expected %0d",
               port_addr_cycle(0, handles[line]), u_frame_sync.last_sample_cycle, present,
               expect_alloc);
    end
    port_release(0, handles[line]);
  end
  check(wrong == 0, "reads around a commit allocate by the mask of their handshake cycle");
endtask

// A write-back answered with an error raises the interrupt
task automatic test_wb_error();
  part_masks_t masks;
  logic [AddrWidth-1:0] victim;
  logic [ApbDataWidth-1:0] value;
  logic [1:0] resp;
  logic [2*DataWidth-1:0] data;
  longint start;
  masks = '1;
  masks[PartOne] = 16'h0001;
  commit_masks(masks, 1'b0);
  reg_write(RegIrqStatus, 32'(1) << IrqCommitDoneBit);
  reg_write(RegIrqEnable, 32'(1) << IrqWbErrBit);
  check(irq == 1'b0, "irq low before the error");

  victim = line_address(1, 7, 11000);
  dram.write_error_lines[line_of(victim)] = 1;
  line_write(0, victim, PartOne, random_line(), '1, resp);
  line_read(0, line_address(1, 7, 11001), PartOne, data, resp);
  start = cycle;
  while (irq !== 1'b1 && cycle - start < 3000) @(posedge clk);
  check(irq === 1'b1, "irq rises after a write-back error");
  check(dram.failed_write_log.size() == 1, "exactly one write-back failed");
  reg_read(RegIrqStatus, value);
  check(value[IrqWbErrBit], $sformatf("write-back error status set, status %h", value));
  expect_reg(RegWbErrAddrLo, {victim[31:6], 6'd0}, "WB_ERR_ADDR_LO");
  expect_reg(RegWbErrAddrHi, 32'(victim[39:32]), "WB_ERR_ADDR_HI");
  expect_reg(RegWbErrCount, 32'd1, "WB_ERR_COUNT");
  reg_write(RegIrqStatus, 32'(1) << IrqWbErrBit);
  repeat (3) @(posedge clk);
  check(irq == 1'b0, "irq falls when the status bit is cleared");
  expect_reg(RegWbErrCount, 32'd0, "WB_ERR_COUNT cleared with the status bit");
  expect_reg(RegWbErrAddrLo, 32'd0, "WB_ERR_ADDR_LO cleared with the status bit");
  progress("wb_error: done");
endtask

// Read-hit latency from the AR handshake to the first R beat, unloaded
task automatic test_latency();
  longint worst[2];
  longint best [2];
  masters_timing(0, 100, 0);
  worst = '{0, 0};
  best  = '{1000, 1000};
  for (int p = 0; p < NumPorts; p++) begin
    for (int trial = 0; trial < 4; trial++) begin
      logic [AddrWidth-1:0] address;
      logic [1:0] resp;
      int handle;
      address = line_address((p + trial) % NumSlices, trial, 12000 + p);
      line_write(p, address, PartAll, random_line(), '1, resp);
      for (int length = 0; length < 2; length++) begin
        longint latency;
        wait_quiet();
        port_submit(p, 1'b0, p, address + (length == 0 ? 40'h20 : 40'h0), length, 5, BurstIncr,
                    PartAll, handle);
        port_wait(p, handle);
        latency = port_first_cycle(p, handle) - port_addr_cycle(p, handle);
        port_release(p, handle);
        if (latency > worst[length]) worst[length] = latency;
        if (latency < best[length]) best[length] = latency;
      end
    end
  end
  $display("latency: 32-byte read hit %0d to %0d cycles, 64-byte read hit %0d to %0d cycles",
           best[0], worst[0], best[1], worst[1]);
  check(worst[0] <= 14, $sformatf("32-byte read hit latency %0d within 14 cycles", worst[0]));
  check(worst[1] <= 14, $sformatf("64-byte read hit latency %0d within 14 cycles", worst[1]));
endtask

// Hits on a prewarmed set of lines from one port, single beats, reads and whole-granule writes
task automatic hit_stream(int port, int count, logic [AddrWidth-1:0] lines[$]);
  for (int n = 0; n < count; n++) begin
    int handle;
    logic [AddrWidth-1:0] address;
    address = lines[$urandom_range(lines.size()-1)] + ($urandom_range(1) ? 40'h20 : 40'h0);
    handle = port_request(
        port,
        $urandom_range(
            1
        ),
        $urandom_range(
            255
        ),
        address,
        0,
        5,
        BurstIncr,
        PartAll,
        1'b0,
        '0,
        '0,
        1'b0
    );
    while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// Line lookups per cycle with uniform random single-beat hits on all ports
task automatic test_throughput();
  logic [AddrWidth-1:0] lines[$];
  logic [AddrWidth-1:0] share[NumPorts][$];
  int count;
  int unsigned reads_before;
  longint lines_start;
  longint cycle_start;
  real rate;
  if (!$value$plusargs("txns=%d", count)) count = 3000;

  // Prewarm half of every set
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int set = 0; set < SetsPerSlice; set++) begin
      for (int tag = 0; tag < NumWays / 2; tag++) begin
        lines.push_back(line_address(slice, set, 16 + tag));
        share[lines.size()%NumPorts].push_back(line_address(slice, set, 16 + tag));
      end
    end
  end
  masters_timing(0, 100, 0);
  fork
    prewarm(0, share[0]);
    prewarm(1, share[1]);
    prewarm(2, share[2]);
    prewarm(3, share[3]);
  join
  wait_quiet();
  progress("throughput: prewarmed");

  // Measure in a window after the queues have filled
  reads_before = dram_ar_total;
  fork
    hit_stream(0, count, lines);
    hit_stream(1, count, lines);
    hit_stream(2, count, lines);
    hit_stream(3, count, lines);
    begin
      repeat (300) @(posedge clk);
      lines_start = lines_done();
      cycle_start = cycle;
      repeat (count / 2) @(posedge clk);
      rate = real'(lines_done() - lines_start) / real'(cycle - cycle_start);
    end
  join
  $display("throughput: %0.3f line lookups per cycle over %0d cycles (target 3.6)", rate,
           count / 2);
  check(dram_ar_total == reads_before, $sformatf(
        "every access of the measurement hit, %0d DRAM reads", dram_ar_total - reads_before));
  check(rate >= 3.6, $sformatf("%0.3f line lookups per cycle, at least 3.6", rate));
endtask

// Write every line of a list from one port
task automatic prewarm(int port, logic [AddrWidth-1:0] lines[$]);
  foreach (lines[index]) begin
    int handle;
    handle = port_request(port, 1'b1, index % 16, lines[index], 1, 5, BurstIncr, PartAll, 1'b0, '0,
                          '0, 1'b0);
    while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// Read stream over a fully dirty cache: every miss evicts a dirty line
task automatic test_dirty_stream();
  logic [AddrWidth-1:0] dirty[NumPorts][$];
  logic [AddrWidth-1:0] fresh[NumPorts][$];
  int unsigned writes_before;
  longint start;
  longint span;
  int total;
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int set = 0; set < SetsPerSlice; set++) begin
      for (int tag = 0; tag < NumWays; tag++) begin
        dirty[tag%NumPorts].push_back(line_address(slice, set, 256 + tag));
        fresh[tag%NumPorts].push_back(line_address(slice, set, 512 + tag));
      end
    end
  end
  masters_timing(0, 100, 0);
  fork
    prewarm(0, dirty[0]);
    prewarm(1, dirty[1]);
    prewarm(2, dirty[2]);
    prewarm(3, dirty[3]);
  join
  wait_quiet();
  progress("dirty_stream: every way dirty");
  writes_before = dram_aw_total;
  start = cycle;
  fork
    read_stream(0, fresh[0]);
    read_stream(1, fresh[1]);
    read_stream(2, fresh[2]);
    read_stream(3, fresh[3]);
  join
  span  = cycle - start;
  total = fresh[0].size() + fresh[1].size() + fresh[2].size() + fresh[3].size();
  wait_quiet();
  $display("dirty_stream: %0d line reads in %0d cycles, %0.3f lines per cycle, %0d write-backs",
           total, span, real'(total) / real'(span), dram_aw_total - writes_before);
  check(dram_aw_total - writes_before > 0, "the read stream caused write-backs");
endtask

// Read every line of a list from one port, many in flight
task automatic read_stream(int port, logic [AddrWidth-1:0] lines[$]);
  foreach (lines[index]) begin
    int handle;
    handle = port_request(port, 1'b0, index % 64, lines[index], 1, 5, BurstIncr, PartAll, 1'b0, '0,
                          '0, 1'b0);
    while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// A WRAP burst that wraps back into the line it started in makes two line requests there, the
// part before the wrap first. A reader of that line sees none of the burst's bytes to it, the
// first part alone, or all of them. Both directions are tried.
task automatic test_wrap_atomic();
  int torn;
  int reads;
  int first_part;
  torn = 0;
  reads = 0;
  first_part = 0;
  for (int trial = 0; trial < 16; trial++) begin
    logic [AddrWidth-1:0] pair;
    logic [7:0] fill;
    logic [2*DataWidth-1:0] data;
    logic [1:0] resp;
    int handle;
    bit busy;
    pair = line_address(trial % NumSlices, 9, 14000 + 4 * trial);
    pair[6] = 1'b0;
    fill = 8'h80 + 8'(trial);
    line_write(1, pair, PartAll, '0, '1, resp);
    wait_quiet();

    // Slow WRAP write of 16-byte beats from offset 0x30, wrapping at 128 bytes
    g_port[0].u_master.cfg_w_gap_pct = 100;
    g_port[0].u_master.cfg_gap_max = 12;
    handle = port_fill_write(0, 3, pair + 40'h30, 7, 4, BurstWrap, PartAll, fill);
    busy = 1'b1;
    fork
      begin
        port_wait(0, handle);
        busy = 1'b0;
      end
      while (busy) begin
        int count;
        line_read(1, pair, PartAll, data, resp);
        count = 0;
        for (int index = 0; index < LineBytes; index++) count += (data[index*8+:8] == fill);
        reads++;
        if (count == 16 && data[511:384] == {16{fill}}) begin
          first_part++;
        end else if (count != 0 && count != LineBytes) begin
          torn++;
          $display("ERROR: WRAP write to %h: a line read saw %0d of its 64 bytes", pair, count);
        end
      end
    join
    port_release(0, handle);
    g_port[0].u_master.cfg_w_gap_pct = 0;
    g_port[0].u_master.cfg_gap_max   = 4;
    wait_quiet();
  end
  $display(
      "wrap_atomic: %0d line reads during WRAP writes, %0d saw the part before the wrap alone, %0d torn otherwise",
      reads, first_part, torn);
  check(torn == 0, $sformatf(
        "every line read sees none, the first part or all of a WRAP write's line, %0d did not", torn
        ));

  // Read side: WRAP reads of a line that another port keeps rewriting whole
  begin
    int errors_before;
    logic [AddrWidth-1:0] pair;
    bit busy;
    int handles[$];
    errors_before = int'(model.errors);
    pair = line_address(1, 10, 15000);
    pair[6] = 1'b0;
    busy = 1'b1;
    fork
      begin
        for (int trial = 0; trial < 64; trial++) begin
          handles.push_back(port_request(0, 1'b0, trial % 4, pair + 40'h30, 7, 4, BurstWrap, PartAll
                            ));
          repeat ($urandom_range(6, 1)) @(posedge clk);
        end
        foreach (handles[index]) begin
          port_wait(0, handles[index]);
          port_release(0, handles[index]);
        end
        busy = 1'b0;
      end
      for (int round = 0; busy; round++) begin
        int handle;
        handle = port_fill_write(1, 5, pair, 1, 5, BurstIncr, PartAll, 8'(round));
        port_wait(1, handle);
        port_release(1, handle);
      end
    join
    $display("wrap_atomic: 64 WRAP reads against whole-line writes, %0d model errors",
             int'(model.errors) - errors_before);
    check(int'(model.errors) == errors_before, "every WRAP read sees one write per line");
  end
  progress("wrap_atomic: done");
endtask

// DRAM errors: a failed fill answers SLVERR to its reads and writes and installs nothing
task automatic test_dram_errors();
  logic [AddrWidth-1:0] address;
  logic [2*DataWidth-1:0] data;
  line_data_t old_line;
  logic [1:0] resp;
  logic [AddrWidth-1:0] base[NumPorts];
  logic [AddrWidth-1:0] span[NumPorts];
  lnd_mem_cfg cfg;

  // A read whose fill fails, then a read that succeeds
  address = line_address(2, 11, 16000);
  dram.read_error_lines[line_of(address)] = 1;
  line_read(0, address, PartAll, data, resp);
  check(resp == RespSlvErr, $sformatf("read of a failed fill answers SLVERR, got %0d", resp));
  line_read(1, address, PartAll, data, resp);
  check(resp == RespOkay && data == dram.read_line(line_of(address)),
        "the next read fetches the line again and returns DRAM");

  // A write merged into a failed fill answers SLVERR and is not applied
  address = line_address(3, 12, 16001);
  old_line = dram.read_line(line_of(address));
  dram.read_error_lines[line_of(address)] = 1;
  line_write(0, address, PartAll, ~old_line, {32'h0, 32'hFFFF_FFFF}, resp);
  check(resp == RespSlvErr, $sformatf("write into a failed fill answers SLVERR, got %0d", resp));
  line_read(1, address, PartAll, data, resp);
  check(resp == RespOkay && data == old_line, "the failed write left the line as DRAM holds it");
  wait_quiet();

  // A read of the line at a sweep of offsets after a write whose fill fails
  memory_latency(100, 100);
  for (int offset = 0; offset < 240; offset += 15) begin
    logic [2*DataWidth-1:0] written;
    int write_handle;
    int read_handle;
    int applied;
    address = line_address(offset % NumSlices, 13, 16100 + offset);
    old_line = dram.read_line(line_of(address));
    written = ~old_line;
    dram.read_error_lines[line_of(address)] = 1;
    write_handle = port_request(0, 1'b1, 1, address, 1, 5, BurstIncr, PartAll, 1'b1, written,
                                {32'hFFFF_FFFF, 32'h0});
    repeat (offset) @(posedge clk);
    read_handle = port_request(1, 1'b0, 2, address, 1, 5, BurstIncr, PartAll);
    port_wait(0, write_handle);
    port_wait(1, read_handle);
    applied = 0;
    for (int index = 32; index < LineBytes; index++) begin
      applied += port_results[1][read_handle].data[index*8+:8] == written[index*8+:8];
    end
    check(port_results[0][write_handle].resp == RespSlvErr, $sformatf(
          "write into a failed fill answers SLVERR (read offset %0d)", offset));
    check(port_results[1][read_handle].resp != RespOkay || applied == 0, $sformatf(
          "read %0d cycles after a write whose fill failed sees none of it, saw %0d bytes (RRESP %0d)",
          offset,
          applied,
          port_results[1][read_handle].resp
          ));
    port_release(0, write_handle);
    port_release(1, read_handle);
    wait_quiet();
  end
  memory_latency(60, 200);

  // Random traffic with random read and write errors from every memory. The B of a burst is
  // SLVERR when any of its lines failed, so its other lines may have landed.
  model.error_writes_may_land = 1'b1;
  for (int s = 0; s < NumSlices; s++) begin
    cfg = mem_cfg(s);
    cfg.read_error_permille = 20;
    cfg.write_error_permille = 20;
  end
  random_windows(base, span);
  traffic_all(200, base, span);
  for (int s = 0; s < NumSlices; s++) begin
    cfg = mem_cfg(s);
    cfg.read_error_permille = 0;
    cfg.write_error_permille = 0;
  end
  wait_quiet();
  model.error_writes_may_land = 1'b0;
  $display("dram_errors: %0d write-backs failed", dram.failed_write_log.size());
  progress("dram_errors: done");
endtask

// Write-backs go out while every fill is held back at the memory side
task automatic test_wb_no_wait();
  logic [AddrWidth-1:0] dirty[$];
  int unsigned writes_before;
  int unsigned reads_before;
  int handles[$];
  lnd_mem_cfg cfg;
  for (int set = 0; set < SetsPerSlice; set++) begin
    for (int tag = 0; tag < NumWays; tag++) dirty.push_back(line_address(0, set, 600 + tag));
  end
  prewarm(0, dirty);
  wait_quiet();

  // Hold ARREADY low on slice 0, then miss in every set of it
  cfg = mem_cfg(0);
  cfg.ar_stall_permille = 1000;
  writes_before = dram_aw_total;
  reads_before = dram_ar_total;
  for (int set = 0; set < SetsPerSlice; set++) begin
    handles.push_back(port_request(
                      1, 1'b0, set % 16, line_address(0, set, 700), 1, 5, BurstIncr, PartAll));
  end
  repeat (600) @(posedge clk);
  $display("wb_no_wait: %0d write-backs and %0d fills while fills were held",
           dram_aw_total - writes_before, dram_ar_total - reads_before);
  check(dram_ar_total == reads_before, "no fill passed the held ARREADY");
  check(dram_aw_total - writes_before >= SetsPerSlice / 2, $sformatf(
        "write-backs of the victims went out while fills waited, %0d", dram_aw_total - writes_before
        ));
  cfg.ar_stall_permille = 0;
  foreach (handles[index]) begin
    port_wait(1, handles[index]);
    port_release(1, handles[index]);
  end
  progress("wb_no_wait: done");
endtask

// Test dispatch
task automatic run_test(string name);
  case (name)
    "random": test_random(1'b0);
    "random_init": begin
      check_reset_values(1'b1);
      test_random(1'b1);
    end
    "random_parts": test_random(1'b1);
    "raw_ports": test_raw_ports();
    "same_id": test_same_id();
    "reset_mid": test_reset_mid();
    "first_cycle": test_first_cycle();
    "masks": test_masks();
    "evict_race": test_evict_race();
    "review3": test_review3();
    "regs": test_regs();
    "wb_no_wait": test_wb_no_wait();
    "dram_errors": test_dram_errors();
    "epoch": test_epoch();
    "wrap_atomic": test_wrap_atomic();
    "commit_traffic": test_commit_traffic();
    "wb_error": test_wb_error();
    "latency": test_latency();
    "throughput": test_throughput();
    "dirty_stream": test_dirty_stream();
    default: begin
      bit found;
      run_maint_test(name, found);
      if (!found) run_stash_test(name, found);
      if (!found) check(0, $sformatf("unknown test %s", name));
    end
  endcase
endtask
