// Read-out tests

// Issue bound of a port request under load, and the read hit latency it adds to
localparam longint ReadoutHitLatency = 14;
localparam longint ReadoutIssueBound = 44;
localparam longint ReadoutBound = ReadoutHitLatency + ReadoutIssueBound;

// Partitions: the flushed one in ways 0-14, the read one in way 15
localparam way_mask_t ReadoutFlushedWays = 16'h7FFF;
localparam way_mask_t ReadoutReadWays = 16'h8000;

// The set port 3 reads, the filled sets (one in 64, the read set among them), and traffic. Below
// 1,024 sets only the read set is filled, so that the sets ports 0-2 read hold no dirty lines,
// as nearly all of them do not at 1,024 sets.
localparam int ReadoutProbeSet = SetsPerSlice / 2;
localparam int ReadoutStride = SetsPerSlice >= 1024 ? SetsPerSlice / 16 : SetsPerSlice;
localparam int ReadoutDirtyWays = 15;
localparam int ReadoutReadTag = 100;
localparam int ReadoutDirtyTag = 1000;
localparam int ReadoutOutstanding = 48;
localparam int ReadoutLatency = 60;
localparam int ReadoutBefore = 2000;
localparam int ReadoutMinReads = 8;
localparam int ReadoutPrinted = 12;

// Timing of one read of port 3
typedef struct {
  longint addr_cycle;
  longint latency;
  int     slice;
} readout_read_t;

readout_read_t readout_reads[$];

