// Cover point tests

// More requests per slice than MSHRs and eviction entries
localparam int CoverMissesPerSlice = NumMshrs + 8;
localparam int CoverWritesPerSlice = NumEvict + 8;

// Hold or release the address channels of every memory model
function automatic void cover_hold_memory(bit hold_ar, bit hold_aw);
  lnd_mem_cfg cfg;
  for (int s = 0; s < NumSlices; s++) begin
    cfg = mem_cfg(s);
    cfg.ar_stall_permille = hold_ar ? 1000 : 0;
    cfg.aw_stall_permille = hold_aw ? 1000 : 0;
  end
endfunction

// Wait for every handle of every port and release it
task automatic cover_wait_handles(ref int handles[NumPorts][$]);
  for (int port = 0; port < NumPorts; port++) begin
    for (int index = 0; index < handles[port].size(); index++) begin
      port_wait(port, handles[port][index]);
      port_release(port, handles[port][index]);
    end
  end
endtask

// Fill every MSHR of every slice with read misses while the fills are held, then fill every
// eviction entry with writes around the cache while the write-backs are held
task automatic test_cover_pools();
  part_masks_t masks;
  int handles[NumPorts][$];
  line_addr_t written[$];
  int parts[$];
  bit writes[$];
  int unsigned reads_before;
  int unsigned writes_before;
  int request;
  masks = '1;
  masks[PartEmpty] = '0;
  commit_masks(masks, 1'b0);

  // Read misses on distinct lines of every slice, spread over the ports
  cover_hold_memory(1'b1, 1'b0);
  reads_before = dram_ar_total;
  request = 0;
  for (int index = 0; index < CoverMissesPerSlice; index++) begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      int port;
      port = request % NumPorts;
      handles[port].push_back(port_request(
                              port,
                              1'b0,
                              request % 16,
                              line_address(
                                  slice, index % SetsPerSlice, 900 + index / SetsPerSlice
                              ),
                              1,
                              5,
                              BurstIncr,
                              PartAll
                              ));
      request++;
    end
  end
  repeat (800) @(posedge clk);
  check(dram_ar_total == reads_before, "no fill passed the held read address channels");
  progress("cover_pools: misses held");
  cover_hold_memory(1'b0, 1'b0);
  cover_wait_handles(handles);
  check(dram_ar_total - reads_before == NumSlices * CoverMissesPerSlice, $sformatf(
        "every miss fetched its line once, %0d fills for %0d lines",
        dram_ar_total - reads_before,
        NumSlices * CoverMissesPerSlice
        ));
  wait_quiet();

  // Whole-line writes around the cache, from a partition with an empty mask
  cover_hold_memory(1'b0, 1'b1);
  writes_before = dram_aw_total;
  request = 0;
  for (int port = 0; port < NumPorts; port++) handles[port].delete();
  for (int index = 0; index < CoverWritesPerSlice; index++) begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      logic [AddrWidth-1:0] address;
      int port;
      port = request % NumPorts;
      address = line_address(slice, index % SetsPerSlice, 950 + index / SetsPerSlice);
      written.push_back(line_of(address));
      parts.push_back(PartEmpty);
      writes.push_back(1'b0);
      handles[port].push_back(
          port_request(
          port, 1'b1, request % 16, address, 1, 5, BurstIncr, PartEmpty, 1'b1, random_line(), '1));
      request++;
    end
  end
  repeat (800) @(posedge clk);
  check(dram_aw_total == writes_before, "no write passed the held write address channels");
  progress("cover_pools: writes held");
  cover_hold_memory(1'b0, 1'b0);
  cover_wait_handles(handles);
  wait_quiet();
  check(dram_aw_total - writes_before == NumSlices * CoverWritesPerSlice, $sformatf(
        "every write around the cache reached DRAM once, %0d writes for %0d lines",
        dram_aw_total - writes_before,
        NumSlices * CoverWritesPerSlice
        ));

  // Read the written lines back from DRAM
  maint_issue(written, parts, writes);
  progress("cover_pools: done");
endtask

// Commit three times while a clean of one partition walks: once with its mask unchanged, once
// grown and once shrunk. Held write-backs keep the walk running across the commits.
task automatic test_cover_commit_walk();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  longint accept;
  longint done;
  int dirty_lines;
  int still_dirty;
  int mismatches;
  masks = maint_masks();
  maint_begin(masks);

  // Eight written lines of the partition in every set of every slice
  for (int set = 0; set < SetsPerSlice; set++) begin
    maint_add_lines(lines, parts, writes, set, 31000, MaintPart, 8, 8);
  end
  maint_issue(lines, parts, writes);
  dirty_lines = 0;
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    if (prior[index].dirty) dirty_lines++;
  end
  check(dirty_lines > NumSlices * NumEvict, $sformatf(
        "%0d dirty lines of the partition, more than the eviction entries", dirty_lines));

  // Clean the partition with the write-backs held, and commit three times
  cover_hold_memory(1'b0, 1'b1);
  maint_start(maint_word(MaintClean, 1'b0, MaintPart), accept);
  repeat (200) @(posedge clk);
  maint_expect_busy(1'b1, "clean held by its write-backs");
  masks[MaintOther] = 16'hF000;
  commit_masks(masks, 1'b0);
  maint_expect_busy(1'b1, "after a commit that keeps the mask");
  masks[MaintPart] = 16'h0FFF;
  commit_masks(masks, 1'b0);
  maint_expect_busy(1'b1, "after a commit that grows the mask");
  masks[MaintPart] = 16'h000F;
  commit_masks(masks, 1'b0);
  maint_expect_busy(1'b1, "after a commit that shrinks the mask");
  progress("cover_commit_walk: three commits during the walk");

  // Release the write-backs; every line dirty at the start is clean and in DRAM
  cover_hold_memory(1'b0, 1'b0);
  maint_wait_irq(40000 + 40 * SetsPerSlice, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr | MaintIrqReclaim, "clean across three commits");
  wait_quiet();
  still_dirty = 0;
  mismatches  = 0;
  foreach (prior[index]) begin
    if (!prior[index].dirty) continue;
    if (u_cache_probe.line_dirty(prior[index].line)) still_dirty++;
    if (maint_dram_mismatch(prior[index].line) != 0) mismatches++;
  end
  check(still_dirty == 0, $sformatf(
        "%0d lines dirty at the start of the clean still dirty", still_dirty));
  check(mismatches == 0, $sformatf("%0d cleaned lines differ in DRAM from the model", mismatches));
  $display("cover_commit_walk: %0d dirty lines cleaned in %0d cycles", dirty_lines, done - accept);
  maint_read_back(lines);
  progress("cover_commit_walk: done");
endtask

// Clean and then invalidate one partition while every port streams single-beat hits to another
// partition in the same sets, so that the walk slot is taken by its one-in-four cap
task automatic test_cover_walk_cap();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  logic [AddrWidth-1:0] hits[$];
  logic [AddrWidth-1:0] share[NumPorts][$];
  logic [1:0] ops[2];
  int mismatches;
  masks = maint_masks();
  maint_begin(masks);

  // Four written lines of the partition and four lines of partition 0 in every set
  for (int set = 0; set < SetsPerSlice; set++) begin
    maint_add_lines(lines, parts, writes, set, 32000, MaintPart, 4, 4);
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int tag = 0; tag < 4; tag++) begin
        hits.push_back(line_address(slice, set, 32100 + tag));
        share[hits.size()%NumPorts].push_back(line_address(slice, set, 32100 + tag));
      end
    end
  end
  maint_issue(lines, parts, writes);
  masters_timing(0, 100, 0);
  fork
    prewarm(0, share[0]);
    prewarm(1, share[1]);
    prewarm(2, share[2]);
    prewarm(3, share[3]);
  join
  wait_quiet();
  progress("cover_walk_cap: lines in place");

  // Run the two commands under the hit streams
  ops = '{MaintClean, MaintInvalidate};
  maint_running = 1'b1;
  fork
    while (maint_running) hit_stream(0, 200, hits);
    while (maint_running) hit_stream(1, 200, hits);
    while (maint_running) hit_stream(2, 200, hits);
    while (maint_running) hit_stream(3, 200, hits);
    begin
      repeat (300) @(posedge clk);
      foreach (ops[index]) begin
        longint accept;
        longint done;
        maint_start(maint_word(ops[index], 1'b0, MaintPart), accept);
        maint_wait_irq(40000, done);
        maint_expect_status(MaintIrqDone, MaintIrqErr | MaintIrqReclaim, maint_name(ops[index], 1'b0
                            ));
        $display("cover_walk_cap: %s done %0d cycles after the command", maint_name(
                 ops[index], 1'b0), done - accept);
      end
      maint_running = 1'b0;
    end
  join
  wait_quiet();

  // The partition is gone and DRAM holds its data
  check(u_cache_probe.owned_count(MaintPart) == 0, $sformatf(
        "the partition owns %0d lines after its invalidation", u_cache_probe.owned_count(MaintPart)
        ));
  mismatches = 0;
  foreach (lines[index]) if (maint_dram_mismatch(lines[index]) != 0) mismatches++;
  check(mismatches == 0, $sformatf(
        "%0d lines of the partition differ in DRAM from the model", mismatches));
  maint_read_back(lines);
  progress("cover_walk_cap: done");
endtask

// A dirty line of a one-way partition is evicted by a miss of its set while its write-back is
// held. Another partition then reads it, which copies it from the eviction buffer, and a
// partial write of another port to the line follows a few cycles later.
task automatic test_cover_evict_copy();
  part_masks_t masks;
  int copies;
  masks = '1;
  masks[PartOne] = 16'h0001;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks, 1'b0);
  copies = 0;
  for (int round = 0; round < 8; round++) begin
    logic [AddrWidth-1:0] victim;
    logic [AddrWidth-1:0] other;
    logic [2*DataWidth-1:0] data;
    logic [1:0] resp;
    int handles[3];
    int unsigned reads_before;
    int slice;
    slice  = round % NumSlices;
    victim = line_address(slice, 5, 7000 + 2 * round);
    other  = line_address(slice, 5, 7001 + 2 * round);
    line_write(0, victim, PartOne, random_line(), '1, resp);
    wait_quiet();

    // Evict the victim into the eviction buffer with its write-back held
    cover_hold_memory(1'b0, 1'b1);
    port_submit(0, 1'b0, 1, other, 1, 5, BurstIncr, PartOne, handles[0]);
    repeat (20) @(posedge clk);
    reads_before = dram.reads_of(line_of(victim));

    // Read it through partition 0 and write part of it from another port
    fork
      port_submit(1, 1'b0, 2, victim, 1, 5, BurstIncr, PartAll, handles[1]);
      begin
        repeat (2 + round % 4) @(posedge clk);
        port_submit(2, 1'b1, 3, victim + 40'h10, 0, 3, BurstIncr, PartAll, handles[2]);
      end
    join
    repeat (200) @(posedge clk);
    if (dram.reads_of(line_of(victim)) == reads_before) copies++;
    cover_hold_memory(1'b0, 1'b0);
    for (int port = 0; port < 3; port++) begin
      port_wait(port, handles[port]);
      port_release(port, handles[port]);
    end
    wait_quiet();
    line_read(3, victim, PartEmpty, data, resp);
    check(resp == RespOkay, $sformatf("round %0d: victim reads back OKAY", round));
  end
  $display("cover_evict_copy: %0d of 8 reads served without a DRAM read", copies);
  check(copies == 8, $sformatf(
        "every read of an evicted line took it from the eviction buffer, %0d of 8", copies));
  progress("cover_evict_copy: done");
endtask

task automatic run_cover_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "cover_pools": test_cover_pools();
    "cover_commit_walk": test_cover_commit_walk();
    "cover_walk_cap": test_cover_walk_cap();
    "cover_evict_copy": test_cover_evict_copy();
    default: found = 1'b0;
  endcase
endtask
