// Slice tests of walks, prefill, counters, data error reports and response credits, included in
// the slice tests

// Contents of the sets a test fills, kept by the test from the one-way masks it allocates with
typedef struct {
  bit valid;
  line_addr_t line;
  part_id_t owner;
  bit dirty;
  line_data_t data;
} way_entry_t;

way_entry_t contents[int unsigned];

function automatic int unsigned slot_key(int unsigned set, int way);
  return set * NumWays + way;
endfunction

// Empty the slice and forget its contents
task automatic start_empty();
  bit ok;
  wait_idle(20000, ok);
  reset_slice();
  contents.delete();
endtask

// Place a line in one way: a clean line by a read, a dirty one by a full stash write
task automatic place(int port, line_addr_t line, int way, part_id_t part, bit dirty);
  int unsigned id;
  way_entry_t  entry;
  entry.valid = 1'b1;
  entry.line  = line;
  entry.owner = part;
  entry.dirty = dirty;
  entry.data  = dirty ? rand_line() : '0;
  if (dirty) id = send_write(port, line, entry.data, '1, one_way(way), part, 1'b1);
  else id = send_read(port, line, BothHalves, one_way(way), part);
  run_wait(id, "placing read or write");
  contents[slot_key(set_index(line), way)] = entry;
endtask

function automatic int expected_occupancy(part_id_t part);
  int count;
  count = 0;
  foreach (contents[key]) if (contents[key].valid && contents[key].owner == part) count++;
  return count;
endfunction

// Compare the slice's counts with the contents kept by the test
task automatic check_occupancy(string what);
  tick(4);
  for (int part = 0; part < NumParts; part++) begin
    expect_true(int'(slice_ctrl_occ[part]) == expected_occupancy(part_id_t'(part)), $sformatf(
                "%s: partition %0d owns %0d lines, the test placed %0d",
                what,
                part,
                slice_ctrl_occ[part],
                expected_occupancy(
                    part_id_t'(part)
                )
                ));
  end
endtask

// Whether a walk command covers a line
function automatic bit in_scope(maint_cmd_t cmd, way_entry_t entry, int way);
  case (cmd.match)
    MatchPart: return entry.owner == cmd.part;
    MatchRange: return entry.line >= cmd.lo && entry.line <= cmd.hi;
    default: return cmd.reclaim_ways[entry.owner][way];
  endcase
endfunction

// Start a walk and wait for its done
task automatic run_walk(maint_cmd_t cmd, int timeout, output int cycles);
  int unsigned done_before;
  int waited;
  done_before = maint_done_seen;
  @(negedge clk);
  maint_slice_cmd   = cmd;
  maint_slice_start = 1'b1;
  @(negedge clk);
  maint_slice_start = 1'b0;
  waited = 1;
  while (maint_done_seen == done_before && waited < timeout && !hung) begin
    tick();
    waited++;
  end
  cycles = waited;
  expect_true(
      maint_done_seen == done_before + 1, $sformatf(
      "walk not done in %0d cycles (%0d done reports)", timeout, maint_done_seen - done_before));
endtask

function automatic maint_cmd_t walk_cmd(maint_match_e match, bit clean, bit invalidate);
  maint_cmd_t cmd;
  cmd = '0;
  cmd.match = match;
  cmd.clean = clean;
  cmd.invalidate = invalidate;
  return cmd;
endfunction

// Keep every eviction entry busy with empty-mask writes whose B is held
task automatic fill_eviction_buffer();
  int unsigned ids[$];
  hold_b = 1'b1;
  for (int index = 0; index < NumEvict; index++) begin
    ids.push_back(send_write(index % NumPorts, fresh_line(rand_set()), rand_line(), '1, NoWays, 3'd4
                  ));
  end
  foreach (ids[index]) run_wait(ids[index], "empty-mask write filling the eviction buffer");
endtask

