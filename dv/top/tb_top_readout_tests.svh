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

// Meets: sets whose dirty lines a command reads out, one in the busy bank 0 and one in bank 1
localparam int MeetBusySet = SetsPerSlice / 2;
localparam int MeetQuietSet = SetsPerSlice / 2 - 3;
localparam int MeetTag = 2000;
localparam int MeetRounds = 6;
localparam int MeetKinds = 5;
localparam int MeetRead = 0;
localparam int MeetConsume = 1;
localparam int MeetWhole = 2;
localparam int MeetPartial = 3;
localparam int MeetAround = 4;

// Kind of each request of walk_log, by index
int meet_kinds[$];

// Lines dirty when the command was taken, and those whose write-back has since sent its address
bit meet_armed = 1'b0;
bit meet_dirty[line_addr_t];
bit meet_written[line_addr_t];

always @(posedge clk) begin
  if (meet_armed) begin
    for (int s = 0; s < NumSlices; s++) begin
      if (m_axi_awvalid[s] && m_axi_awready[s]) meet_written[line_of(m_axi_awaddr[s])] = 1'b1;
    end
  end
end

// A line of the round, most often one that the command has cleaned or removed and not yet
// written back, so that the request meets it while its data waits in the data array
function automatic line_addr_t meet_pick();
  line_addr_t waiting[$];
  if (meet_armed && $urandom_range(99) < 70) begin
    foreach (meet_dirty[line]) begin
      if (!u_cache_probe.line_dirty(line) && !meet_written.exists(line)) waiting.push_back(line);
    end
    if (waiting.size() > 0) return waiting[$urandom_range(waiting.size()-1)];
  end
  return walk_lines[$urandom_range(walk_lines.size()-1)];
endfunction

function automatic string meet_kind_name(int kind);
  /* verilator no_inline_task */
  case (kind)
    MeetRead: return "reads";
    MeetConsume: return "consume-once reads";
    MeetWhole: return "whole-line writes";
    MeetPartial: return "partial writes";
    default: return "write-around writes";
  endcase
endfunction

