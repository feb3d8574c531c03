// Walks meeting traffic on the walked sets

localparam int WalkOwnLines = 6;
localparam int WalkOtherLines = 4;
localparam int WalkNewLines = 4;
localparam int WalkConsume = 16;
localparam int WalkBacklog = 4;
localparam int WalkPrinted = 16;

// Lines of a round by kind: the walked partition's lines present at the start, lines it brings
// in, another partition's lines in other ways, and lines a third partition brings into the
// walked ways
localparam int WalkOwn = 0;
localparam int WalkNew = 1;
localparam int WalkOther = 2;
localparam int WalkThird = 3;

// Variants of a round
localparam int WalkPlain = 0;
localparam int WalkShrink = 1;
localparam int WalkRefill = 2;

// Traffic of a round, in percent: requests by line kind (the rest go to the other partition's
// lines), writes, partial writes among them, consume-once reads among the reads of the lines
// that allow them, and requests made by the partition that never allocates
typedef struct {
  int own_pct;
  int new_pct;
  int third_pct;
  int write_pct;
  int partial_pct;
  int consume_pct;
  int empty_pct;
  int gap_max;
} walk_shape_t;

// A request of the traffic, kept to judge DRAM against the writes
typedef struct {
  int port;
  int seq;
  bit write;
  bit consume;
  line_addr_t line;
  logic [2*DataWidth-1:0] data;
  logic [2*StrbWidth-1:0] strb;
} walk_req_t;

// State of a line at one cycle, from the cache probe
typedef struct {
  bit cached;
  bit dirty;
  int way;
  int part;
} walk_state_t;

line_addr_t walk_lines[$];
int walk_kind[$];
bit walk_consumable[$];
line_data_t walk_start_data[$];
line_strb_t walk_start_known[$];
walk_req_t walk_log[$];
walk_shape_t walk_shape;
bit walk_running = 1'b0;
int walk_messages = 0;

// Write-backs open at the memory side while the flag is set: the highest count of any slice, and
// the sum over slices and cycles for the mean
bit walk_sampling = 1'b0;
int walk_wb_peak;
longint walk_wb_sum;
longint walk_wb_samples;

always @(posedge clk) begin
  if (walk_sampling) begin
    walk_wb_samples++;
    foreach (mem_writes_open[s]) begin
      walk_wb_sum += mem_writes_open[s];
      if (mem_writes_open[s] > walk_wb_peak) walk_wb_peak = mem_writes_open[s];
    end
  end
end

function automatic real walk_wb_mean();
  return real'(walk_wb_sum) / real'(NumSlices * (walk_wb_samples > 0 ? walk_wb_samples : 1));
endfunction

function automatic void walk_note(string what);
  if (walk_messages < WalkPrinted) $display("ERROR: [cycle %0d] %s", cycle, what);
  walk_messages++;
endfunction

function automatic walk_state_t walk_state_at(line_addr_t line, longint when);
  walk_state_t state;
  u_cache_probe.state_at(line, when, state.cached, state.dirty, state.way, state.part);
  if (!state.cached) state.part = -1;
  return state;
endfunction

function automatic int walk_set(line_addr_t line);
  /* verilator no_inline_task */
  return int'((line >> 2) % SetsPerSlice);
endfunction

// Partitions that a round fills
localparam int WalkParts[3] = '{MaintPart, MaintOther, MaintThird};

// Lines of one kind in one set of every slice
function automatic void walk_add(int set, int tag, int count, int kind, int consumable);
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int index = 0; index < count; index++) begin
      walk_lines.push_back(line_of(line_address(slice, set, tag + index)));
      walk_kind.push_back(kind);
      walk_consumable.push_back(index < consumable);
    end
  end
endfunction

// Traffic