// Walk one set with several dirty lines of two partitions while the eviction buffer is full
task automatic test_walk_scope();
  int cases;
  test_begin("walk_scope");
  cases = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int invalidate = 0; invalidate < 2; invalidate++) begin
      int unsigned set;
      int unsigned other;
      line_addr_t lines[NumWays];
      maint_cmd_t cmd;
      bit scope[int unsigned];
      longint unsigned since;
      int cycles;
      bit ok;
      start_empty();
      memory_fixed(40);
      set   = rand_set();
      other = (set + 1) % SetsPerSlice;

      // Ways 0 to 7 of partition 1, 8 to 15 of partition 2; a third of them clean
      for (int way = 0; way < NumWays; way++) begin
        lines[way] = fresh_line(set);
        place(way % NumPorts, lines[way], way, way < 8 ? 3'd1 : 3'd2, way % 3 != 2);
      end
      for (int way = 0; way < 4; way++) begin
        place(way, fresh_line(other), way, way < 2 ? 3'd1 : 3'd2, 1'b1);
      end
      check_occupancy("after the placements");

      case (kind)
        0: begin
          cmd = walk_cmd(MatchPart, 1'b1, invalidate != 0);
          cmd.part = 3'd1;
        end
        1: begin
          cmd = walk_cmd(MatchRange, 1'b1, invalidate != 0);
          cmd.lo = lines[2];
          cmd.hi = lines[11];
        end
        default: begin
          cmd = walk_cmd(MatchReclaim, invalidate == 0, 1'b1);
          cmd.reclaim_ways[1] = 16'h003C;
          cmd.reclaim_ways[2] = 16'h0F00;
        end
      endcase

      // Start with every eviction entry held, release the B responses later
      fill_eviction_buffer();
      since = cycle;
      fork
        run_walk(cmd, 40000, cycles);
        begin
          tick(400);
          hold_b = 1'b0;
        end
      join
      wait_idle(20000, ok);

      // Dirty lines of the scope reached DRAM once, no other line was written back
      foreach (contents[key]) begin
        way_entry_t entry;
        int way;
        entry = contents[key];
        way = int'(key % NumWays);
        scope[key] = in_scope(cmd, entry, way);
        if (entry.valid && entry.dirty) begin
          expect_true(writebacks_of_line(entry.line, since) == (scope[key] ? 1 : 0), $sformatf(
                      "kind %0d invalidate %0d: line %h in scope %0d written back %0d times",
                      kind,
                      invalidate,
                      entry.line,
                      scope[key],
                      writebacks_of_line(
                          entry.line, since
                      )
                      ));
          if (scope[key]) begin
            expect_true(image.read_line(entry.line) == entry.data, $sformatf(
                        "kind %0d: DRAM lacks the dirty line %h after the walk", kind, entry.line));
          end
        end
        if (scope[key]) begin
          if (cmd.invalidate) entry.valid = 1'b0;
          entry.dirty   = 1'b0;
          contents[key] = entry;
        end
      end
      check_occupancy($sformatf("kind %0d invalidate %0d after the walk", kind, invalidate));

      // Invalidated lines read DRAM again, the others hit
      since = cycle;
      foreach (contents[key]) begin
        int unsigned id;
        id = send_read(int'(key % NumPorts), contents[key].line, BothHalves, AllWays);
        run_wait(id, "read after the walk");
        expect_true(reads_of_line(contents[key].line, since) == (contents[key].valid ? 0 : 1),
                    $sformatf(
                    "kind %0d invalidate %0d: read of %h after the walk made %0d DRAM reads",
                    kind,
                    invalidate,
                    contents[key].line,
                    reads_of_line(
                        contents[key].line, since
                    )
                    ));
      end

      // A cleaned line leaves without another write-back
      if (!cmd.invalidate) begin
        since = cycle;
        foreach (scope[key]) begin
          if (scope[key]) begin
            line_addr_t cleaned;
            cleaned = contents[key].line;
            place(0, fresh_line(key / NumWays), int'(key % NumWays), 3'd3, 1'b0);
            expect_true(
                writebacks_of_line(cleaned, since) == 0, $sformatf(
                "kind %0d: cleaned line %h written back again at its eviction", kind, cleaned));
          end
        end
      end
      $display("%s: walk kind %0d invalidate %0d done in %0d cycles", name, kind, invalidate,
               cycles);
      cases++;
    end
  end
  $display("%s: %0d walk cases done", name, cases);
  test_end();
endtask

// A walk of an idle slice takes one slot per set and little more
task automatic test_walk_idle_time();
  int cycles;
  maint_cmd_t cmd;
  test_begin("walk_idle_time");
  start_empty();
  memory_fixed(40);
  for (int index = 0; index < 8; index++)
    place(index % NumPorts, fresh_line(rand_set()), index, 3'd5, 1'b0);
  cmd = walk_cmd(MatchPart, 1'b1, 1'b1);
  cmd.part = 3'd5;
  run_walk(cmd, 4 * SetsPerSlice + 1000, cycles);
  foreach (contents[key]) contents[key].valid = 1'b0;
  check_occupancy("after the flush");
  $display("%s: flush of one partition in an idle slice of %0d sets took %0d cycles", name,
           SetsPerSlice, cycles);
  expect_true(cycles <= SetsPerSlice + SetsPerSlice / 16 + 40, $sformatf(
              "flush of an idle slice took %0d cycles for %0d sets", cycles, SetsPerSlice));
  test_end();
endtask

// A walk invalidates an installed line whose MSHR still has targets to replay; the replay re-arms
task automatic test_walk_rearm();
  test_begin("walk_rearm");
  memory_fixed(100);
  for (int variant = 0; variant < 4; variant++) begin
    line_addr_t line, filler;
    line_data_t written;
    line_strb_t strb;
    maint_cmd_t cmd;
    way_mask_t  mask;
    int unsigned first_id, second_id, write_id;
    longint unsigned start, fill_ar, since;
    int cycles;
    bit ok;
    // Keep the filler out of the line's set, so that a one-way miss cannot evict it
    line = fresh_line(rand_set());
    filler = fresh_line((set_index(line) + 1 + below(SetsPerSlice - 1)) % SetsPerSlice);
    mask = variant % 2 == 0 ? AllWays : one_way(below(NumWays));
    write_id = 0;
    prime(0, filler, AllWays);

    // Port 0 and port 2 miss on the line, variants 2 and 3 merge a write from port 1
    tick();
    start = cycle;
    first_id = send_read(0, line, BothHalves, mask, 3'd3);
    wait_event(ar_log, line, start, 500, fill_ar);
    second_id = send_read(2, line, BothHalves, mask, 3'd3);
    if (variant >= 2) begin
      written = rand_line();
      strb = rand_partial_strb();
      write_id = send_write(1, line, written, strb, mask, 3'd3);
    end

    // Port 0 fills its response queue before the fill lands, so the install goes in and the
    // read of port 0 at the head of the targets cannot replay
    fill_response_queue(0, filler, RspQueueDepth);
    until_cycle(longint'(fill_ar) + 100 + 40);
    expect_true(!is_done(first_id), "read of port 0 answered with its response queue full");
    since = cycle;
    cmd = walk_cmd(MatchRange, 1'b1, 1'b1);
    cmd.lo = line;
    cmd.hi = line;
    run_walk(cmd, 4 * SetsPerSlice + 2000, cycles);
    hold_drain[0] = 1'b0;
    run_wait(first_id, "read of port 0 after the walk", 8000);
    run_wait(second_id, "read of port 2 after the walk", 8000);
    if (write_id != 0) run_wait(write_id, "merged write", 8000);
    wait_idle(5000, ok);

    // The replay found the line gone and fetched it again, from DRAM or the eviction buffer
    if (variant < 2) begin
      expect_true(reads_of_line(line, since) == 1, $sformatf(
                  "variant %0d: %0d fills of %h after the walk, 1 expected from the re-armed MSHR",
                  variant,
                  reads_of_line(
                      line, since
                  ),
                  line
                  ));
    end else begin
      expect_true(writebacks_of_line(line, since) == 1, $sformatf(
                  "variant %0d: dirty line %h written back %0d times by the walk",
                  variant,
                  line,
                  writebacks_of_line(
                      line, since
                  )
                  ));
      expect_true(
          reads_of_line(line, since) <= 1, $sformatf(
          "variant %0d: %0d fills of %h after the walk", variant, reads_of_line(line, since), line
          ));
    end
    $display("%s: walk re-arm variant %0d done", name, variant);
  end
  test_end();
endtask

// Prefill: miss, hit, line in an MSHR, merged read, failed fill
task automatic send_prefill(line_addr_t line, part_id_t part, way_mask_t mask);
  pf_req_t request;
  request.line_addr = line;
  request.part = part;
  request.mask = mask;
  pf_pending.push_back(request);
endtask

task automatic wait_prefills(int unsigned target, int timeout);
  int waited;
  waited = 0;
  while (pf_done_seen < target && waited < timeout && !hung) begin
    tick();
    waited++;
  end
  expect_true(pf_done_seen >= target, $sformatf(
              "%0d prefill lines finished, %0d expected", pf_done_seen, target));
endtask

task automatic test_prefill();
  int unsigned done_base, err_base, lines_sent, errors_sent;
  test_begin("prefill");
  start_empty();
  memory_fixed(60);
  done_base = pf_done_seen;
  err_base = pf_err_seen;
  lines_sent = 0;
  errors_sent = 0;
  for (int round = 0; round < 4; round++) begin
    line_addr_t x, y, z, bad, other;
    way_entry_t entry;
    longint unsigned since;
    int unsigned id, read_id;
    int way;
    bit ok;

    // Miss: the line is fetched into the mask, then hits
    x = fresh_line(rand_set());
    way = below(NumWays);
    since = cycle;
    send_prefill(x, 3'd2, one_way(way));
    lines_sent++;
    wait_prefills(done_base + lines_sent, 2000);
    expect_true(reads_of_line(x, since) == 1, $sformatf(
                "prefill miss of %h made %0d DRAM reads", x, reads_of_line(x, since)));
    entry = '{1'b1, x, 3'd2, 1'b0, '0};
    contents[slot_key(set_index(x), way)] = entry;
    check_occupancy($sformatf("round %0d after a prefill miss", round));
    id = send_read(1, x, BothHalves, NoWays, 3'd4);
    run_wait(id, "read of a prefilled line");
    expect_true(reads_of_line(x, since) == 1, "read of a prefilled line went to DRAM");

    // Hit: a dirty line stays dirty
    id = send_write(2, x, rand_line(), rand_partial_strb(), AllWays);
    run_wait(id, "write making the prefilled line dirty");
    since = cycle;
    send_prefill(x, 3'd2, one_way(way));
    lines_sent++;
    wait_prefills(done_base + lines_sent, 500);
    expect_true(reads_of_line(x, since) == 0, "prefill hit read DRAM");
    wait_idle(3000, ok);
    place(3, fresh_line(set_index(x)), way, 3'd1, 1'b0);
    expect_true(writebacks_of_line(x, since) == 1, $sformatf(
                "line %h kept dirty through a prefill hit written back %0d times",
                x,
                writebacks_of_line(
                    x, since
                )
                ));
    check_occupancy($sformatf("round %0d after a prefill hit", round));

    // The line is in an MSHR: finished without a second fill
    memory_fixed(200);
    y = fresh_line(rand_set());
    since = cycle;
    read_id = send_read(0, y, BothHalves, NoWays, 3'd4);
    tick(20);
    send_prefill(y, 3'd2, AllWays);
    lines_sent++;
    wait_prefills(done_base + lines_sent, 500);
    expect_true(!is_done(read_id), "prefill of a line in an MSHR waited for the fill");
    run_wait(read_id, "read whose MSHR met a prefill");
    expect_true(reads_of_line(y, since) == 1, $sformatf(
                "prefill of a line in an MSHR made %0d DRAM reads", reads_of_line(y, since)));
    memory_fixed(60);

    // A read merges into the prefill's MSHR, answered after the install
    z = fresh_line(rand_set());
    way = below(NumWays);
    since = cycle;
    send_prefill(z, 3'd6, one_way(way));
    lines_sent++;
    tick(6);
    read_id = send_read(2, z, BothHalves, AllWays);
    run_wait(read_id, "read merged into a prefill");
    wait_prefills(done_base + lines_sent, 2000);
    expect_true(reads_of_line(z, since) == 1, $sformatf(
                "prefill with a merged read made %0d DRAM reads", reads_of_line(z, since)));
    contents[slot_key(set_index(z), way)] = '{1'b1, z, 3'd6, 1'b0, '0};

    // A failed fill finishes with an error and leaves nothing, with and without a merged read
    bad = fresh_line(rand_set());
    image.read_error_lines[bad] = 1;
    since = cycle;
    send_prefill(bad, 3'd2, AllWays);
    lines_sent++;
    errors_sent++;
    read_id = 0;
    if (round % 2 == 1) begin
      tick(6);
      read_id = send_read(3, bad, BothHalves, AllWays);
      run_wait(read_id, "read merged into a failing prefill");
    end
    wait_prefills(done_base + lines_sent, 2000);
    wait_idle(3000, ok);
    expect_true(pf_err_seen == err_base + errors_sent, $sformatf(
                "%0d prefill errors reported, %0d expected", pf_err_seen - err_base, errors_sent));
    check_occupancy($sformatf("round %0d after a failed prefill", round));
    id = send_read(0, bad, BothHalves, NoWays, 3'd4);
    run_wait(id, "read after a failed prefill");
    expect_true(!is_done(id) || !done_error[id], "read after a failed prefill answered SLVERR");
    expect_true(reads_of_line(bad, since) == 2, $sformatf(
                "failed prefill and later read made %0d DRAM reads", reads_of_line(bad, since)));
    other = fresh_line(rand_set());
    id = send_read(1, other, BothHalves, NoWays, 3'd4);
    run_wait(id, "unrelated read");
    $display("%s: prefill round %0d done", name, round);
  end

  // A stream of prefills mixed with port traffic, more than the queue holds
  for (int index = 0; index < 24; index++) begin
    send_prefill(make_line(rand_set(), tag_next + below(12)), part_id_t'(below(NumParts)),
                 part_masks[below(NumParts)] | one_way(below(NumWays)));
    lines_sent++;
    if (index % 3 == 0) begin
      void'(send_read(below(NumPorts), make_line(rand_set(), tag_next + below(12)), BothHalves,
                      AllWays));
    end
  end
  tag_next += 12;
  wait_prefills(done_base + lines_sent, 20000);
  tick(20);
  expect_true(pf_done_seen == done_base + lines_sent, $sformatf(
              "%0d prefill lines finished, %0d sent", pf_done_seen - done_base, lines_sent));
  test_end();
endtask

// Counters against the contents the test placed
task automatic test_counters();
  int unsigned hits_base[NumParts];
  int unsigned hits_expected[NumParts];
  int unsigned set_a, set_b;
  line_addr_t a_lines[8];
  line_addr_t b_lines[4];
  maint_cmd_t cmd;
  int cycles;
  bit ok;
  test_begin("counters");
  start_empty();
  memory_fixed(40);
  set_a = rand_set();
  set_b = (set_a + 3) % SetsPerSlice;
  for (int part = 0; part < NumParts; part++) begin
    hits_base[part] = hits_seen[part];
    hits_expected[part] = 0;
  end

  // Lines of partitions 1 and 2 in set A, of partition 3 in set B
  for (int way = 0; way < 8; way++) begin
    a_lines[way] = fresh_line(set_a);
    place(way % NumPorts, a_lines[way], way, way < 5 ? 3'd1 : 3'd2, way % 2 == 0);
  end
  for (int way = 0; way < 4; way++) begin
    b_lines[way] = fresh_line(set_b);
    place(way, b_lines[way], way + 4, 3'd3, 1'b0);
  end
  check_occupancy("after the placements");

  // Read and write hits count for the requester's partition, misses and merges do not
  for (int round = 0; round < 3; round++) begin
    for (int way = 0; way < 8; way++) begin
      int unsigned id;
      part_id_t part;
      part = part_id_t'((way + round) % NumParts);
      if (way % 3 == 0)
        id = send_write(
            way % NumPorts, a_lines[way], rand_line(), rand_partial_strb(), AllWays, part
        );
      else id = send_read(way % NumPorts, a_lines[way], rand_halves(), AllWays, part);
      run_wait(id, "hit");
      hits_expected[part]++;
    end
  end
  begin
    line_addr_t missing;
    int unsigned first_id, merged_id;
    missing  = fresh_line(set_b);
    first_id = send_read(0, missing, BothHalves, one_way(0), 3'd7);
    tick(4);
    merged_id = send_read(1, missing, BothHalves, one_way(0), 3'd7);
    run_wait(first_id, "miss");
    run_wait(merged_id, "merged read");
    contents[slot_key(set_b, 0)] = '{1'b1, missing, 3'd7, 1'b0, '0};
  end
  wait_idle(3000, ok);
  for (int part = 0; part < NumParts; part++) begin
    expect_true(hits_seen[part] - hits_base[part] == hits_expected[part], $sformatf(
                "partition %0d: %0d hits counted, %0d line requests hit",
                part,
                hits_seen[part] - hits_base[part],
                hits_expected[part]
                ));
  end
  check_occupancy("after the hits and a miss");

  // An eviction by another partition, a consume-once read, a walk and a prefill
  place(2, fresh_line(set_a), 0, 3'd2, 1'b0);
  check_occupancy("after an eviction");
  begin
    int unsigned id;
    id = send_read(3, b_lines[1], BothHalves, AllWays, 3'd0, 1'b1);
    run_wait(id, "consume-once read");
    contents[slot_key(set_b, 5)].valid = 1'b0;
  end
  check_occupancy("after a consume-once read");
  cmd = walk_cmd(MatchPart, 1'b1, 1'b1);
  cmd.part = 3'd2;
  run_walk(cmd, 4 * SetsPerSlice + 2000, cycles);
  foreach (contents[key]) if (contents[key].owner == 3'd2) contents[key].valid = 1'b0;
  check_occupancy("after invalidating partition 2");
  begin
    line_addr_t line;
    line = fresh_line(set_b);
    send_prefill(line, 3'd4, one_way(9));
    wait_prefills(pf_done_seen + 1, 2000);
    contents[slot_key(set_b, 9)] = '{1'b1, line, 3'd4, 1'b0, '0};
  end
  check_occupancy("after a prefill");
  test_end();
endtask

// Data errors: corrected reads are counted, uncorrectable ones reported with line and kind
function automatic logic [CodeBits-1:0] check_bits(int first, int second);
  logic [CodeBits-1:0] mask;
  mask = '0;
  mask[64+first] = 1'b1;
  mask[64+second] = 1'b1;
  return mask;
endfunction

function automatic bit ecc_next(ref int unsigned seen_index, input line_addr_t line,
                                input ecc_kind_e kind);
  if (seen_index >= ecc_seen.size()) return 1'b0;
  seen_index++;
  return ecc_seen[seen_index-1].line_addr == line && ecc_seen[seen_index-1].kind == kind;
endfunction

task automatic test_ecc_reports();
  int unsigned seen_index;
  int unsigned corr_base;
  int unsigned corr_expected;
  test_begin("ecc_reports");
  memory_fixed(40);
  seen_index = ecc_seen.size();
  corr_base = ecc_corr_seen;
  corr_expected = 0;
  model.error_writes_may_land = 1'b1;
  for (int round = 0; round < 4; round++) begin
    line_addr_t line, victim, walked;
    maint_cmd_t  cmd;
    int unsigned id;
    int unsigned set;
    int way, granule, cycles;
    logic [CodeBits-1:0] single;
    bit ok;

    // A single flipped bit is corrected and counted on every read of its granule
    set = rand_set();
    line = fresh_line(set);
    way = below(NumWays);
    granule = below(GranulesPerLine);
    place(0, line, way, 3'd1, round % 2 == 1);
    wait_idle(2000, ok);
    single = CodeBits'(1) << below(64);
    flip_data(set, way, granule, single);
    id = send_read(1, line, BothHalves, AllWays);
    run_wait(id, "read of a corrected granule");
    corr_expected++;
    expect_true(!done_error[id], "read of a corrected granule answered SLVERR");
    id = send_read(1, line, granule < 4 ? 2'b10 : 2'b01, AllWays);
    run_wait(id, "read of the other half");
    wait_idle(2000, ok);
    expect_true(ecc_seen.size() == seen_index, "a corrected read was reported uncorrectable");
    expect_true(
        ecc_corr_seen - corr_base == corr_expected, $sformatf(
        "%0d corrected reads counted, %0d expected", ecc_corr_seen - corr_base, corr_expected));

    // Two flipped check bits, after the single flip is undone: SLVERR on the read beat and a
    // read report
    flip_data(set, way, granule, single | check_bits(0, 1 + below(7)));
    id = send_read(2, line, BothHalves, AllWays);
    run_wait(id, "read of an uncorrectable granule");
    expect_true(done_error[id], "read of an uncorrectable granule answered OKAY");
    wait_idle(2000, ok);
    expect_true(ecc_next(seen_index, line, EccKindRead), $sformatf(
                "no read report for line %h", line));

    // A partial write over the granule: SLVERR and a partial-write report
    id = send_write(3, line, rand_line(), byte_strb(granule * 8 + below(8)), AllWays);
    run_wait(id, "partial write over an uncorrectable granule");
    expect_true(done_error[id], "partial write over an uncorrectable granule answered OKAY");
    wait_idle(2000, ok);
    expect_true(ecc_next(seen_index, line, EccKindPartial), $sformatf(
                "no partial-write report for line %h", line));

    // An eviction writes the poisoned line back and reports it
    victim = fresh_line(set);
    place(1, victim, way, 3'd1, 1'b0);
    wait_idle(3000, ok);
    expect_true(ecc_next(seen_index, line, EccKindWriteBack), $sformatf(
                "no write-back report for the evicted line %h", line));

    // A walk writes a dirty line with a bad granule back and reports it
    walked = fresh_line(set);
    place(2, walked, way, 3'd1, 1'b1);
    wait_idle(2000, ok);
    flip_data(set, way, granule, check_bits(2, 3 + below(5)));
    cmd = walk_cmd(MatchRange, 1'b1, round % 2 == 0);
    cmd.lo = walked;
    cmd.hi = walked;
    run_walk(cmd, 4 * SetsPerSlice + 2000, cycles);
    wait_idle(3000, ok);
    expect_true(ecc_next(seen_index, walked, EccKindWriteBack), $sformatf(
                "no write-back report for the walked line %h", walked));
    expect_true(ecc_seen.size() == seen_index, $sformatf(
                "%0d data error reports more than expected", ecc_seen.size() - seen_index));
    seen_index = ecc_seen.size();
    $display("%s: data error round %0d done", name, round);
  end
  model.error_writes_may_land = 1'b0;
  test_end();
endtask

// One port keeps its response credits exhausted; another port's misses still replay
task automatic test_held_credits_replays();
  test_begin("held_credits_replays");
  memory_fixed(60);
  for (int credits = 0; credits < 2; credits++) begin
    line_addr_t filler;
    int unsigned held[$];
    int unsigned others[$];
    bit ok;
    memory_fixed(200);
    filler = fresh_line(rand_set());
    prime(0, filler, AllWays);

    // Port 0 misses, then fills its response queue while the fills are out
    for (int index = 0; index < 4; index++) begin
      held.push_back(send_read(0, fresh_line(rand_set()), BothHalves, AllWays));
    end
    tick(10);
    fill_response_queue(0, filler, RspQueueDepth - credits);
    for (int index = 0; index < 12; index++) begin
      others.push_back(send_read(1 + index % 3, fresh_line(rand_set()), BothHalves, AllWays));
    end
    foreach (others[index]) begin
      wait_done(others[index], 2000, ok);
      expect_true(ok, $sformatf(
                  "credits %0d: read %0d of another port held behind port 0's response queue",
                  credits,
                  index
                  ));
    end
    foreach (held[index]) begin
      expect_true(!is_done(held[index]), "port 0 read answered without credits");
    end
    hold_drain[0] = 1'b0;
    foreach (held[index]) run_wait(held[index], "port 0 read after the release", 4000);
    $display("%s: held credits %0d done", name, credits);
  end
  test_end();
endtask

// Hits of one partition while another partition is flushed
task automatic test_hits_under_walk();
  localparam way_mask_t HotMask = 16'h8000;
  line_addr_t hot[16];
  int unsigned done_start, done_end, next;
  int unsigned walk_window_done;
  longint unsigned window_start;
  maint_cmd_t cmd;
  real alone, walking;
  bit ok;
  test_begin("hits_under_walk");
  start_empty();
  memory_fixed(60);
  for (int index = 0; index < 16; index++) begin
    hot[index] = fresh_line(index % SetsPerSlice);
    void'(send_read(3, hot[index], 2'b01, HotMask));
  end
  for (int index = 0; index < 64; index++) begin
    while (port_load(index % 3) > 24) tick();
    void'(send_write(index % 3, fresh_line(rand_set()), rand_line(), '1, 16'h7FFF, 3'd1));
  end
  wait_idle(40000, ok);

  // Hits alone
  next = 0;
  done_start = reads_done_on_port(3);
  window_start = cycle;
  while (cycle < window_start + 1000) begin
    while (port_load(3) < 12) void'(send_read(3, hot[next++%16], 2'b01, HotMask));
    tick();
  end
  done_end = reads_done_on_port(3);
  alone = real'(done_end - done_start) / 1000.0;
  wait_idle(20000, ok);

  // Hits while partition 1 is flushed; the flush of a small slice is short, so walk again
  cmd = walk_cmd(MatchPart, 1'b1, 1'b1);
  cmd.part = 3'd1;
  done_start = reads_done_on_port(3);
  window_start = cycle;
  fork
    begin
      int cycles;
      while (cycle < window_start + 1000) run_walk(cmd, 4 * SetsPerSlice + 4000, cycles);
    end
    begin
      while (cycle < window_start + 1000) begin
        while (port_load(3) < 12) void'(send_read(3, hot[next++%16], 2'b01, HotMask));
        tick();
      end
      walk_window_done = reads_done_on_port(3);
    end
  join
  walking = real'(walk_window_done - done_start) / 1000.0;
  $display("%s: hit throughput of port 3: %0.3f per cycle alone, %0.3f during flushes (%0.2f)",
           name, alone, walking, walking / alone);
  expect_true(walking >= 0.74 * alone, $sformatf(
              "hits ran at %0.3f of their rate alone during a flush", walking / alone));
  test_end();
endtask

// Requests to the lines of a flush while they wait in the read-out lane. Hits to other sets of
// the bank keep it busy, so that the lane asks for empty slots. A clean leaves the lines valid and
// the requests hit them; an invalidating clean makes them miss, and the misses must wait until
// each line is in the eviction buffer.
task automatic test_walk_pending_lines();
  localparam part_id_t WalkPart = 3'd2;
  localparam part_id_t HotPart = 3'd3;
  localparam part_id_t OtherPart = 3'd4;
  localparam int DirtyWays = 12;
  localparam int HotLines = 12;
  test_begin("walk_pending_lines");
  for (int variant = 0; variant < 2; variant++) begin
    line_addr_t walked[DirtyWays];
    line_addr_t hot[HotLines];
    int unsigned set;
    int unsigned hot_sets;
    int unsigned grants;
    int unsigned rejects;
    int unsigned pending_hits;
    int unsigned sent;
    int cycles;
    bit invalidate;
    bit walking;
    bit ok;
    maint_cmd_t cmd;
    longint unsigned since;
    invalidate = variant == 0;
    start_empty();
    memory_fixed(60);

    // Dirty lines of the flushed partition in the last set, so that no first visit of the walk
    // leaves the bank a free cycle while they are read out, and clean hot lines in other sets of
    // its bank
    set = SetsPerSlice - 1;
    for (int way = 0; way < DirtyWays; way++) begin
      walked[way] = fresh_line(set);
      place(way % NumPorts, walked[way], way, WalkPart, 1'b1);
    end
    hot_sets = SetsPerSlice / lnd_slice_pkg::NumBanks - 1;
    if (hot_sets > HotLines) hot_sets = HotLines;
    for (int index = 0; index < HotLines; index++) begin
      hot[index] =
          fresh_line((set + lnd_slice_pkg::NumBanks * (1 + index % hot_sets)) % SetsPerSlice);
      place(index % NumPorts, hot[index], DirtyWays + index / hot_sets, HotPart, 1'b0);
    end
    wait_idle(20000, ok);
    expect_true(ok, "setup did not finish");

    cmd = walk_cmd(MatchPart, 1'b1, invalidate);
    cmd.part = WalkPart;
    since = cycle;
    walking = 1'b1;
    grants = 0;
    rejects = 0;
    pending_hits = 0;
    sent = 0;
    fork
      begin
        run_walk(cmd, 4 * SetsPerSlice + 4000, cycles);
        walking = 1'b0;
      end
      begin
        int next;
        next = 0;
        while (walking) begin
          for (int port = 0; port < NumPorts; port++) begin
            if (port != 2 && port_load(port) < 12) begin
              void'(send_read(port, hot[next++%HotLines], 2'b01, AllWays, HotPart));
            end
          end
          tick();
        end
      end
      begin
        // Send reads, partial writes and consume-once reads of the walked lines while the lane
        // holds their set
        while (walking) begin
          if (u_slice.u_tag_pipe.u_readout.valid_q && port_load(2) < 4) begin
            line_addr_t line;
            line = walked[below(DirtyWays)];
            case (below(
                3
            ))
              0: void'(send_read(2, line, BothHalves, AllWays, OtherPart));
              1: void'(send_write(2, line, rand_line(), rand_partial_strb(), AllWays, OtherPart));
              default: void'(send_read(2, line, 2'b01, AllWays, OtherPart, 1'b1));
            endcase
            sent++;
          end
          tick();
        end
      end
      begin
        while (walking) begin
          if (u_slice.u_tag_pipe.out_gnt_s0) grants++;
          if (u_slice.u_tag_pipe.valid_s2_q && !u_slice.u_tag_pipe.accept_s2 &&
              u_slice.u_tag_pipe.u_decide.case_s2_q.line_wait) begin
            rejects++;
          end
          if (u_slice.u_tag_pipe.valid_s1_q && u_slice.u_tag_pipe.out_match_s1 &&
              (u_slice.u_tag_pipe.hit_s1 != '0)) begin
            pending_hits++;
          end
          tick();
        end
      end
    join
    wait_idle(40000, ok);
    expect_true(ok, "traffic did not finish after the walk");
    $display("%s: %s, %0d requests to lines in the lane, %0d hits, %0d rejects, %0d lane slots",
             name, invalidate ? "invalidating clean" : "clean", sent, pending_hits, rejects,
             grants);

    // Every walked line went to DRAM and the lane asked for slots. Valid lines in the lane were
    // hit, and with the lines invalid the misses waited.
    foreach (walked[way]) begin
      expect_true(writebacks_of_line(walked[way], since) >= 1, $sformatf(
                  "walked line %h not written back", walked[way]));
    end
    expect_true(sent > 0, "no request reached a line in the lane");
    expect_true(grants > 0, "the lane asked for no slot under a busy bank");
    if (invalidate) begin
      expect_true(rejects > 0, "no miss to a line in the lane waited");
      tick(4);
      expect_true(slice_ctrl_occ[WalkPart] == 0, $sformatf(
                  "partition %0d owns %0d lines after the invalidating clean",
                  WalkPart,
                  slice_ctrl_occ[WalkPart]
                  ));
    end else begin
      expect_true(pending_hits > 0, "no request hit a valid line in the lane");
    end
  end
  test_end();
endtask

// Read-outs of lines with a corrected granule while every port streams hits to lines with a
// corrected granule too, so that nearly every S5 cycle reports and the lane's report queue runs
// out of room. The lane's empty slots must still read every line out, and no report is lost.
task automatic test_readout_reports_under_errors();
  localparam part_id_t WalkPart = 3'd5;
  localparam part_id_t HotPart = 3'd3;
  localparam int DirtyWays = 7;
  localparam int HotLines = 12;
  localparam int HotWay = 8;
  line_addr_t walked[DirtyWays];
  line_addr_t hot[HotLines];
  int unsigned set;
  int unsigned corr_base;
  int unsigned hot_reads;
  int unsigned full_cycles;
  int cycles;
  bit walking;
  bit ok;
  maint_cmd_t cmd;
  longint unsigned since;
  test_begin("readout_reports_under_errors");
  start_empty();
  memory_fixed(40);

  // Dirty lines of the flushed partition in the last set, so that no first visit follows
  // them, and clean hot lines in other sets, each with one flipped data bit in granule 0
  set = SetsPerSlice - 1;
  for (int way = 0; way < DirtyWays; way++) begin
    walked[way] = fresh_line(set);
    place(way % NumPorts, walked[way], way, WalkPart, 1'b1);
  end
  for (int index = 0; index < HotLines; index++) begin
    hot[index] = fresh_line(index % (SetsPerSlice - 1));
    place(index % NumPorts, hot[index], HotWay, HotPart, 1'b0);
  end
  wait_idle(20000, ok);
  expect_true(ok, "setup did not finish");
  for (int way = 0; way < DirtyWays; way++) flip_data(set, way, 0, CodeBits'(1) << below(64));
  for (int index = 0; index < HotLines; index++) begin
    flip_data(set_index(hot[index]), HotWay, 0, CodeBits'(1) << below(64));
  end

  // Flush the partition while every port streams single-beat reads of the hot lines
  cmd = walk_cmd(MatchPart, 1'b1, 1'b1);
  cmd.part = WalkPart;
  corr_base = ecc_corr_seen;
  hot_reads = 0;
  full_cycles = 0;
  since = cycle;
  walking = 1'b1;
  fork
    begin
      run_walk(cmd, 4 * SetsPerSlice + 4000, cycles);
      walking = 1'b0;
    end
    begin
      int next;
      next = 0;
      while (walking) begin
        for (int port = 0; port < NumPorts; port++) begin
          if (port_load(port) < 12) begin
            void'(send_read(port, hot[next++%HotLines], 2'b01, AllWays, HotPart));
            hot_reads++;
          end
        end
        if (u_slice.u_tag_pipe.u_readout.head_valid_q && !u_slice.u_tag_pipe.u_readout.report_room)
          full_cycles++;
        tick();
      end
    end
  join
  wait_idle(20000, ok);
  expect_true(ok, "hot reads did not finish after the walk");
  $display(
      "%s: flush under corrected hits took %0d cycles, %0d hot reads, %0d cycles a way waited without report room",
      name, cycles, hot_reads, full_cycles);

  // Each read and each write-back reported its corrected granule once, and every walked line
  // reached DRAM
  expect_true(full_cycles > 0, "the lane's report queue never ran out of room");
  expect_true(ecc_corr_seen - corr_base == hot_reads + DirtyWays, $sformatf(
              "%0d corrected granules reported, %0d reads and %0d write-backs made",
              ecc_corr_seen - corr_base,
              hot_reads,
              DirtyWays
              ));
  foreach (walked[way]) begin
    expect_true(
        writebacks_of_line(walked[way], since) == 1, $sformatf(
        "walked line %h written back %0d times", walked[way], writebacks_of_line(walked[way], since)
        ));
  end
  tick(4);
  expect_true(slice_ctrl_occ[WalkPart] == 0, $sformatf(
              "partition %0d owns %0d lines after the flush", WalkPart, slice_ctrl_occ[WalkPart]));
  test_end();
endtask

// A request issued a swept number of cycles after a walk slot hands a line to the read-out lane:
// a miss into the handed-over way, a write around the cache of the handed-over line, and a read
// of it. Each must wait for the line's eviction entry where it needs it, and the data must come
// out as the model expects, so the victim choice, the line match and both ends of the pending
// window are met in every alignment.
task automatic test_walk_lane_window();
  localparam part_id_t WalkPart = 3'd6;
  localparam part_id_t OtherPart = 3'd2;
  localparam int Delays = 8;
  test_begin("walk_lane_window");
  for (int kind = 0; kind < 3; kind++) begin
    int unsigned rejects;
    rejects = 0;
    for (int delay = 0; delay < Delays; delay++) begin
      line_addr_t kept;
      line_addr_t handed;
      int unsigned set;
      int unsigned id;
      int cycles;
      int waited;
      int unsigned expected;
      bit ok;
      maint_cmd_t cmd;
      longint unsigned since;
      start_empty();
      memory_fixed(40);

      // Two dirty lines of the partition in one set: the walk slot writes way 0 back and
      // hands way 1 over
      set = rand_set();
      kept = fresh_line(set);
      handed = fresh_line(set);
      place(0, kept, 0, WalkPart, 1'b1);
      place(1, handed, 1, WalkPart, 1'b1);
      wait_idle(5000, ok);
      cmd = walk_cmd(MatchPart, 1'b1, 1'b1);
      cmd.part = WalkPart;
      since = cycle;
      fork
        run_walk(cmd, 4 * SetsPerSlice + 2000, cycles);
        begin
          waited = 0;
          while (!u_slice.u_tag_pipe.walk_out_push_s2 && waited < 4 * SetsPerSlice + 2000) begin
            tick();
            waited++;
          end
          expect_true(u_slice.u_tag_pipe.walk_out_push_s2, "the walk slot handed no line over");
          tick(delay);
          case (kind)
            0: id = send_read(2, fresh_line(set), BothHalves, one_way(1), OtherPart);
            1: id = send_write(2, handed, rand_line(), rand_partial_strb(), '0, OtherPart);
            default: id = send_read(2, handed, BothHalves, AllWays, OtherPart);
          endcase
          while (!is_done(
              id
          ) && !hung) begin
            if (u_slice.u_tag_pipe.slice_xbar_req_rewind[2]) rejects++;
            tick();
          end
        end
      join
      wait_idle(5000, ok);
      expect_true(ok, $sformatf("kind %0d delay %0d: traffic did not finish", kind, delay));

      // Both lines reached DRAM once, the write around the cache after the read-out, and a read
      // of the handed-over line returns what the model holds: the walk's data, with the write
      // around the cache over it
      expected = kind == 1 ? 2 : 1;
      expect_true(writebacks_of_line(kept, since) == 1 && writebacks_of_line(handed, since
                  ) == expected, $sformatf(
                  "kind %0d delay %0d: write-backs %0d and %0d, 1 and %0d expected",
                  kind,
                  delay,
                  writebacks_of_line(
                      kept, since
                  ),
                  writebacks_of_line(
                      handed, since
                  ),
                  expected
                  ));
      id = send_read(3, handed, BothHalves, AllWays, OtherPart);
      run_wait(id, "read of the handed-over line after the walk");
    end
    $display("%s: kind %0d over %0d delays, %0d rejects of the request", name, kind, Delays,
             rejects);
  end
  test_end();
endtask

// A flush and the refused dirty misses of three ports wait together for eviction entries, which
// free one at a time as the test hands B responses back; the entries go to both in turn, so the
// walk ends while the misses go on completing
task automatic test_walk_under_writebacks();
  localparam way_mask_t BusyMask = 16'h3FFF;
  localparam part_id_t WalkPart = 3'd6;
  localparam part_id_t BusyPart = 3'd1;
  localparam int ReleaseGap = 12;
  localparam int MissLimit = 3000;
  int background_sets;
  int walk_limit;
  int cycles;
  int unsigned busy_ids[$];
  int unsigned done_before;
  int unsigned done_in_walk;
  int unsigned full_cycles;
  int unsigned walk_cycles;
  int worst;
  bit walking;
  bit streaming;
  bit ok;
  maint_cmd_t cmd;
  longint unsigned since;
  test_begin("walk_under_writebacks");
  start_empty();
  memory_fixed(100);
  background_sets = SetsPerSlice < 16 ? SetsPerSlice : 16;
  walk_limit = 2 * SetsPerSlice + 4000;

  // Dirty lines of the flushed partition in ways 14 and 15, dirty lines of another partition in
  // the ways the ports allocate in
  for (int set = 0; set < background_sets; set++) begin
    for (int way = 14; way < NumWays; way++) begin
      place(way % NumPorts, fresh_line(set), way, WalkPart, 1'b1);
    end
  end
  for (int set = 0; set < background_sets; set++) begin
    for (int way = 0; way < 14; way++) begin
      while (port_load(way % 3) > 24) tick();
      void'(send_write(way % 3, fresh_line(set), rand_line(), '1, BusyMask, BusyPart, 1'b1));
    end
  end
  wait_idle(40000, ok);
  expect_true(ok, "setup did not finish");
  tick(4);
  expect_true(
      int'(slice_ctrl_occ[WalkPart]) == expected_occupancy(WalkPart), $sformatf(
      "partition %0d owns %0d lines after the placements", WalkPart, slice_ctrl_occ[WalkPart]));

  // Ports 0 to 2 stream full-line stash writes that miss and evict dirty lines, and B responses
  // are handed back one every few cycles. The flush starts once the eviction buffer is full, and
  // the streams go on until it is done.
  cmd = walk_cmd(MatchPart, 1'b1, 1'b1);
  cmd.part = WalkPart;
  since = cycle;
  walking = 1'b0;
  streaming = 1'b1;
  done_in_walk = 0;
  full_cycles = 0;
  walk_cycles = 0;
  hold_b = 1'b1;
  fork
    begin
      tick(400);
      walking = 1'b1;
      done_before = writes_done;
      run_walk(cmd, walk_limit, cycles);
      done_in_walk = writes_done - done_before;
      walking = 1'b0;
      streaming = 1'b0;
    end
    begin
      int gap;
      gap = 0;
      while (streaming) begin
        for (int port = 0; port < 3; port++) begin
          if (port_load(port) < 8) begin
            busy_ids.push_back(
                send_write(
                port, fresh_line(below(background_sets)), rand_line(), '1, BusyMask, BusyPart, 1'b1
                ));
          end
        end
        if (++gap == ReleaseGap) begin
          release_b_responses++;
          gap = 0;
        end
        tick();
        if (walking) begin
          walk_cycles++;
          if (u_slice.evict_tag_free_count <= 1) full_cycles++;
        end
      end
    end
  join
  hold_b = 1'b0;
  release_b_responses = 0;

  // Every miss of the streams completes within its bound
  worst = 0;
  foreach (busy_ids[index]) begin
    run_wait(busy_ids[index], "dirty miss of the streams", MissLimit);
    if (is_done(busy_ids[index]) && latency_of(busy_ids[index]) > worst) begin
      worst = latency_of(busy_ids[index]);
    end
  end
  wait_idle(20000, ok);
  $display(
      "%s: flush with one eviction entry freed every %0d cycles took %0d cycles, at most one entry free in %0d of %0d cycles, %0d misses completed meanwhile, worst miss %0d cycles",
      name, ReleaseGap, cycles, full_cycles, walk_cycles, done_in_walk, worst);
  expect_true(full_cycles * 2 >= walk_cycles, $sformatf(
              "eviction buffer full in only %0d of %0d walk cycles", full_cycles, walk_cycles));
  expect_true(
      done_in_walk * ReleaseGap * 4 >= walk_cycles, $sformatf(
      "only %0d misses completed during the %0d cycles of the flush", done_in_walk, walk_cycles));
  expect_true(worst <= MissLimit, $sformatf("a dirty miss took %0d cycles", worst));

  // Each dirty line of the partition reached DRAM once, and the partition owns nothing
  foreach (contents[key]) begin
    if (contents[key].valid && contents[key].owner == WalkPart) begin
      expect_true(writebacks_of_line(contents[key].line, since) == 1, $sformatf(
                  "flushed line %h written back %0d times",
                  contents[key].line,
                  writebacks_of_line(
                      contents[key].line, since
                  )
                  ));
      expect_true(image.read_line(contents[key].line) == contents[key].data, $sformatf(
                  "DRAM lacks the flushed line %h", contents[key].line));
    end
  end
  tick(4);
  expect_true(
      slice_ctrl_occ[WalkPart] == 0, $sformatf(
      "partition %0d still owns %0d lines after its flush", WalkPart, slice_ctrl_occ[WalkPart]));
  test_end();
endtask

// Beats of a port in its response queue or owed by committed reads, which its credits cover
function automatic int beats_owed(int port);
  int count;
  count = rsp_fill[port];
  foreach (open_reads[key]) begin
    if (open_reads[key].port == port && open_reads[key].committed) begin
      count += $countones(open_reads[key].halves & ~open_reads[key].got);
    end
  end
  return count;
endfunction

// A port streams read hits while one of its own misses waits to replay with the port's credit
// low; the replay must still take the credit
task automatic test_replay_under_hits();
  localparam int ReplayLimit = 150;
  localparam int StreamCycles = 800;
  line_addr_t hot[16];
  int hot_count;
  test_begin("replay_under_hits");
  start_empty();
  hot_count = SetsPerSlice < 16 ? SetsPerSlice : 16;
  memory_fixed(60);
  for (int index = 0; index < hot_count; index++) begin
    hot[index] = fresh_line(index);
    prime(0, hot[index], AllWays);
  end
  for (int round = 0; round < 4; round++) begin
    line_addr_t miss;
    logic [1:0] halves;
    int unsigned miss_id;
    int unsigned hot_next;
    int unsigned hits_before;
    int unsigned latency;
    int owed;
    longint unsigned start;
    longint unsigned ar_cycle;
    longint unsigned fill_cycle;
    bit ok;
    latency = 100 + 50 * round;
    memory_fixed(latency);
    halves = round == 1 ? 2'b01 : (round == 2 ? 2'b10 : BothHalves);

    // Port 0 misses, then streams single-beat hits that it drains at about 70% of a beat per
    // cycle, so every credit it returns is taken again at once by the next hit
    start = cycle;
    miss = fresh_line(rand_set());
    miss_id = send_read(0, miss, halves, AllWays);
    wait_event(ar_log, miss, start, 500, ar_cycle);
    expect_true(ar_cycle != 0, "the miss sent no fill read");
    fill_cycle = ar_cycle + latency;
    drain_stall_permille = 300;
    hits_before = reads_done_on_port(0);
    hot_next = 0;
    owed = -1;
    while (cycle < fill_cycle + StreamCycles && !hung) begin
      while (port_load(
          0
      ) < 12) begin
        void'(send_read(0, hot[hot_next%hot_count], 2'b01, AllWays));
        hot_next++;
      end
      if (cycle == fill_cycle - 5) owed = beats_owed(0);
      tick();
    end
    expect_true(owed >= RspQueueDepth - 3, $sformatf(
                "round %0d: port 0 owed only %0d beats just before the fill", round, owed));
    expect_true(is_done(miss_id) && done_cycle[miss_id] <= fill_cycle + ReplayLimit, $sformatf(
                "round %0d: read miss of port 0 %s, its fill returned at cycle %0d",
                round,
                is_done(
                    miss_id
                ) ? $sformatf(
                    "done at cycle %0d", done_cycle[miss_id]
                ) : "not done",
                fill_cycle
                ));
    drain_stall_permille = 0;
    run_wait(miss_id, "read miss of port 0 after the stream", 4000);
    wait_idle(5000, ok);
    $display(
        "%s: replay round %0d: miss done %0d cycles after its fill, %0d beats owed before it, %0d hits streamed",
        name, round, is_done(miss_id) ? int'(done_cycle[miss_id] - fill_cycle) : -1, owed,
        reads_done_on_port(0) - hits_before - 1);
    expect_true(reads_done_on_port(0) - hits_before > StreamCycles / 2, $sformatf(
                "round %0d: only %0d hits of port 0 during the stream",
                round,
                reads_done_on_port(
                    0
                ) - hits_before
                ));
  end
  test_end();
endtask