// Requests of every kind on the dirty lines from one port while the flag is set, logged for the
// DRAM check of the walk tests
task automatic meet_stream(int port);
  while (walk_running) begin
    walk_req_t request;
    int kind;
    int part;
    int len;
    logic [AddrWidth-1:0] address;
    request.port = port;
    request.line = meet_pick();
    request.data = random_line();
    request.strb = '1;
    request.consume = 1'b0;
    kind = $urandom_range(MeetKinds - 1);
    request.write = kind >= MeetWhole;
    part = kind == MeetAround ? MaintEmpty : MaintPart;
    address = maint_addr(request.line);
    len = 1;
    case (kind)
      MeetConsume: begin
        request.consume = 1'b1;
        part |= WalkConsume;
      end
      MeetWhole: if ($urandom_range(1)) part |= MaintStash;
      MeetPartial: begin
        request.strb = {$urandom(), $urandom()};
        if (request.strb == '0 || request.strb == '1) request.strb[0] = ~request.strb[0];
      end
      MeetAround: begin
        if ($urandom_range(1)) request.strb = {$urandom(), $urandom()};
        if (request.strb == '0) request.strb[0] = 1'b1;
      end
      default:   ;
    endcase
    if (!request.write && $urandom_range(1)) begin
      len = 0;
      address += $urandom_range(1) ? 40'h20 : 40'h0;
    end
    request.seq = port_request(
        port,
        request.write,
        $urandom_range(
            15
        ),
        address,
        len,
        5,
        BurstIncr,
        part,
        request.write,
        request.data,
        request.strb,
        1'b1
    );
    walk_log.push_back(request);
    meet_kinds.push_back(kind);
    while (port_backlog[port] + port_reqs[port].size() > WalkBacklog) @(posedge clk);
    repeat ($urandom_range(2)) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// First cycle at or after a command's acceptance in which a line stopped being dirty in the
// cache, by the command or a request; -1 if it never did
function automatic longint meet_handover(line_addr_t line, longint from);
  longint cleaned;
  longint removed;
  cleaned = u_cache_probe.first_clean(line, from);
  removed = u_cache_probe.first_removal(line, from);
  if (cleaned < 0) return removed;
  if (removed < 0) return cleaned;
  return cleaned < removed ? cleaned : removed;
endfunction

// First write-back address handshake of a line at or after a cycle, or -1
function automatic longint meet_write_back(line_addr_t line, longint from);
  longint first;
  first = -1;
  foreach (maint_wb_log[index]) begin
    if (maint_wb_log[index].line != line || maint_wb_log[index].aw < from) continue;
    if (first < 0 || maint_wb_log[index].aw < first) first = maint_wb_log[index].aw;
  end
  return first;
endfunction

// One command under meets. Ports 0 and 1 keep bank 0 busy with read hits of another partition,
// and ports 2 and 3 send requests of every kind to the dirty lines of a bank 0 set and a bank 1
// set while the command reads them out. Returns the requests that met a line between its
// hand-over and its write-back.
task automatic meet_round(string what, logic [1:0] op, int tag, output int met_total);
  line_addr_t setup_lines[$];
  int setup_parts[$];
  bit setup_writes[$];
  line_addr_t bank_lines[$];
  line_addr_t found[$];
  longint handover[$];
  int met[MeetKinds];
  int sent[MeetKinds];
  bit gone[line_addr_t];
  bit touched[line_addr_t];
  bit consumed[line_addr_t];
  longint accept;
  longint done;
  int dirty;
  int skipped;
  int stale;
  int wrong;
  int stray;
  walk_lines.delete();
  walk_kind.delete();
  walk_consumable.delete();
  walk_start_data.delete();
  walk_start_known.delete();
  walk_log.delete();
  meet_kinds.delete();
  walk_messages = 0;

  // Dirty lines of the flushed partition in ways 0-14 of both sets
  walk_add(MeetBusySet, tag, ReadoutDirtyWays, WalkOwn, ReadoutDirtyWays);
  walk_add(MeetQuietSet, tag, ReadoutDirtyWays, WalkOwn, ReadoutDirtyWays);
  foreach (walk_lines[index]) begin
    setup_lines.push_back(walk_lines[index]);
    setup_parts.push_back(MaintPart | MaintStash);
    setup_writes.push_back(1'b1);
  end
  maint_issue(setup_lines, setup_parts, setup_writes);
  found = u_cache_probe.dirty_lines(MaintPart);
  check(found.size() == walk_lines.size(), $sformatf(
        "%s: all %0d lines of the flushed partition dirty before the command, %0d are",
        what,
        walk_lines.size(),
        found.size()
        ));
  foreach (walk_lines[index]) begin
    line_data_t data;
    line_strb_t known;
    model.settled_line(walk_lines[index], data, known);
    walk_start_data.push_back(data);
    walk_start_known.push_back(known);
    u_cache_probe.watch_line(walk_lines[index]);
  end

  // The DRAM comparison must find every dirty line not yet written back
  stray = 0;
  foreach (walk_lines[index]) if (walk_dram_wrong(index, cycle) == 0) stray++;
  check(stray == 0, $sformatf("%s: %0d dirty lines match DRAM before the command", what, stray));

  // Bank 0 hit lines of the other partition outside the busy set
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int set = 0; set < SetsPerSlice; set += DataBanks) begin
      if (set != MeetBusySet)
        bank_lines.push_back(line_of(line_address(slice, set, ReadoutReadTag)));
    end
  end

  // Command under the traffic
  maint_wb_log.delete();
  maint_wb_logging = 1'b1;
  maint_running = 1'b1;
  walk_running = 1'b1;
  fork
    maint_read_stream(0, bank_lines);
    maint_read_stream(1, bank_lines);
    meet_stream(2);
    meet_stream(3);
    begin
      repeat ($urandom_range(60, 10)) @(posedge clk);
      meet_dirty.delete();
      meet_written.delete();
      maint_start(maint_word(op, 1'b0, MaintPart), accept);
      foreach (walk_lines[index]) begin
        if (u_cache_probe.line_dirty(walk_lines[index])) meet_dirty[walk_lines[index]] = 1'b1;
      end
      meet_armed = 1'b1;
      maint_wait_irq(100000, done);
      meet_armed = 1'b0;
      repeat ($urandom_range(60)) @(posedge clk);
      maint_running = 1'b0;
      walk_running  = 1'b0;
    end
  join
  maint_expect_status(MaintIrqDone, MaintIrqErr, what);
  wait_quiet();
  maint_wb_logging = 1'b0;

  // Requests whose address handshake fell between a line's hand-over and its write-back
  met = '{default: 0};
  sent = '{default: 0};
  foreach (walk_lines[index]) begin
    walk_state_t then;
    then = walk_state_at(walk_lines[index], accept);
    handover.push_back(then.cached && then.dirty ? meet_handover(walk_lines[index], accept) : -1);
  end
  foreach (walk_log[request]) begin
    longint issued;
    longint finished;
    walk_times(walk_log[request], issued, finished);
    sent[meet_kinds[request]]++;
    foreach (walk_lines[index]) begin
      longint written;
      if (walk_lines[index] != walk_log[request].line || handover[index] < 0) continue;
      written = meet_write_back(walk_lines[index], handover[index]);
      if (issued >= handover[index] && written >= 0 && issued <= written) begin
        met[meet_kinds[request]]++;
      end
    end
  end
  met_total = 0;
  for (int kind = 0; kind < MeetKinds; kind++) begin
    $display("%s: %0d %s, %0d of them between a line's hand-over and its write-back", what,
             sent[kind], meet_kind_name(kind), met[kind]);
    met_total += met[kind];
  end

  // Every line dirty at the command is in DRAM with its data then or newer, unless a
  // consume-once read that may have been ordered ahead of the command dropped it. Lines no
  // request touched since are clean, or gone after an invalidating command.
  walk_touched(accept, touched, consumed);
  dirty   = 0;
  skipped = 0;
  stale   = 0;
  wrong   = 0;
  foreach (walk_lines[index]) begin
    walk_state_t then;
    walk_state_t now;
    bit dropped;
    string fault;
    then  = walk_state_at(walk_lines[index], accept);
    now   = walk_state_at(walk_lines[index], cycle);
    fault = "";
    if (!then.cached || !then.dirty) continue;
    dirty++;
    dropped = 1'b0;
    foreach (walk_log[request]) begin
      longint issued;
      longint finished;
      walk_times(walk_log[request], issued, finished);
      if (walk_log[request].consume && walk_log[request].line == walk_lines[index] &&
          (issued < handover[index] || handover[index] < 0))
        dropped = 1'b1;
    end
    if (dropped) begin
      skipped++;
    end else if (walk_dram_wrong(index, accept) != 0) begin
      stale++;
      fault = $sformatf("dirty at the command, and %0d bytes in DRAM are older",
                        walk_dram_wrong(index, accept));
    end
    if (!touched.exists(walk_lines[index])) begin
      if (op != MaintClean && now.cached) begin
        fault = $sformatf("untouched and still in way %0d", now.way);
      end else if (op == MaintClean && (!now.cached || now.way != then.way || now.dirty)) begin
        fault = $sformatf("untouched and not clean in way %0d", then.way);
      end
      if (op != MaintClean) gone[walk_lines[index]] = 1'b1;
    end
    if (fault != "") begin
      wrong++;
      walk_note($sformatf("%s: line %h %s", what, walk_lines[index], fault));
    end
  end
  $display(
      "%s: done %0d cycles after the command, %0d dirty lines in the scope, %0d of them possibly dropped by a consume-once read first, %0d with older DRAM data, %0d lines wrong",
      what, done - accept, dirty, skipped, stale, wrong);
  check(dirty > 0, $sformatf("%s: the scope holds dirty lines at the command", what));
  check(wrong == 0, $sformatf("%s: %0d lines not as the command leaves them", what, wrong));
  walk_read_back(what, accept, gone);

  // Free the results and empty the partition, after which DRAM holds the last write of each line
  foreach (walk_log[index]) begin
    if (port_results[walk_log[index].port].exists(walk_log[index].seq)) begin
      port_release(walk_log[index].port, walk_log[index].seq);
    end
  end
  u_cache_probe.unwatch_all();
  walk_clear(MaintPart);
  wait_quiet();
  stray = 0;
  foreach (walk_lines[index]) begin
    if (maint_dram_mismatch(walk_lines[index]) != 0) begin
      stray++;
      walk_note(
          $sformatf(
          "%s: line %h differs in DRAM from its last write after the flush", what, walk_lines[index]
          ));
    end
  end
  check(stray == 0, $sformatf("%s: %0d lines differ in DRAM from their last write", what, stray));
  progress(what);
endtask

// Clean and flush commands on dirty lines that ports read, consume, write and write around
// while the command reads the lines out of a busy and a quiet data array bank
task automatic test_readout_meet();
  part_masks_t masks;
  line_addr_t read_set[$];
  int read_parts[$];
  bit read_writes[$];
  int met;
  int met_all;
  masks = '1;
  masks[MaintPart] = ReadoutFlushedWays;
  masks[MaintOther] = ReadoutReadWays;
  masks[MaintEmpty] = '0;
  maint_begin(masks);
  masters_timing(0, 100, 0);
  memory_latency(ReadoutLatency, ReadoutLatency);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_max_rd = ReadoutOutstanding)
  end

  // One line of the other partition in way 15 of every set
  for (int set = 0; set < SetsPerSlice; set++) begin
    maint_add_lines(read_set, read_parts, read_writes, set, ReadoutReadTag, MaintOther, 1, 0);
  end
  maint_issue(read_set, read_parts, read_writes);
  check(u_cache_probe.owned_count(MaintOther) == read_set.size(), $sformatf(
        "readout_meet: %0d lines of partition %0d cached, %0d",
        read_set.size(),
        MaintOther,
        u_cache_probe.owned_count(
            MaintOther
        )
        ));

  // Clean and flush in turn, each round on new lines
  met_all = 0;
  for (int round = 0; round < MeetRounds; round++) begin
    logic [1:0] op;
    op = round % 2 == 0 ? MaintClean : MaintFlush;
    meet_round($sformatf("readout_meet: round %0d, %s", round, maint_name(op, 1'b0)), op,
               MeetTag + NumWays * round, met);
    met_all += met;
  end
  $display("readout_meet: %0d requests met a line between its hand-over and its write-back",
           met_all);
  check(met_all > 0, "readout_meet: requests met lines that the commands were reading out");
endtask

// Replays: dirty lines of the flushed partition in ways 0-5 of set 0, and one line in each of sets
// 0-7 that a partial write miss brings in with three writes and a read merged behind it, into way
// 6 of set 0 and way 0 of the others. A port tracks 32 writes, so port 0 sends 32 misses and
// ports 1-3 one write to each line.
localparam int ReplayDirtySet = 0;
localparam int ReplayDirtyWays = 6;
localparam int ReplayDirtyTag = 3000;
localparam int ReplayLineTag = 3500;
localparam int ReplaySets = 8;
localparam int ReplayLatency = 400;
localparam int ReplayPostGap = 40;
localparam int ReplayRounds = 10;
localparam int ReplayStep = 5;

// Strobes of a partial line write
function automatic logic [2*StrbWidth-1:0] readout_replay_strb();
  logic [2*StrbWidth-1:0] strb;
  strb = {$urandom(), $urandom()};
  if (strb == '0 || strb == '1) strb[0] = ~strb[0];
  return strb;
endfunction

// One flush started a given time after the write misses, while the reads merged behind their
// writes wait for the writes' acknowledgements. Returns the merged lines that the flush
// removed after their install and before their read was answered.
task automatic readout_replay_round(int round, int offset, line_addr_t bank_lines[$],
                                    output int met);
  line_addr_t setup_lines[$];
  int setup_parts[$];
  bit setup_writes[$];
  line_addr_t merged[$];
  int writes[NumPorts][$];
  int reads[$];
  int read_ports[$];
  longint start;
  longint accept;
  longint done;
  bit posted;
  int untouched;
  int stray;
  string what;
  what = $sformatf("readout_replay: round %0d", round);

  // Dirty lines in ways 0-5 of set 0
  maint_add_lines(setup_lines, setup_parts, setup_writes, ReplayDirtySet,
                  ReplayDirtyTag + round * NumWays, MaintPart | MaintStash, ReplayDirtyWays,
                  ReplayDirtyWays);
  maint_issue(setup_lines, setup_parts, setup_writes);
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int set = 0; set < ReplaySets; set++) begin
      merged.push_back(line_of(line_address(slice, set, ReplayLineTag + round)));
      u_cache_probe.watch_line(merged[$]);
    end
  end

  // Write misses from port 0, then writes of ports 1-3 and one read merged into each MSHR, and
  // the flush around the installs. Once the requests are sent, every port reads hits of bank 0
  // until done, so that the read-outs of the bank 0 sets wait for an empty slot.
  start = cycle;
  posted = 1'b0;
  maint_running = 1'b1;
  fork
    begin
      foreach (merged[index]) begin
        writes[0].push_back(port_request(
                            0,
                            1'b1,
                            index % 16,
                            maint_addr(
                                merged[index]
                            ),
                            1,
                            5,
                            BurstIncr,
                            MaintPart,
                            1'b1,
                            random_line(),
                            readout_replay_strb()
                            ));
      end
      repeat (ReplayPostGap) @(posedge clk);
      foreach (merged[index]) begin
        int port;
        for (port = 1; port < NumPorts; port++) begin
          writes[port].push_back(port_request(
                                 port,
                                 1'b1,
                                 index % 16,
                                 maint_addr(
                                     merged[index]
                                 ),
                                 1,
                                 5,
                                 BurstIncr,
                                 MaintPart,
                                 1'b1,
                                 random_line(),
                                 readout_replay_strb()
                                 ));
        end
        port = 1 + index % (NumPorts - 1);
        read_ports.push_back(port);
        reads.push_back(
            port_request(
            port, 1'b0, 16 + index % 16, maint_addr(merged[index]), 1, 5, BurstIncr, MaintPart));
      end
      posted = 1'b1;
    end
    begin
      wait (posted);
      fork
        maint_read_stream(0, bank_lines);
        maint_read_stream(1, bank_lines);
        maint_read_stream(2, bank_lines);
        maint_read_stream(3, bank_lines);
      join
    end
    begin
      repeat (ReplayLatency + offset) @(posedge clk);
      maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
      maint_wait_irq(100000, done);
      wait (posted);
      maint_running = 1'b0;
    end
  join
  maint_expect_status(MaintIrqDone, MaintIrqErr, what);

  // The dirty lines that no request touched are gone, with their data in DRAM
  untouched = 0;
  foreach (setup_lines[index]) begin
    if (u_cache_probe.line_way(
            setup_lines[index]
        ) >= 0 || maint_dram_mismatch(
            setup_lines[index]
        ) != 0) begin
      untouched++;
      maint_note($sformatf(
                 "%s: dirty line %h still cached or not in DRAM at done", what, setup_lines[index]
                 ));
    end
  end
  check(untouched == 0, $sformatf(
        "%s: %0d of %0d dirty lines flushed to DRAM",
        what,
        setup_lines.size() - untouched,
        setup_lines.size()
        ));

  // Every write and read answered OKAY, the reads checked by the reference model
  for (int port = 0; port < NumPorts; port++) begin
    for (int index = 0; index < writes[port].size(); index++) begin
      port_wait(port, writes[port][index]);
      check(port_results[port][writes[port][index]].resp == RespOkay, $sformatf(
            "%s: port %0d write %0d answered OKAY", what, port, index));
      port_release(port, writes[port][index]);
    end
  end
  met = 0;
  foreach (reads[index]) begin
    longint install;
    longint removal;
    port_wait(read_ports[index], reads[index]);
    check(port_results[read_ports[index]][reads[index]].resp == RespOkay, $sformatf(
          "%s: read of line %h answered OKAY", what, merged[index]));
    install = u_cache_probe.first_install(merged[index], start);
    removal = install < 0 ? -1 : u_cache_probe.first_removal(merged[index], install);
    if (removal >= 0 && removal < port_results[read_ports[index]][reads[index]].done_cycle) met++;
    port_release(read_ports[index], reads[index]);
  end
  wait_quiet();
  u_cache_probe.unwatch_all();

  // Empty the partition, after which DRAM holds the last write of every line
  walk_clear(MaintPart);
  wait_quiet();
  stray = 0;
  foreach (merged[index]) if (maint_dram_mismatch(merged[index]) != 0) stray++;
  check(stray == 0, $sformatf(
        "%s: %0d merged lines differ in DRAM from their last write", what, stray));
  $display(
      "readout_replay: round %0d, flush %0d cycles after the misses, done after %0d cycles, %0d of %0d merged lines removed between install and read",
      round, ReplayLatency + offset, done - accept, met, merged.size());
  progress(what);
endtask

// Flushes started at several times around the installs of lines whose MSHRs hold three writes and
// a read merged behind the miss, so that the walk removes a line, in way 6 of set 0 one that goes
// to the read-out lane, between its install and the replay of its read
task automatic test_readout_replay();
  part_masks_t masks;
  line_addr_t bank_lines[$];
  int bank_parts[$];
  bit bank_writes[$];
  int met;
  int met_all;
  masks = '1;
  masks[MaintPart] = MaintKeptWays;
  masks[MaintOther] = ~MaintKeptWays;
  maint_begin(masks);
  masters_timing(0, 100, 0);
  memory_latency(ReadoutLatency, ReadoutLatency);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_max_rd = ReadoutOutstanding)
  end

  // Hit lines of the other partition in the other bank 0 sets
  for (int set = DataBanks; set < SetsPerSlice; set += DataBanks) begin
    maint_add_lines(bank_lines, bank_parts, bank_writes, set, ReadoutReadTag, MaintOther, 1, 0);
  end
  maint_issue(bank_lines, bank_parts, bank_writes);
  memory_latency(ReplayLatency, ReplayLatency);
  met_all = 0;
  for (int round = 0; round < ReplayRounds; round++) begin
    readout_replay_round(round, round * ReplayStep, bank_lines, met);
    met_all += met;
  end
  $display("readout_replay: %0d merged lines removed between their install and their read",
           met_all);
  check(met_all > 0, "readout_replay: flushes removed merged lines before their reads");
  memory_latency(60, 200);
endtask

// Data errors: dirty lines with a corrected bit in ways 0-14 of one set of every slice, read out
// while the ports read lines of one slice with corrected bits in the other data array banks
localparam int ReportSet = 0;
localparam int ReportDirtyTag = 4000;
localparam int ReportReadTag = 4500;
localparam int ReportDirtyWays = 15;
localparam int ReportRounds = 8;
localparam int ReportBefore = 300;

int report_reads = 0;

// Single-beat reads of random lines from one port while the flag is set, counted
task automatic report_read_stream(int port, line_addr_t lines[$]);
  while (maint_running) begin
    logic [AddrWidth-1:0] address;
    address = maint_addr(lines[$urandom_range(lines.size()-1)]) +
        ($urandom_range(1) ? 40'h20 : 40'h0);
    void'(port_request(
        port, 1'b0, $urandom_range(255), address, 0, 5, BurstIncr, MaintOther, 1'b0, '0, '0, 1'b0
    ));
    report_reads++;
    while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// Flip one bit in every granule of a cached line
task automatic report_flip_line(line_addr_t line, bit every_granule);
  int way;
  int slice;
  int set;
  way   = u_cache_probe.line_way(line);
  slice = int'(slice_of(line));
  set   = int'(set_of(line, SetBits));
  check(way >= 0, $sformatf("line %h cached for its bit flips", line));
  for (int granule = 0; granule < GranulesPerLine; granule++) begin
    if (every_granule || granule == int'(line % GranulesPerLine)) begin
      flip_data_bits(slice, set, way, granule, CodeBits'(1) << $urandom_range(CodeBits - 1));
    end
  end
endtask

// Flushes of dirty lines with corrected bits while every read hit of the ports corrects a bit
// too, so that the read-out lane queues its error reports behind the pipeline's. Every
// correction is counted once, and the flushed lines reach DRAM corrected.
task automatic test_readout_reports();
  part_masks_t masks;
  line_addr_t read_lines[$];
  int read_parts[$];
  bit read_writes[$];
  line_addr_t slice_lines[NumSlices][$];
  logic [ApbDataWidth-1:0] count;
  masks = '1;
  masks[MaintPart] = ReadoutFlushedWays;
  masks[MaintOther] = ReadoutReadWays;
  maint_begin(masks);
  masters_timing(0, 100, 0);
  memory_latency(ReadoutLatency, ReadoutLatency);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_max_rd = ReadoutOutstanding)
  end

  // One line of the other partition in every set outside the flushed set's bank, each with a
  // corrected bit in every granule
  for (int set = 0; set < SetsPerSlice; set++) begin
    if (set % DataBanks == ReportSet % DataBanks) continue;
    maint_add_lines(read_lines, read_parts, read_writes, set, ReportReadTag, MaintOther, 1, 0);
  end
  maint_issue(read_lines, read_parts, read_writes);
  foreach (read_lines[index]) begin
    report_flip_line(read_lines[index], 1'b1);
    slice_lines[int'(slice_of(read_lines[index]))].push_back(read_lines[index]);
  end

  for (int round = 0; round < ReportRounds; round++) begin
    line_addr_t dirty_lines[$];
    int dirty_parts[$];
    bit dirty_writes[$];
    longint accept;
    longint done;
    int lost;
    string what;
    what = $sformatf("readout_reports: round %0d", round);

    // Dirty lines in ways 0-14 of the flushed set, each with a corrected bit
    maint_add_lines(dirty_lines, dirty_parts, dirty_writes, ReportSet,
                    ReportDirtyTag + round * NumWays, MaintPart | MaintStash, ReportDirtyWays,
                    ReportDirtyWays);
    maint_issue(dirty_lines, dirty_parts, dirty_writes);
    foreach (dirty_lines[index]) report_flip_line(dirty_lines[index], 1'b0);
    apb_put(RegCounterCtrl, ClearCorr);
    report_reads  = 0;

    // Reads of one slice's lines on every port, and the flush under them
    maint_running = 1'b1;
    fork
      report_read_stream(0, slice_lines[round%NumSlices]);
      report_read_stream(1, slice_lines[round%NumSlices]);
      report_read_stream(2, slice_lines[round%NumSlices]);
      report_read_stream(3, slice_lines[round%NumSlices]);
      begin
        repeat (ReportBefore) @(posedge clk);
        maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
        maint_wait_irq(100000, done);
        repeat ($urandom_range(40)) @(posedge clk);
        maint_running = 1'b0;
      end
    join
    maint_expect_status(MaintIrqDone, MaintIrqErr, what);
    wait_quiet();

    // One correction for each read and each flushed line, and the lines in DRAM corrected
    apb_get(RegEccCorrCount, count);
    check(count == ApbDataWidth'(report_reads + dirty_lines.size()), $sformatf(
          "%s: ECC_CORR_COUNT %0d, expected %0d reads and %0d flushed lines",
          what,
          count,
          report_reads,
          dirty_lines.size()
          ));
    expect_reg(RegEccErrCount, 0, {what, ": ECC_ERR_COUNT"});
    lost = 0;
    foreach (dirty_lines[index]) begin
      if (u_cache_probe.line_way(
              dirty_lines[index]
          ) >= 0 || maint_dram_mismatch(
              dirty_lines[index]
          ) != 0) begin
        lost++;
      end
    end
    check(lost == 0, $sformatf(
          "%s: %0d of %0d flushed lines in DRAM with their data",
          what,
          dirty_lines.size() - lost,
          dirty_lines.size()
          ));
    $display("readout_reports: round %0d, %0d reads, flush done after %0d cycles", round,
             report_reads, done - accept);
    progress(what);
  end
  check(model.errors == 0, "readout_reports: every read matched the reference model");
endtask

// Test dispatch; found is set if the name is one of these tests
task automatic run_readout_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "readout_bound": test_readout_bound();
    "readout_meet": test_readout_meet();
    "readout_replay": test_readout_replay();
    "readout_reports": test_readout_reports();
    default: found = 1'b0;
  endcase
endtask