// Requests on the round's lines from one port while the flag is set
task automatic walk_stream(int port);
  while (walk_running) begin
    walk_req_t request;
    int pick;
    int index;
    int kind;
    int part;
    int len;
    logic [AddrWidth-1:0] address;

    // Pick a line by kind
    pick = $urandom_range(99);
    kind = pick < walk_shape.own_pct ? WalkOwn :
        pick < walk_shape.own_pct + walk_shape.new_pct ? WalkNew :
        pick < walk_shape.own_pct + walk_shape.new_pct + walk_shape.third_pct ? WalkThird :
        WalkOther;
    do index = $urandom_range(walk_lines.size() - 1); while (walk_kind[index] != kind);

    // Requester: the line's own partition, or the non-allocating one
    case (kind)
      WalkOther: part = $urandom_range(1) ? MaintOther : MaintPart;
      WalkThird: part = MaintThird;
      default:   part = MaintPart;
    endcase
    if (kind != WalkOther && $urandom_range(99) < walk_shape.empty_pct) part = MaintEmpty;

    // Whole or partial write, or a read of the line or of one half
    request.port = port;
    request.line = walk_lines[index];
    request.write = $urandom_range(99) < walk_shape.write_pct;
    request.consume = 1'b0;
    request.data = random_line();
    request.strb = '1;
    address = maint_addr(request.line);
    len = 1;
    if (request.write) begin
      if ($urandom_range(99) < walk_shape.partial_pct) begin
        request.strb = {$urandom(), $urandom()};
        if (request.strb == '0) request.strb[0] = 1'b1;
      end else if ($urandom_range(1)) begin
        part |= MaintStash;
      end
    end else begin
      if ($urandom_range(1)) begin
        len = 0;
        address += $urandom_range(1) ? 40'h20 : 40'h0;
      end
      if (walk_consumable[index] && $urandom_range(99) < walk_shape.consume_pct) begin
        request.consume = 1'b1;
        part |= WalkConsume;
      end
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
    while (port_backlog[port] + port_reqs[port].size() > WalkBacklog) @(posedge clk);
    repeat ($urandom_range(walk_shape.gap_max)) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// Checks against the request log

// Address handshake and completion of a logged request; -1 while it is still open
function automatic void walk_times(walk_req_t request, output longint issued, output longint done);
  issued = -1;
  done   = -1;
  if (port_results[request.port].exists(request.seq)) begin
    issued = port_results[request.port][request.seq].addr_cycle;
    done   = port_results[request.port][request.seq].done_cycle;
  end
endfunction

// Lines with a request still open at a cycle or made after it, and lines that a consume-once read
// of the round may have dropped
function automatic void walk_touched(longint from, ref bit touched[line_addr_t],
                                     ref bit consumed[line_addr_t]);
  touched.delete();
  consumed.delete();
  foreach (walk_log[index]) begin
    longint issued;
    longint done;
    walk_times(walk_log[index], issued, done);
    if (done < 0 || done >= from) touched[walk_log[index].line] = 1'b1;
    if (walk_log[index].consume) consumed[walk_log[index].line] = 1'b1;
  end
endfunction

// Bytes of a line whose DRAM value is neither the data the line had at a cycle nor newer data.
// The data it had is that of the writes done by then that no other write done by then follows,
// or the start of the round where no write was done; newer data is that of every write still
// open at that cycle or made after it.
function automatic int walk_dram_wrong(int line_index, longint when);
  line_addr_t line;
  line_data_t held;
  walk_req_t writes[$];
  longint issued[$];
  longint done[$];
  int wrong;
  line = walk_lines[line_index];
  held = dram.read_line(line);
  foreach (walk_log[index]) begin
    if (walk_log[index].write && walk_log[index].line == line) begin
      longint first;
      longint last;
      walk_times(walk_log[index], first, last);
      writes.push_back(walk_log[index]);
      issued.push_back(first);
      done.push_back(last);
    end
  end
  wrong = 0;
  for (int index = 0; index < LineBytes; index++) begin
    logic [7:0] legal[$];
    bit covered;
    bit known;
    covered = 1'b0;
    foreach (writes[w]) begin
      bit later;
      if (!writes[w].strb[index]) continue;
      if (done[w] < 0 || done[w] >= when) begin
        legal.push_back(writes[w].data[index*8+:8]);
        continue;
      end
      covered = 1'b1;
      later = 1'b0;
      foreach (writes[v]) begin
        if (v == w || !writes[v].strb[index] || done[v] < 0 || done[v] >= when) continue;
        if (done[w] < issued[v]) later = 1'b1;
        if (writes[v].port == writes[w].port && writes[v].seq > writes[w].seq) later = 1'b1;
      end
      if (!later) legal.push_back(writes[w].data[index*8+:8]);
    end
    known = covered || walk_start_known[line_index][index];
    if (!covered) legal.push_back(walk_start_data[line_index][index*8+:8]);
    if (known) begin
      bit found;
      found = 1'b0;
      foreach (legal[value]) if (legal[value] === held[index*8+:8]) found = 1'b1;
      if (!found) wrong++;
    end
  end
  return wrong;
endfunction

// At done: every line of the scope dirty at the start is in DRAM with its data then or newer,
// and the lines that no request touched since are as the command leaves them. Lines of another
// partition keep their way and their dirty state. Returns the number of lines in the scope that
// were dirty at the start.
function automatic int walk_check_done(string what, logic [1:0] op, longint start, way_mask_t ways,
                                       bit need_dirty, ref bit gone[line_addr_t]);
  bit touched [line_addr_t];
  bit consumed[line_addr_t];
  int dirty;
  int stale;
  int wrong;
  walk_touched(start, touched, consumed);
  dirty = 0;
  stale = 0;
  wrong = 0;
  foreach (walk_lines[index]) begin
    line_addr_t line;
    walk_state_t then;
    walk_state_t now;
    int bytes;
    string fault;
    line  = walk_lines[index];
    then  = walk_state_at(line, start);
    now   = walk_state_at(line, cycle);
    fault = "";
    if (then.cached && then.part != MaintPart && then.part != MaintThird) begin
      if (!now.cached || now.way != then.way || now.part != then.part) begin
        fault =
            $sformatf("of partition %0d moved from way %0d to %0d", then.part, then.way, now.way);
      end else if (then.dirty && !now.dirty) begin
        fault = $sformatf("of partition %0d cleaned", then.part);
      end
    end
    if (then.cached && then.part == MaintPart && ways[then.way]) begin
      if (then.dirty && !consumed.exists(line)) begin
        dirty++;
        bytes = walk_dram_wrong(index, start);
        if (bytes != 0) begin
          stale++;
          fault = $sformatf(
              "dirty in way %0d at cycle %0d, and %0d bytes in DRAM are older",
              then.way,
              start,
              bytes
          );
        end
      end
      if (!touched.exists(line)) begin
        if (op != MaintClean && now.cached) begin
          fault = $sformatf("untouched since cycle %0d and still in way %0d", start, now.way);
        end else if (op == MaintClean && now.cached && now.way != then.way) begin
          fault = $sformatf("untouched since cycle %0d and moved from way %0d to %0d", start,
                            then.way, now.way);
        end else if (op == MaintClean && now.dirty) begin
          fault = $sformatf("untouched since cycle %0d and still dirty", start);
        end
        if (op != MaintClean) gone[line] = 1'b1;
      end
    end
    if (fault != "") begin
      wrong++;
      walk_note($sformatf("%s: line %h %s", what, line, fault));
    end
  end
  $display(
      "%s: %0d dirty lines in the scope at cycle %0d, %0d with older DRAM data, %0d lines wrong",
      what, dirty, start, stale, wrong);
  if (need_dirty) check(dirty > 0, $sformatf("%s: the scope holds dirty lines at the start", what));
  check(wrong == 0, $sformatf("%s: %0d lines not as the command leaves them", what, wrong));
  return dirty;
endfunction

// Requests to the walked partition's lines whose address handshake fell inside a walk
function automatic int walk_met(longint from, longint till);
  int met;
  met = 0;
  foreach (walk_log[index]) begin
    longint issued;
    longint done;
    walk_times(walk_log[index], issued, done);
    if (issued >= from && issued <= till) met++;
  end
  return met;
endfunction

// Installs of new lines, during a walk, into a way that had stood empty since its line left
function automatic int walk_refills(longint from, longint till);
  int refills;
  refills = 0;
  foreach (walk_lines[index]) begin
    if (walk_kind[index] != WalkNew && walk_kind[index] != WalkThird) continue;
    for (int change = 0; change < u_cache_probe.event_count(walk_lines[index]); change++) begin
      longint installed;
      int way;
      longint left;
      u_cache_probe.event_at(walk_lines[index], change, installed, way);
      if (way < 0 || installed < from || installed > till) continue;
      if (change > 0) begin
        longint previous;
        int previous_way;
        u_cache_probe.event_at(walk_lines[index], change - 1, previous, previous_way);
        if (previous_way == way) continue;
      end

      // Latest departure of another line from that way before the install
      left = -1;
      foreach (walk_lines[other]) begin
        if (other == index || slice_of(
                walk_lines[other]
            ) != slice_of(
                walk_lines[index]
            ) || walk_set(
                walk_lines[other]
            ) != walk_set(
                walk_lines[index]
            ))
          continue;
        for (int step = 0; step < u_cache_probe.event_count(walk_lines[other]); step++) begin
          longint moved;
          int now_way;
          longint earlier;
          int earlier_way;
          u_cache_probe.event_at(walk_lines[other], step, moved, now_way);
          if (moved > installed || now_way == way) continue;
          if (step == 0) begin
            walk_state_t first;
            first = walk_state_at(walk_lines[other], -1);
            earlier_way = first.cached ? first.way : -1;
          end else begin
            u_cache_probe.event_at(walk_lines[other], step - 1, earlier, earlier_way);
          end
          if (earlier_way == way && moved > left) left = moved;
        end
      end
      if (left >= 0 && left < installed) refills++;
    end
  end
  return refills;
endfunction

// Empty a partition with a flush on a quiet cache
task automatic walk_clear(int part);
  longint accept;
  longint done;
  maint_start(maint_word(MaintFlush, 1'b0, part), accept);
  maint_wait_irq(100000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr, $sformatf("flush of partition %0d", part));
  check(u_cache_probe.owned_count(part) == 0, $sformatf("partition %0d flushed", part));
endtask

// Read every line of the round back through the non-allocating partition; the lines a command
// removed, and that nothing brought back, come from DRAM
task automatic walk_read_back(string what, longint start, bit removed[line_addr_t]);
  int unsigned reads[line_addr_t];
  bit gone[line_addr_t];
  bit touched[line_addr_t];
  bit consumed[line_addr_t];
  int fetched;
  int cached;

  // Leave out the lines that requests after the done brought back
  walk_touched(start, touched, consumed);
  foreach (removed[line]) if (!touched.exists(line)) gone[line] = 1'b1;
  foreach (gone[line]) reads[line] = dram.reads_of(line);
  maint_read_back(walk_lines);
  fetched = 0;
  cached  = 0;
  foreach (gone[line]) begin
    if (dram.reads_of(line) > reads[line]) begin
      fetched++;
    end else begin
      cached++;
      walk_note($sformatf(
                "%s: line %h removed by the command read back without a DRAM read", what, line));
    end
  end
  $display("%s: %0d removed lines read back from DRAM", what, fetched);
  check(cached == 0, $sformatf("%s: %0d removed lines read back from the cache", what, cached));
endtask

// One command on lines set up in every set, under traffic on those lines. One server process runs
// the rounds, so that the tests share a single copy of them.
string walk_round_what;
logic [1:0] walk_round_op;
int walk_round_variant;
int walk_round_tag;
bit walk_round_busy = 1'b0;

initial begin
  forever begin
    wait (walk_round_busy);
    walk_round_run(walk_round_what, walk_round_op, walk_round_variant, walk_round_tag);
    walk_round_busy = 1'b0;
  end
end

task automatic walk_round(string what, logic [1:0] op, int variant, int tag);
  walk_round_what    = what;
  walk_round_op      = op;
  walk_round_variant = variant;
  walk_round_tag     = tag;
  walk_round_busy    = 1'b1;
  wait (!walk_round_busy);
endtask

task automatic walk_round_run(string what, logic [1:0] op, int variant, int tag);
  part_masks_t masks;
  line_addr_t setup_lines[$];
  int setup_parts[$];
  bit setup_writes[$];
  line_addr_t found[$];
  bit gone[line_addr_t];
  bit reclaimed[line_addr_t];
  way_mask_t lost_ways;
  longint accept;
  longint commit_cycle;
  longint done;
  longint reclaim_done;
  logic [ApbDataWidth-1:0] status;
  int dirty;
  int met;
  int refills;
  int stray;
  walk_lines.delete();
  walk_kind.delete();
  walk_consumable.delete();
  walk_start_data.delete();
  walk_start_known.delete();
  walk_log.delete();
  walk_messages = 0;
  masks = active_masks;
  lost_ways = variant == WalkShrink ? 16'h00F0 : 16'h0000;

  // Lines of the round, the walked partition's and the other's written before the command
  for (int set = 0; set < SetsPerSlice; set++) begin
    int own;
    own = variant == WalkRefill ? WalkOwnLines - 2 : WalkOwnLines;
    walk_add(set, tag, own, WalkOwn, 1);
    walk_add(set, tag + 16, WalkOtherLines, WalkOther, 0);
    walk_add(set, tag + 32, WalkNewLines, WalkNew, 1);
    if (variant == WalkRefill) walk_add(set, tag + 48, WalkNewLines, WalkThird, 0);
  end
  foreach (walk_lines[index]) begin
    if (walk_kind[index] == WalkOwn) begin
      setup_lines.push_back(walk_lines[index]);
      setup_parts.push_back(MaintPart | ($urandom_range(1) ? MaintStash : 0));
      setup_writes.push_back(1'b1);
    end else if (walk_kind[index] == WalkOther) begin
      setup_lines.push_back(walk_lines[index]);
      setup_parts.push_back(MaintOther | MaintStash);
      setup_writes.push_back($urandom_range(1));
    end
  end
  maint_issue(setup_lines, setup_parts, setup_writes);
  dirty = 0;
  foreach (walk_kind[index]) if (walk_kind[index] == WalkOwn) dirty++;
  found = u_cache_probe.dirty_lines(MaintPart);
  check(found.size() == dirty, $sformatf(
        "%s: all %0d lines of the walked partition dirty before the command, %0d are", what, dirty,
        found.size()));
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
  foreach (walk_lines[index]) begin
    if (walk_kind[index] == WalkOwn && walk_dram_wrong(index, cycle) == 0) stray++;
  end
  check(stray == 0, $sformatf("%s: %0d dirty lines match DRAM before the command", what, stray));

  // Command under traffic on the same lines
  walk_wb_peak = 0;
  walk_wb_sum = 0;
  walk_wb_samples = 0;
  walk_running = 1'b1;
  fork
    walk_stream(0);
    walk_stream(1);
    walk_stream(2);
    walk_stream(3);
    begin
      repeat ($urandom_range(200, 20)) @(posedge clk);
      if (variant == WalkShrink) begin
        reg_write(MaintRegReclaim, 32'(1) << MaintPart);
        masks[MaintPart] &= ~lost_ways;
        for (int part = 0; part < NumParts; part++) begin
          reg_write(RegShadowMask0 + ApbAddrWidth'(4 * part), ApbDataWidth'(masks[part]));
        end
      end
      maint_start(maint_word(op, 1'b0, MaintPart), accept);
      walk_sampling = 1'b1;

      // Shrink the walked partition's mask while its walk runs
      if (variant == WalkShrink) begin
        reg_write(RegCommitCtrl, CommitNow);
        commit_cycle = u_apb.last_complete_cycle;
        void'(model.commit_masks(masks, cycle_t'(commit_cycle)));
        active_masks = masks;
      end
      maint_wait_irq(100000, done);
      walk_sampling = 1'b0;
      dirty = walk_check_done(what, op, accept, '1, 1'b1, gone);
      met = walk_met(accept, done);
      refills = walk_refills(accept, done);

      // The reclaim walk follows, under the same traffic
      if (variant == WalkShrink) begin
        check(commit_cycle < done, $sformatf(
              "%s: commit %0d cycles after the command, inside its walk of %0d cycles",
              what,
              commit_cycle - accept,
              done - accept
              ));
        reg_read(RegIrqStatus, status);
        check(status[IrqMaintDoneBit] && !status[IrqMaintErrBit], $sformatf(
              "%s: MAINT_DONE without MAINT_ERR, IRQ_STATUS %h", what, status));
        reg_write(RegIrqStatus, MaintIrqDone);
        repeat (2) @(posedge clk);
        maint_wait_irq(100000, reclaim_done);
        void'(walk_check_done(
            {what, ", reclaim"}, MaintInvalidate, done, lost_ways, 1'b0, reclaimed
        ));
        // A line in a lost way must have been installed after the reclaim walk started, which is
        // at most two cycles before irq rises
        stray = 0;
        foreach (walk_lines[index]) begin
          walk_state_t now;
          now = walk_state_at(walk_lines[index], cycle);
          if (now.cached && now.part == MaintPart && lost_ways[now.way] &&
              u_cache_probe.first_install(
                  walk_lines[index], done - 2
              ) < 0) begin
            stray++;
            walk_note($sformatf(
                      "%s: line %h in lost way %0d at the reclaim's done",
                      what,
                      walk_lines[index],
                      now.way
                      ));
          end
        end
        check(stray == 0, $sformatf(
              "%s: %0d lines of the partition in lost ways at the reclaim's done, installed before it started",
              what,
              stray
              ));
        $display("%s: commit %0d cycles after the command, reclaim done %0d cycles after it", what,
                 commit_cycle - accept, reclaim_done - accept);
        foreach (reclaimed[line]) gone[line] = 1'b1;
      end
      repeat ($urandom_range(100)) @(posedge clk);
      walk_running = 1'b0;
    end
  join
  $display(
      "%s: done %0d cycles after the command, %0d requests during the walk, %0d in the round, %0d installs into ways left empty, write-backs open in a slice %0.1f on average and at most %0d",
      what, done - accept, met, walk_log.size(), refills, walk_wb_mean(), walk_wb_peak);
  check(met > 0, $sformatf("%s: requests met the walk", what));
  if (variant == WalkRefill) begin
    check(refills > 0, $sformatf("%s: misses allocated into ways the walk emptied", what));
  end
  reg_read(RegIrqStatus, status);
  check(!status[IrqMaintErrBit], $sformatf("%s: no MAINT_ERR, IRQ_STATUS %h", what, status));
  reg_write(RegIrqStatus, status & (MaintIrqDone | MaintIrqErr | MaintIrqReclaim | MaintIrqWbErr));
  if (variant == WalkShrink) reg_write(MaintRegReclaim, 32'h0);
  maint_expect_busy(1'b0, $sformatf("%s done", what));
  wait_quiet();
  walk_read_back(what, accept, gone);

  // Free the results and empty the partitions for the next round
  foreach (walk_log[index]) begin
    if (port_results[walk_log[index].port].exists(walk_log[index].seq)) begin
      port_release(walk_log[index].port, walk_log[index].seq);
    end
  end
  u_cache_probe.unwatch_all();
  for (int index = 0; index < 3; index++) walk_clear(WalkParts[index]);

  // With every line out of the cache, DRAM holds the last write of each
  wait_quiet();
  stray = 0;
  foreach (walk_lines[index]) begin
    if (maint_dram_mismatch(walk_lines[index]) != 0) begin
      stray++;
      walk_note($sformatf("%s: line %h differs in DRAM from its last write after the flushes",
                          what, walk_lines[index]));
    end
  end
  check(stray == 0, $sformatf("%s: %0d lines differ in DRAM from their last write", what, stray));
  progress(what);
endtask

// Masks: the walked partition in ways 0-7, the other in ways 8-15, the third sharing ways 0-3
// with the walked one in the refill test
task automatic walk_begin(way_mask_t walked, way_mask_t third);
  part_masks_t masks;
  masks = '1;
  masks[0] = 16'h0000;
  masks[MaintPart] = walked;
  masks[MaintOther] = ~MaintKeptWays;
  masks[MaintThird] = third;
  masks[MaintFourth] = 16'h0000;
  masks[MaintEmpty] = 16'h0000;
  maint_begin(masks);
  masters_timing(10, 90, 0);
endtask

function automatic walk_shape_t walk_default_shape();
  /* verilator no_inline_task */
  walk_shape_t shape;
  shape.own_pct = 60;
  shape.new_pct = 20;
  shape.third_pct = 0;
  shape.write_pct = 55;
  shape.partial_pct = 40;
  shape.consume_pct = 30;
  shape.empty_pct = 15;
  shape.gap_max = 3;
  return shape;
endfunction

// Clean, invalidate and flush of a partition with several dirty ways in every set, under writes,
// reads and consume-once reads of those lines
task automatic test_walk_traffic();
  walk_begin(MaintKeptWays, 16'h0000);
  walk_shape = walk_default_shape();
  walk_round("walk_traffic: clean", MaintClean, WalkPlain, 40000);
  walk_round("walk_traffic: invalidate", MaintInvalidate, WalkPlain, 40100);
  walk_round("walk_traffic: flush", MaintFlush, WalkPlain, 40200);
endtask

// The eviction buffers held at least three quarters of their entries in write-backs open at the
// memory side, on average over the walk
function automatic void walk_slow_b_full(string what);
  check(walk_wb_mean() >= real'(NumEvict * 3 / 4), $sformatf(
        "walk_slow_b: %s with %0.1f write-backs open in a slice on average, at least %0d",
        what,
        walk_wb_mean(),
        NumEvict * 3 / 4
        ));
endfunction

// The same with slow write responses, so that the eviction buffer stays nearly full and the walks
// wait for its entries
task automatic test_walk_slow_b();
  walk_begin(MaintKeptWays, 16'h0000);
  walk_shape = walk_default_shape();
  maint_b_delay(400, 900);
  walk_round("walk_slow_b: clean", MaintClean, WalkPlain, 41000);
  walk_slow_b_full("clean");
  walk_round("walk_slow_b: flush", MaintFlush, WalkPlain, 41100);
  walk_slow_b_full("flush");
  walk_round("walk_slow_b: invalidate", MaintInvalidate, WalkPlain, 41200);
  walk_slow_b_full("invalidate");
  maint_b_delay(-1, -1);
endtask

// A commit with reclaim that takes ways 4-7 from the walked partition during its walk, and the
// reclaim walk that follows, both under writes and reads of its lines
task automatic test_walk_shrink();
  walk_shape = walk_default_shape();
  walk_begin(MaintKeptWays, 16'h0000);
  maint_b_delay(100, 300);
  walk_round("walk_shrink: flush", MaintFlush, WalkShrink, 42000);
  walk_begin(MaintKeptWays, 16'h0000);
  walk_round("walk_shrink: clean", MaintClean, WalkShrink, 42100);
  maint_b_delay(-1, -1);
endtask

// Misses of the walked partition and of a third one sharing its ways, on new lines of the walked
// sets, which allocate into the ways that the invalidating walk empties
task automatic test_walk_refill();
  walk_begin(16'h000F, 16'h000F);
  walk_shape = walk_default_shape();
  walk_shape.own_pct = 30;
  walk_shape.new_pct = 30;
  walk_shape.third_pct = 30;
  walk_shape.write_pct = 60;
  maint_b_delay(100, 300);
  walk_round("walk_refill: invalidate", MaintInvalidate, WalkRefill, 43000);
  walk_round("walk_refill: flush", MaintFlush, WalkRefill, 43100);
  maint_b_delay(-1, -1);
endtask

// Test dispatch; found is set if the name is one of these tests
task automatic run_walk_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "walk_traffic": test_walk_traffic();
    "walk_slow_b": test_walk_slow_b();
    "walk_shrink": test_walk_shrink();
    "walk_refill": test_walk_refill();
    default: found = 1'b0;
  endcase
endtask