// Single-beat reads of one line of each slice in turn from port 3, one at a time, while the
// flag is set
task automatic readout_probe_reads(line_addr_t lines[NumSlices]);
  int count;
  count = 0;
  while (maint_running) begin
    readout_read_t read;
    logic [AddrWidth-1:0] address;
    int handle;
    read.slice = count % NumSlices;
    address = maint_addr(lines[read.slice]) + ($urandom_range(1) ? 40'h20 : 40'h0);
    handle = port_request(3, 1'b0, $urandom_range(255), address, 0, 5, BurstIncr, MaintOther);
    port_wait(3, handle);
    read.addr_cycle = port_addr_cycle(3, handle);
    read.latency = port_first_cycle(3, handle) - read.addr_cycle;
    check(port_results[3][handle].resp == RespOkay, $sformatf(
          "port 3 read of slice %0d at cycle %0d answered OKAY", read.slice, read.addr_cycle));
    port_release(3, handle);
    readout_reads.push_back(read);
    count++;
  end
endtask

// Worst and mean AR-to-first-R of port 3's reads whose AR handshake falls inside a flush, or
// outside every flush and before the last; check each against the bound
function automatic void readout_judge(string what, longint accepts[$], longint dones[$], bit during,
                                      output int count, output longint worst, output real mean);
  longint total;
  int over;
  count = 0;
  worst = 0;
  total = 0;
  over  = 0;
  foreach (readout_reads[index]) begin
    bit in_flush;
    in_flush = 1'b0;
    foreach (accepts[round]) begin
      if (readout_reads[index].addr_cycle >= accepts[round] &&
          readout_reads[index].addr_cycle <= dones[round])
        in_flush = 1'b1;
    end
    if (in_flush != during || readout_reads[index].addr_cycle > dones[dones.size()-1]) continue;
    count++;
    total += readout_reads[index].latency;
    if (readout_reads[index].latency > worst) worst = readout_reads[index].latency;
    if (readout_reads[index].latency > ReadoutBound) begin
      if (over < ReadoutPrinted) begin
        $display(
            "ERROR: readout_bound: %s: read of slice %0d, AR at cycle %0d, first R after %0d cycles",
            what, readout_reads[index].slice, readout_reads[index].addr_cycle,
            readout_reads[index].latency);
      end
      over++;
    end
  end
  mean = count > 0 ? real'(total) / real'(count) : 0.0;
  check(count >= ReadoutMinReads, $sformatf(
        "readout_bound: %0d port 3 reads %s, at least %0d", count, what, ReadoutMinReads));
  check(over == 0, $sformatf(
        "readout_bound: %0d of %0d port 3 reads %s over %0d cycles from AR to first R, worst %0d",
        over,
        count,
        what,
        ReadoutBound,
        worst
        ));
endfunction

// Lines that ports 0-2 have read
function automatic longint readout_other_lines();
  return g_port[0].u_master.lines_done + g_port[1].u_master.lines_done +
      g_port[2].u_master.lines_done;
endfunction

// One round: fill the flushed partition's ways again, run the traffic alone for a while, then
// flush the partition under it until MAINT_DONE, and check that every dirty line reached DRAM
task automatic readout_round(int round, int before_cycles, line_addr_t bank_lines[$],
                             line_addr_t probe_lines[NumSlices], output longint accept,
                             output longint done, output longint other_before,
                             output longint before_span, output longint other_during);
  line_addr_t dirty_set[$];
  int dirty_parts[$];
  bit dirty_writes[$];
  line_addr_t found[$];
  int unsigned writes_before[$];
  longint other_start;
  longint other_accept;
  longint span_start;
  int lost;

  // Stash lines of the flushed partition in ways 0-14 of the filled sets
  for (int set = ReadoutProbeSet % ReadoutStride; set < SetsPerSlice; set += ReadoutStride) begin
    maint_add_lines(dirty_set, dirty_parts, dirty_writes, set, ReadoutDirtyTag + round * NumWays,
                    MaintPart | MaintStash, ReadoutDirtyWays, ReadoutDirtyWays);
  end
  maint_issue(dirty_set, dirty_parts, dirty_writes);
  found = u_cache_probe.dirty_lines(MaintPart);
  check(found.size() == dirty_set.size(), $sformatf(
        "readout_bound: round %0d: all %0d lines of the flushed partition dirty, %0d are",
        round,
        dirty_set.size(),
        found.size()
        ));
  foreach (dirty_set[index]) writes_before.push_back(dram.writes_of(dirty_set[index]));

  // Traffic alone, then the flush under it until MAINT_DONE
  maint_running = 1'b1;
  fork
    maint_read_stream(0, bank_lines);
    maint_read_stream(1, bank_lines);
    maint_read_stream(2, bank_lines);
    readout_probe_reads(probe_lines);
    begin
      repeat (300) @(posedge clk);
      other_start = readout_other_lines();
      span_start  = cycle;
      repeat (before_cycles) @(posedge clk);
      maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
      other_accept = readout_other_lines();
      before_span  = cycle - span_start;
      maint_wait_irq(400000, done);
      other_during  = readout_other_lines() - other_accept;
      other_before  = other_accept - other_start;
      maint_running = 1'b0;
    end
  join
  maint_expect_status(MaintIrqDone, MaintIrqErr, $sformatf("readout_bound: round %0d flush", round
                      ));

  // Every dirty line left the cache with its data in DRAM
  wait_quiet();
  check(u_cache_probe.owned_count(MaintPart) == 0, $sformatf(
        "readout_bound: round %0d: the flush left %0d lines of partition %0d",
        round,
        u_cache_probe.owned_count(
            MaintPart
        ),
        MaintPart
        ));
  lost = 0;
  foreach (dirty_set[index]) begin
    if (dram.writes_of(
            dirty_set[index]
        ) == writes_before[index] || maint_dram_mismatch(
            dirty_set[index]
        ) != 0) begin
      if (lost < ReadoutPrinted) begin
        $display("ERROR: readout_bound: round %0d: dirty line %h not in DRAM with its data", round,
                 dirty_set[index]);
      end
      lost++;
    end
  end
  check(lost == 0, $sformatf(
        "readout_bound: round %0d: %0d of %0d dirty lines reached DRAM",
        round,
        dirty_set.size() - lost,
        dirty_set.size()
        ));
  progress($sformatf("readout_bound: round %0d: flush of %0d cycles done", round, done - accept));
endtask

// Flushes of 15 dirty ways in one set in every few of every slice, while ports 0-2 keep data
// array bank 0 busy with read hits and port 3 reads a line of another partition in a flushed
// set of bank 0, one read at a time. The flush is repeated, so that port 3 meets the read-out
// of its set in several rounds. Every read of port 3 before and during the flushes must return
// its first beat within the hit latency plus the issue bound, and every dirty line must reach
// DRAM.
task automatic test_readout_bound();
  part_masks_t masks;
  line_addr_t read_set[$];
  int read_parts[$];
  bit read_writes[$];
  line_addr_t bank_lines[$];
  line_addr_t probe_lines[NumSlices];
  int unsigned reads_before;
  int errors_before;
  int rounds;
  int misplaced;
  longint accepts[$];
  longint dones[$];
  longint flush_total;
  longint flush_worst;
  longint other_before;
  longint other_during;
  longint before_span;
  longint before_lines;
  longint before_cycles;
  longint during_lines;
  int before_count;
  int during_count;
  longint before_worst;
  longint during_worst;
  real before_mean;
  real during_mean;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = SetsPerSlice >= 256 ? 4 : 8;

  // Masks committed by the commit command, memory without backpressure
  masks = '1;
  masks[MaintPart] = ReadoutFlushedWays;
  masks[MaintOther] = ReadoutReadWays;
  maint_begin(masks);
  masters_timing(0, 100, 0);
  memory_latency(ReadoutLatency, ReadoutLatency);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_max_rd = ReadoutOutstanding)
  end

  // One read miss of the other partition in every set takes way 15
  for (int set = 0; set < SetsPerSlice; set++) begin
    maint_add_lines(read_set, read_parts, read_writes, set, ReadoutReadTag, MaintOther, 1, 0);
  end
  maint_issue(read_set, read_parts, read_writes);
  misplaced = 0;
  foreach (read_set[index]) begin
    if (u_cache_probe.line_way(read_set[index]) != 15) misplaced++;
  end
  check(misplaced == 0 && u_cache_probe.owned_count(MaintOther) == read_set.size(), $sformatf(
        "readout_bound: %0d read lines in way 15, %0d elsewhere",
        read_set.size() - misplaced,
        misplaced
        ));

  // Bank 0 lines for ports 0-2 and the probed set's line of each slice for port 3
  for (int slice = 0; slice < NumSlices; slice++) begin
    probe_lines[slice] = line_of(line_address(slice, ReadoutProbeSet, ReadoutReadTag));
    for (int set = 0; set < SetsPerSlice; set += DataBanks) begin
      if (set == ReadoutProbeSet) continue;
      bank_lines.push_back(line_of(line_address(slice, set, ReadoutReadTag)));
    end
  end
  $display(
      "readout_bound: %0d sets, %0d rounds, each with %0d dirty lines of partition %0d in ways 0-14 of one set in %0d, port 3 on set %0d, ports 0-2 on %0d lines of bank 0 with %0d reads outstanding, memory latency %0d",
      NumSlices * SetsPerSlice, rounds,
      NumSlices * (SetsPerSlice / ReadoutStride) * ReadoutDirtyWays, MaintPart, ReadoutStride,
      ReadoutProbeSet, bank_lines.size(), ReadoutOutstanding, ReadoutLatency);

  // Rounds, the first with a longer stretch of traffic alone
  readout_reads.delete();
  reads_before  = dram_ar_total;
  errors_before = model.errors;
  flush_total   = 0;
  flush_worst   = 0;
  before_lines  = 0;
  before_cycles = 0;
  during_lines  = 0;
  for (int round = 0; round < rounds; round++) begin
    longint accept;
    longint done;
    int stretch;
    stretch = round == 0 ? ReadoutBefore : ReadoutBefore / 8;
    readout_round(round, stretch, bank_lines, probe_lines, accept, done, other_before, before_span,
                  other_during);
    accepts.push_back(accept);
    dones.push_back(done);
    flush_total += done - accept;
    if (done - accept > flush_worst) flush_worst = done - accept;
    before_lines += other_before;
    before_cycles += before_span;
    during_lines += other_during;
  end

  // Port 3 figures and bound
  readout_judge("before the flushes", accepts, dones, 1'b0, before_count, before_worst,
                before_mean);
  readout_judge("during the flushes", accepts, dones, 1'b1, during_count, during_worst,
                during_mean);
  $display(
      "readout_bound: port 3 AR to first R before the flushes: %0d reads, worst %0d, mean %0.1f cycles; during the flushes: %0d reads, worst %0d, mean %0.1f cycles (bound %0d)",
      before_count, before_worst, before_mean, during_count, during_worst, during_mean,
      ReadoutBound);
  $display(
      "readout_bound: flushes of %0d cycles on average, at most %0d; ports 0-2 read %0.3f lines per cycle before them (%0d lines) and %0.3f during them (%0d lines)",
      flush_total / rounds, flush_worst, real'(before_lines) / real'(before_cycles), before_lines,
      real'(during_lines) / real'(flush_total), during_lines);
  check(dram_ar_total == reads_before, $sformatf(
        "readout_bound: every read hit, %0d DRAM reads", dram_ar_total - reads_before));
  check(model.errors == errors_before, "readout_bound: every read matched the reference model");
  progress("readout_bound: done");
endtask

// Test dispatch; found is set if the name is one of these tests
task automatic run_readout_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "readout_bound": test_readout_bound();
    default: found = 1'b0;
  endcase
endtask
