// Prefill, consume-once, data error and counter tests

// AxUSER bits above the partition
localparam int UserStash = 8;
localparam int UserConsume = 16;

// Register access that counts only failures, for polling loops
task automatic apb_get(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] value);
  logic slverr;
  u_apb.read(address, value, slverr);
  if (slverr) check(0, $sformatf("register read %h answers PSLVERR", address));
endtask

task automatic apb_put(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] value);
  logic slverr;
  u_apb.write(address, value, slverr);
  if (slverr) check(0, $sformatf("register write %h answers PSLVERR", address));
endtask

// Lines a partition owns, by OCCUPANCYn
task automatic read_occupancy(int part, output int lines);
  logic [ApbDataWidth-1:0] value;
  apb_get(RegOccupancy0 + ApbAddrWidth'(4 * part), value);
  check(value[31:17] == '0, $sformatf("OCCUPANCY%0d reads %h, bits above 16 zero", part, value));
  lines = int'(value[16:0]);
endtask

task automatic read_hits(int part, output longint hits);
  logic [ApbDataWidth-1:0] value;
  apb_get(RegHitCount0 + ApbAddrWidth'(4 * part), value);
  hits = longint'(value);
endtask

// At a quiet point every OCCUPANCYn equals the lines the cache probe sees partition n own
task automatic check_occupancy(string where);
  int wrong;
  int total;
`ifdef LND_GATE_NETLIST
  // A gate netlist has no arrays for the probe to read, so the counters go unchecked there
  $display("%s: OCCUPANCYn not compared, the design is a gate netlist", where);
  return;
`endif
  check(u_cache_probe.connected, "cache probe connected to the design");
  wrong = 0;
  total = 0;
  for (int part = 0; part < NumParts; part++) begin
    int lines;
    read_occupancy(part, lines);
    total += lines;
    if (lines != u_cache_probe.owned_count(part)) begin
      wrong++;
      $display("ERROR: %s: OCCUPANCY%0d reads %0d, the cache holds %0d lines of the partition",
               where, part, lines, u_cache_probe.owned_count(part));
    end
  end
  check(wrong == 0, $sformatf(
        "%s: every OCCUPANCYn matches the cache, %0d lines in all", where, total));
endtask

// Queue a prefill descriptor: base, then PF_CTRL
task automatic prefill_start(logic [AddrWidth-1:0] base, int lines, int part, output logic slverr);
  apb_put(RegPfBaseLo, {base[31:6], 6'd0});
  apb_put(RegPfBaseHi, ApbDataWidth'(base[39:32]));
  u_apb.write(RegPfCtrl, (ApbDataWidth'(part) << PfPartLsb) | ApbDataWidth'(lines), slverr);
endtask

// Queue a descriptor that must be accepted; the probe expects each line once, or none when the
// partition's mask is empty
task automatic prefill_queue(logic [AddrWidth-1:0] base, int lines, int part, bit sends = 1'b1);
  logic slverr;
  u_probes.pf_expect(line_of(base), lines, part_id_t'(part), sends);
  prefill_start(base, lines, part, slverr);
  check(!slverr, $sformatf(
        "prefill of %0d lines at %h for partition %0d accepted", lines, base, part));
endtask

// Wait for PREFILL_DONE; err is PREFILL_ERR as first seen with it. Both bits are then cleared.
// Polls leave the APB port free in between, so that other threads get their transfers in.
task automatic prefill_wait(int limit, output bit done, output bit err);
  logic [ApbDataWidth-1:0] status;
  longint start;
  start = cycle;
  done  = 1'b0;
  err   = 1'b0;
  while (cycle - start < limit) begin
    repeat (4) @(posedge clk);
    apb_get(RegIrqStatus, status);
    if (status[IrqPrefillDoneBit]) begin
      done = 1'b1;
      err  = status[IrqPrefillErrBit];
      apb_put(RegIrqStatus, (32'(1) << IrqPrefillDoneBit) | (32'(1) << IrqPrefillErrBit));
      return;
    end
    if (status[IrqPrefillErrBit]) begin
      check(0, "PREFILL_ERR set before PREFILL_DONE");
      apb_put(RegIrqStatus, 32'(1) << IrqPrefillErrBit);
    end
  end
endtask

// One descriptor start to finish, with the expected error flag
task automatic prefill_run(logic [AddrWidth-1:0] base, int lines, int part, bit expect_err,
                           string what, bit sends = 1'b1);
  bit done;
  bit err;
  prefill_queue(base, lines, part, sends);
  prefill_wait(400 * lines + 4000, done, err);
  check(done, $sformatf("%s: PREFILL_DONE set", what));
  check(err == expect_err, $sformatf(
        "%s: PREFILL_ERR %0d with PREFILL_DONE, expected %0d", what, err, expect_err));
endtask

// Wait until STATUS shows no prefill queued or running
task automatic prefill_idle(int limit);
  logic [ApbDataWidth-1:0] status;
  longint start;
  start = cycle;
  do begin
    repeat (4) @(posedge clk);
    apb_get(RegStatus, status);
  end while (status[StatusPrefillBusyBit] && cycle - start < limit);
  check(!status[StatusPrefillBusyBit], "STATUS.PREFILL_BUSY clears");
endtask

// Lines of the memory side read for each line of a range
function automatic void dram_reads_of_range(logic [AddrWidth-1:0] base, int lines,
                                            ref int unsigned reads[$]);
  reads.delete();
  for (int index = 0; index < lines; index++) begin
    reads.push_back(dram.reads_of(line_of(base) + line_addr_t'(index)));
  end
endfunction

// Fill the cache sets of a list of lines with fresh misses until every old line has left
task automatic thrash_sets(logic [AddrWidth-1:0] lines[$], int part, int per_set);
  int done[string];
  int handles[NumPorts][$];
  int count;
  count = 0;
  foreach (lines[index]) begin
    string key;
    line_addr_t line;
    line = line_of(lines[index]);
    key  = $sformatf("%0d.%0d", slice_of(line), set_of(line, SetBits));
    if (done.exists(key)) continue;
    done[key] = 1;
    for (int tag = 0; tag < per_set; tag++) begin
      int port;
      port = count % NumPorts;
      handles[port].push_back(port_request(
                              port,
                              1'b0,
                              count % 16,
                              line_address(
                                  slice_of(line), set_of(line, SetBits), 40000 + tag
                              ),
                              1,
                              5,
                              BurstIncr,
                              part,
                              1'b0,
                              '0,
                              '0,
                              1'b0
                              ));
      count++;
      while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
    end
  end
  for (int port = 0; port < NumPorts; port++) port_wait_idle(port);
endtask

// Prefill over dirty and clean lines of every slice: clean lines are fetched once, dirty ones
// stay dirty and are never written back by the prefill; then a prefill under traffic
task automatic test_prefill();
  part_masks_t masks;
  logic [AddrWidth-1:0] base;
  logic [AddrWidth-1:0] dirty[$];
  line_data_t dirty_data[line_addr_t];
  int unsigned reads_before[$];
  int unsigned reads_after[$];
  int unsigned writes_before;
  int occupancy_before[NumParts];
  int occupancy_after[NumParts];
  int lines;
  int clean;
  int wrong;
  int present_count;
  logic [1:0] resp;
  require_probes();
  u_probes.pf_check_epochs = 1'b1;
  masks = '1;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);

  // Every seventh line of the range written whole, so dirty in the cache
  base  = 40'h0040_0000;
  lines = 224;
  for (int index = 3; index < lines; index += 7) begin
    logic [AddrWidth-1:0] address;
    line_data_t data;
    address = base + AddrWidth'(LineBytes * index);
    data = random_line();
    line_write(index % NumPorts, address, PartLow, data, '1, resp);
    check(resp == RespOkay, $sformatf("write of line %h answered OKAY", address));
    dirty.push_back(address);
    dirty_data[line_of(address)] = data;
  end
  wait_quiet();
  for (int part = 0; part < NumParts; part++) read_occupancy(part, occupancy_before[part]);
  dram_reads_of_range(base, lines, reads_before);
  writes_before = dram_aw_total;

  // The range covers consecutive lines, so every slice
  prefill_run(base, lines, PartHigh, 1'b0, "prefill over dirty lines");
  wait_quiet();
  progress("prefill: range over dirty lines done");
  for (int slice = 0; slice < NumSlices; slice++) begin
    check(u_probes.pf_sent_slice[slice] >= lines / NumSlices - 2, $sformatf(
          "slice %0d received %0d prefill lines", slice, u_probes.pf_sent_slice[slice]));
  end
  check(dram_aw_total == writes_before, $sformatf(
        "the prefill wrote nothing to DRAM, %0d write-backs", dram_aw_total - writes_before));
  dram_reads_of_range(base, lines, reads_after);
  wrong = 0;
  clean = 0;
  for (int index = 0; index < lines; index++) begin
    bit is_dirty;
    is_dirty = dirty_data.exists(line_of(base) + line_addr_t'(index));
    if (!is_dirty) clean++;
    if (reads_after[index] != reads_before[index] + (is_dirty ? 0 : 1)) begin
      wrong++;
      if (wrong <= 4) begin
        $display("ERROR: prefill line %0d (%s) read %0d times from DRAM", index,
                 is_dirty ? "dirty" : "clean", reads_after[index] - reads_before[index]);
      end
    end
  end
  check(wrong == 0, $sformatf(
        "each clean line fetched once and no dirty line fetched, %0d lines differ", wrong));
  for (int part = 0; part < NumParts; part++) read_occupancy(part, occupancy_after[part]);
  check(occupancy_after[PartHigh] == occupancy_before[PartHigh] + clean, $sformatf(
        "OCCUPANCY%0d rose by the %0d fetched lines, from %0d to %0d",
        PartHigh,
        clean,
        occupancy_before[PartHigh],
        occupancy_after[PartHigh]
        ));
  check(occupancy_after[PartLow] == occupancy_before[PartLow], $sformatf(
        "OCCUPANCY%0d of the dirty lines unchanged, %0d then %0d",
        PartLow,
        occupancy_before[PartLow],
        occupancy_after[PartLow]
        ));

  // The dirty lines are cached and dirty, and every line is in the cache
  wrong = 0;
  foreach (dirty[index]) begin
    wrong += !(u_cache_probe.line_cached(line_of(dirty[index])) &&
               u_cache_probe.line_dirty(line_of(dirty[index])));
  end
  check(wrong == 0, $sformatf("the cache probe sees every dirty line still dirty, %0d not", wrong));
  check_occupancy("prefill");
  present_count = 0;
  for (int index = 0; index < lines; index += 3) begin
    bit present;
    line_present(index % NumPorts, PartEmpty, base + AddrWidth'(LineBytes * index), present);
    present_count += present;
  end
  check(present_count == (lines + 2) / 3, $sformatf(
        "prefilled lines are in the cache, %0d of %0d", present_count, (lines + 2) / 3));

  // The dirty lines are still dirty: forced out, each is written to DRAM with its data
  writes_before = dram_aw_total;
  thrash_sets(dirty, PartAll, 96);
  wait_quiet();
  wrong = 0;
  present_count = 0;
  foreach (dirty[index]) begin
    bit present;
    if (dram.read_line(line_of(dirty[index])) != dirty_data[line_of(dirty[index])]) wrong++;
    line_present(index % NumPorts, PartEmpty, dirty[index], present);
    present_count += present;
  end
  check(present_count == 0, $sformatf("the dirty lines were forced out, %0d stayed", present_count
        ));
  check(wrong == 0, $sformatf(
        "every dirty line reached DRAM with its data when forced out, %0d did not", wrong));
  progress("prefill: dirty lines written back when forced out");

  // A prefill under reads and writes of its range from the other ports
  base = 40'h0050_0000;
  masters_timing(20, 80, 0);
  for (int p = 1; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_parts = 8'h07)
    `LND_PORT(p, cfg_stash_pct = 10)
    `LND_PORT(p, cfg_consume_pct = 10)
    `LND_PORT(p, cfg_max_len = 7)
  end
  fork
    prefill_run(base, 256, PartWide, 1'b0, "prefill under traffic");
    port_traffic(1, 150, base, 40'h4000);
    port_traffic(2, 150, base, 40'h4000);
    port_traffic(3, 150, base, 40'h4000);
  join
  masters_timing(0, 100, 0);
  wait_quiet();
  progress("prefill: done");
endtask

// Descriptor queue: LINES zero and a full queue are refused and queue nothing; the limit of 8
// unfinished lines per slice, and one slow slice does not hold back the others
task automatic test_prefill_queue();
  logic [ApbDataWidth-1:0] status;
  logic slverr;
  logic [AddrWidth-1:0] base;
  logic [AddrWidth-1:0] refused;
  int unsigned reads_before;
  int unsigned reads[$];
  int dones;
  int errs;
  int wrong;
  int open_max[NumSlices];
  bit busy;
  longint start;
  lnd_mem_cfg cfg;
  require_probes();

  // LINES zero at idle
  reads_before = dram_ar_total;
  prefill_start(40'h0060_0000, 0, PartAll, slverr);
  check(slverr, "PF_CTRL with LINES zero answers PSLVERR");
  repeat (200) @(posedge clk);
  apb_get(RegStatus, status);
  check(!status[StatusPrefillBusyBit] && !status[StatusPrefillFullBit], $sformatf(
        "nothing queued by LINES zero, STATUS %h", status));
  apb_get(RegIrqStatus, status);
  check(!status[IrqPrefillDoneBit], "no PREFILL_DONE for a refused descriptor");
  check(dram_ar_total == reads_before, "a refused descriptor reads nothing");

  // Four long descriptors fill the queue; a fifth and a LINES-zero write are refused
  memory_latency(150, 200);
  base = 40'h0060_0000;
  for (int index = 0; index < 4; index++) begin
    prefill_queue(base + AddrWidth'(index * 128 * LineBytes), 128, PartAll);
  end
  apb_get(RegStatus, status);
  check(status[StatusPrefillBusyBit] && status[StatusPrefillFullBit], $sformatf(
        "STATUS shows PREFILL_BUSY and PREFILL_FULL with four descriptors queued, reads %h", status
        ));
  refused = 40'h0070_0000;
  prefill_start(refused, 16, PartAll, slverr);
  check(slverr, "a fifth descriptor answers PSLVERR");
  prefill_start(refused, 0, PartAll, slverr);
  check(slverr, "LINES zero on a full queue answers PSLVERR");

  // Four PREFILL_DONE, in order, and FULL clears after the first
  dones = 0;
  errs  = 0;
  busy  = 1'b1;
  start = cycle;
  while (busy && cycle - start < 200_000) begin
    bit done;
    bit err;
    prefill_wait(200_000, done, err);
    if (!done) break;
    dones++;
    errs += err;
    apb_get(RegStatus, status);
    if (dones == 1) begin
      check(!status[StatusPrefillFullBit], $sformatf(
            "PREFILL_FULL clear once the first descriptor is done, STATUS %h", status));
    end
    busy = status[StatusPrefillBusyBit];
  end
  check(dones == 4, $sformatf("four PREFILL_DONE for four queued descriptors, %0d seen", dones));
  check(errs == 0, "no PREFILL_ERR");
  wait_quiet();
  dram_reads_of_range(refused, 16, reads);
  wrong = 0;
  foreach (reads[index]) wrong += reads[index] != 0;
  check(wrong == 0, $sformatf("the refused descriptor's lines were never read, %0d were", wrong));
  dram_reads_of_range(base, 4 * 128, reads);
  wrong = 0;
  foreach (reads[index]) wrong += reads[index] != 1;
  check(wrong == 0, $sformatf("each queued line read once, %0d lines differ", wrong));
  progress("prefill_queue: full queue done");

  // At most 8 prefill fills in flight in each slice, with nothing else running
  memory_latency(60, 200);
  base = 40'h0080_0000;
  foreach (open_max[s]) open_max[s] = 0;
  fork
    prefill_run(base, 256, PartAll, 1'b0, "prefill of 256 lines");
    begin
      repeat (2) @(posedge clk);
      while (u_probes.pf_unsent() > 0 || !memory_idle()) begin
        @(posedge clk);
        for (int s = 0; s < NumSlices; s++) begin
          if (mem_reads_open[s] > open_max[s]) open_max[s] = mem_reads_open[s];
        end
      end
    end
  join
  $display("prefill_queue: most prefill fills in flight per slice %0d %0d %0d %0d", open_max[0],
           open_max[1], open_max[2], open_max[3]);
  for (int s = 0; s < NumSlices; s++) begin
    check(open_max[s] <= 8 && open_max[s] > 0, $sformatf(
          "slice %0d had %0d prefill fills in flight, 1 to 8", s, open_max[s]));
  end

  // Slice 0's memory answers after 1,500 cycles; the other slices' lines are fetched meanwhile
  wait_quiet();
  memory_latency(60, 60);
  cfg = mem_cfg(0);
  cfg.latency_min = 1500;
  cfg.latency_max = 1500;
  base = 40'h0090_0000;
  fork
    prefill_run(base, 128, PartAll, 1'b0, "prefill with one slow slice");
    begin
      longint first;
      int others;
      int others_read;
      first = cycle;
      repeat (1200) @(posedge clk);
      others = 0;
      others_read = 0;
      for (int index = 0; index < 128; index++) begin
        line_addr_t line;
        line = line_of(base) + line_addr_t'(index);
        if (slice_of(line) == 0) continue;
        others++;
        others_read += dram.reads_of(line) != 0;
      end
      $display("prefill_queue: %0d of %0d lines of the other slices fetched while slice 0 waited",
               others_read, others);
      check(others_read == others, $sformatf(
            "a slow slice does not hold back the others, %0d of %0d of their lines fetched",
            others_read,
            others
            ));
    end
  join
  memory_latency(60, 200);
  progress("prefill_queue: done");
endtask

// Prefill rate, lines per cycle from the PF_CTRL write to PREFILL_DONE, on an idle cache
task automatic test_prefill_rate();
  int lines;
  real rate[3];
  int unsigned low[3];
  int unsigned high[3];
  longint took[3];
  require_probes();
  if (!$value$plusargs("prefill_lines=%d", lines)) lines = 512;
  low  = '{60, 60, 200};
  high = '{200, 60, 200};
  apb_put(RegIrqEnable, 32'(1) << IrqPrefillDoneBit);
  for (int round = 0; round < 3; round++) begin
    logic [AddrWidth-1:0] base;
    logic slverr;
    longint start;
    bit done;
    bit err;
    base = 40'h0100_0000 + AddrWidth'(round) * 40'h0010_0000;
    memory_latency(low[round], high[round]);
    u_probes.pf_expect(line_of(base), lines, PartAll, 1'b1);
    prefill_start(base, lines, PartAll, slverr);
    start = u_apb.last_complete_cycle;
    check(!slverr, "rate descriptor accepted");
    while (irq !== 1'b1 && cycle - start < 400 * lines) @(posedge clk);
    took[round] = cycle - start;
    check(irq === 1'b1, "irq rises with PREFILL_DONE");
    prefill_wait(1000, done, err);
    check(done && !err, "PREFILL_DONE without PREFILL_ERR");
    rate[round] = real'(lines) / real'(took[round]);
    $display(
        "prefill_rate: %0d lines in %0d cycles, %0.3f lines per cycle, memory latency %0d to %0d",
        lines, took[round], rate[round], low[round], high[round]);
    wait_quiet();

    // Eight lines in flight per slice bound the rate at the shortest latency
    check(rate[round] <= 32.0 / real'(low[round]) + 0.01, $sformatf(
          "rate %0.3f within 8 lines per slice in flight at %0d cycles", rate[round], low[round]));
  end
  apb_put(RegIrqEnable, 0);
  memory_latency(60, 200);
  $display(
      "prefill_rate: figure %0.3f lines per cycle at 60 to 200 cycles (%0.3f at 60, %0.3f at 200)",
      rate[0], rate[1], rate[2]);
  progress("prefill_rate: done");
endtask

// A prefill whose fill fails sets PREFILL_ERR with PREFILL_DONE and installs nothing; an empty
// mask finishes without reading DRAM
task automatic test_prefill_error();
  part_masks_t masks;
  logic [AddrWidth-1:0] base;
  logic [AddrWidth-1:0] failed_line;
  logic [2*DataWidth-1:0] data;
  logic [1:0] resp;
  int unsigned reads_before;
  int unsigned fills_before;
  int occupancy_before;
  int occupancy_after;
  int present_count;
  bit present;
  require_probes();
  u_probes.pf_check_epochs = 1'b1;
  masks = '1;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);

  // One line of 32 fails its fill
  base = 40'h0110_0000;
  failed_line = base + AddrWidth'(5 * LineBytes);
  dram.read_error_lines[line_of(failed_line)] = 1;
  read_occupancy(PartWide, occupancy_before);
  prefill_run(base, 32, PartWide, 1'b1, "prefill with a failed fill");
  wait_quiet();
  read_occupancy(PartWide, occupancy_after);
  check(occupancy_after == occupancy_before + 31, $sformatf(
        "OCCUPANCY%0d rose by 31 of 32 lines, from %0d to %0d",
        PartWide,
        occupancy_before,
        occupancy_after
        ));
  line_present(1, PartEmpty, failed_line, present);
  check(!present, "the line whose fill failed is not in the cache");
  reads_before = dram.reads_of(line_of(failed_line));
  line_read(2, failed_line, PartAll, data, resp);
  check(resp == RespOkay && dram.reads_of(line_of(failed_line)) == reads_before + 1,
        "a later read fetches the failed line again and answers OKAY");
  present_count = 0;
  for (int index = 0; index < 32; index++) begin
    if (index == 5) continue;
    line_present(index % NumPorts, PartEmpty, base + AddrWidth'(LineBytes * index), present);
    present_count += present;
  end
  check(present_count == 31, $sformatf("the other 31 lines are in the cache, %0d are", present_count
        ));

  // The next descriptor has no error
  prefill_run(base + 40'h1000, 32, PartWide, 1'b0, "prefill after the failed one");

  // An empty mask finishes without a DRAM read
  wait_quiet();
  fills_before = dram_ar_total;
  read_occupancy(PartEmpty, occupancy_before);
  prefill_run(base + 40'h2000, 48, PartEmpty, 1'b0, "prefill into an empty mask", 1'b0);
  repeat (100) @(posedge clk);
  check(dram_ar_total == fills_before, $sformatf(
        "an empty-mask prefill reads nothing from DRAM, %0d reads", dram_ar_total - fills_before));
  read_occupancy(PartEmpty, occupancy_after);
  check(occupancy_after == occupancy_before, "an empty-mask prefill installs nothing");

  // An empty-mask descriptor queued behind a normal one, both done in order
  fork
    begin
      bit done;
      bit err;
      prefill_queue(base + 40'h3000, 64, PartWide);
      prefill_queue(base + 40'h4000, 64, PartEmpty, 1'b0);
      prefill_wait(100_000, done, err);
      check(done && !err, "first of two queued descriptors done");
      prefill_wait(100_000, done, err);
      check(done && !err, "empty-mask descriptor behind it done");
    end
  join
  prefill_idle(10_000);
  progress("prefill_error: done");
endtask

// Commits with reclaim during a long prefill: every line carries the active mask of its send
// cycle and allocates inside it
task automatic test_prefill_reclaim();
  part_masks_t masks;
  way_mask_t choices[4];
  logic [ApbDataWidth-1:0] status;
  int commits;
  bit running;
  bit done;
  bit err;
  require_probes();
  u_probes.pf_check_epochs = 1'b1;
  masks = '1;
  masks[PartLow] = 16'h00FF;
  masks[PartHigh] = 16'hFF00;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);
  apb_put(RegShadowReclaim, 32'(1) << PartLow);
  choices = '{16'h000F, 16'h00F0, 16'h0F0F, 16'h3C00};
  memory_latency(100, 200);

  // Long descriptor, commits every few hundred cycles, traffic of other partitions
  for (int p = 1; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_parts = 8'h05)
    `LND_PORT(p, cfg_max_len = 7)
  end
  running = 1'b1;
  commits = 0;
  fork
    begin
      prefill_queue(40'h0200_0000, 900, PartLow);
      prefill_wait(1_000_000, done, err);
      running = 1'b0;
    end
    begin
      while (running) begin
        repeat ($urandom_range(400, 150)) @(posedge clk);
        if (!running) break;
        masks[PartLow] = choices[commits%4];
        commit_masks(masks, commits % 2 == 0);
        commits++;
      end
    end
    port_traffic(1, 200, 40'h0300_0000, 40'h0001_0000);
    port_traffic(2, 200, 40'h0300_0000, 40'h0001_0000);
  join
  check(done && !err, "the long prefill finished without error");
  check(commits >= 4, $sformatf("%0d commits with reclaim during the prefill", commits));

  // Reclaims finish
  begin
    longint start;
    start = cycle;
    do apb_get(RegStatus, status); while (status[StatusMaintBusyBit] && cycle - start < 100_000);
    check(!status[StatusMaintBusyBit], "STATUS.MAINT_BUSY clears after the reclaims");
    apb_get(RegIrqStatus, status);
    check(status[IrqReclaimDoneBit], "IRQ_STATUS.RECLAIM_DONE set");
    check(!status[IrqMaintErrBit], "no MAINT_ERR");
    apb_put(RegIrqStatus, '1);
  end
  wait_quiet();
  $display("prefill_reclaim: %0d commits, %0d prefill lines sent, %0d prefill allocations checked",
           commits, u_probes.pf_sent, u_probes.pf_allocations);
  check(u_probes.pf_allocations > 100, "the prefill allocated lines across the commits");
  apb_put(RegShadowReclaim, 0);
  memory_latency(60, 200);
  progress("prefill_reclaim: done");
endtask

// A prefill and a clean command written in the first cycles after the reset release wait for the
// clear; nothing reaches DRAM before the slave ports open, and no write-back at all
task automatic test_prefill_first_cycles();
  logic [AddrWidth-1:0] base;
  longint written[3];
  logic slverr;
  logic [ApbDataWidth-1:0] status;
  int unsigned reads[$];
  int wrong;
  require_probes();
  base = 40'h0120_0000;
  for (int round = 0; round < 2; round++) begin
    longint first_mem;
    int unsigned writes_before;
    bit prefill_seen;
    bit maint_seen;
    longint start;
    wait_quiet();
    apply_reset(3, 0, 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    writes_before = dram_aw_total;

    // First transfers after the synchronized release
    u_apb.write(RegPfBaseLo, {base[31:6], 6'd0}, slverr);
    written[0] = u_apb.last_complete_cycle;
    check(!slverr, "PF_BASE_LO written right after reset");
    u_probes.pf_expect(line_of(base), 64, PartAll, 1'b1);
    u_apb.write(RegPfCtrl, 32'd64, slverr);
    written[1] = u_apb.last_complete_cycle;
    check(!slverr, "PF_CTRL written right after reset is accepted");
    u_apb.write(RegMaintCmd, 32'h1, slverr);
    written[2] = u_apb.last_complete_cycle;
    check(!slverr, "MAINT_CMD clean of partition 0 written right after reset is accepted");
    $display("prefill_first_cycles: writes done %0d, %0d and %0d cycles after the release",
             written[0] - reset_release_cycle, written[1] - reset_release_cycle,
             written[2] - reset_release_cycle);
    first_mem = -1;
    fork
      wait_ports_open();
      while (first_mem < 0 && s_axi_arready[0] !== 1'b1) begin
        @(posedge clk);
        if (m_axi_arvalid != '0 || m_axi_awvalid != '0) first_mem = cycle;
      end
    join
    $display("prefill_first_cycles: slave ports open %0d cycles after the release",
             ready_rise_cycle - reset_release_cycle);
    if (SetsPerSlice >= 64) begin
      check(written[2] < ready_rise_cycle, "both commands written before the slices were clear");
    end
    check(first_mem < 0, $sformatf(
          "no memory-side request before the slave ports opened (first at %0d, ports at %0d)",
          first_mem,
          ready_rise_cycle
          ));
    check(
        u_probes.pf_first_send < 0 || u_probes.pf_first_send >= reset_release_cycle +
          longint'(SetsPerSlice),
        $sformatf(
        "first prefill line sent %0d cycles after the release, after the clear",
        u_probes.pf_first_send - reset_release_cycle
        ));

    // Both finish; the clean of an empty cache writes nothing
    prefill_seen = 1'b0;
    maint_seen = 1'b0;
    start = cycle;
    while (!(prefill_seen && maint_seen) && cycle - start < 100_000) begin
      apb_get(RegIrqStatus, status);
      prefill_seen |= status[IrqPrefillDoneBit];
      maint_seen |= status[IrqMaintDoneBit];
    end
    check(prefill_seen && !status[IrqPrefillErrBit], "PREFILL_DONE without PREFILL_ERR");
    check(maint_seen && !status[IrqMaintErrBit], "MAINT_DONE without MAINT_ERR");
    apb_put(RegIrqStatus, '1);
    wait_quiet();
    check(u_probes.pf_first_send >= reset_release_cycle + longint'(SetsPerSlice), $sformatf(
          "first prefill line sent %0d cycles after the release, after the clear",
          u_probes.pf_first_send - reset_release_cycle
          ));
    check(dram_aw_total == writes_before, $sformatf(
          "no write-back after the reset, %0d seen", dram_aw_total - writes_before));
    dram_reads_of_range(base, 64, reads);
    wrong = 0;
    foreach (reads[index]) wrong += reads[index] != 1;
    check(wrong == 0, $sformatf("each prefilled line read once from DRAM, %0d lines differ", wrong
          ));
    begin
      part_masks_t masks;
      masks = '1;
      masks[PartEmpty] = 16'h0000;
      commit_masks(masks);
    end
    wrong = 0;
    foreach (reads[index]) begin
      bit present;
      line_present(index % NumPorts, PartEmpty, base + AddrWidth'(LineBytes * index), present);
      wrong += !present;
    end
    check(wrong == 0, $sformatf("every prefilled line in the cache, %0d missing", wrong));
    base += 40'h1_0000;
    progress($sformatf("prefill_first_cycles: reset %0d", round));
  end
endtask

// A consume-once read racing a partial write from another port: the write either precedes the
// read, which returns it and drops it, or follows it and stays
task automatic test_consume_race();
  int saw[2];
  int missed[2];
  int wrong;
  string variant_name[2];
  variant_name = '{"dirty hit", "merged into a fill"};
  saw = '{0, 0};
  missed = '{0, 0};
  wrong = 0;
  memory_latency(100, 100);
  for (int variant = 0; variant < 2; variant++) begin
    for (int trial = 0; trial < 36; trial++) begin
      logic [AddrWidth-1:0] address;
      logic [2*DataWidth-1:0] dirty;
      logic [2*DataWidth-1:0] patch;
      logic [2*StrbWidth-1:0] patch_strb;
      line_data_t dram_before;
      line_data_t expected;
      logic [2*DataWidth-1:0] later;
      logic [1:0] resp;
      int unsigned writes_before;
      int offset;
      int handles[3];
      bit saw_patch;
      bit kept_rest;
      address = line_address(trial % NumSlices, 2 + trial % 8, 21000 + 100 * variant + trial);
      dram_before = dram.read_line(line_of(address));
      patch = '0;
      patch_strb = '0;
      for (int index = 24; index < 28; index++) begin
        patch[index*8+:8] = 8'hA0 + 8'(index + trial);
        patch_strb[index] = 1'b1;
      end

      // Hit: the line is dirty in the cache. Merge: a read of another port has just missed.
      dirty = dram_before;
      if (variant == 0) begin
        dirty = random_line();
        line_write(0, address, PartAll, dirty, '1, resp);
        offset = 2 * trial - 30;
      end else begin
        handles[0] = port_request(0, 1'b0, 7, address, 1, 5, BurstIncr, PartAll);
        offset = 5 * trial - 20;
      end
      if (variant == 0) wait_quiet();
      writes_before = dram.writes_of(line_of(address));
      fork
        begin
          repeat ((variant == 1 ? 10 : 0) + (offset < 0 ? -offset : 0)) @(posedge clk);
          handles[1] = port_request(1, 1'b0, 9, address, 1, 5, BurstIncr, PartAll | UserConsume);
        end
        begin
          repeat ((variant == 1 ? 10 : 0) + (offset > 0 ? offset : 0)) @(posedge clk);
          handles[2] =
              port_request(2, 1'b1, 11, address, 1, 5, BurstIncr, PartAll, 1'b1, patch, patch_strb);
        end
      join
      if (variant == 1) port_wait(0, handles[0]);
      port_wait(1, handles[1]);
      port_wait(2, handles[2]);
      check(
          port_results[1][handles[1]].resp == RespOkay && port_results[2][handles[2]].resp ==
            RespOkay,
          "consume-once read and partial write answered OKAY");

      // The read sees the line as it was, with or without the write
      saw_patch = 1'b1;
      kept_rest = 1'b1;
      for (int index = 0; index < LineBytes; index++) begin
        logic [7:0] value;
        value = port_results[1][handles[1]].data[index*8+:8];
        if (patch_strb[index]) saw_patch &= value == patch[index*8+:8];
        else kept_rest &= value == dirty[index*8+:8];
      end
      check(kept_rest, $sformatf("consume-once read of %h returns the line's other bytes", address
            ));
      wait_quiet();

      // Afterwards the line reads what DRAM held, with the write only if it followed the read
      expected = dram_before;
      if (!saw_patch) begin
        for (int index = 0; index < LineBytes; index++) begin
          if (patch_strb[index]) expected[index*8+:8] = patch[index*8+:8];
        end
      end
      line_read(3, address, PartAll, later, resp);
      if (later != expected || resp != RespOkay) begin
        wrong++;
        $display(
            "ERROR: consume-once race on %h, %s variant, write at %0d: read %s the write, then the line reads %s",
            address, variant_name[variant], offset, saw_patch ? "saw" : "missed",
            later == dram_before ? "DRAM" : "something else");
      end
      check(dram.writes_of(line_of(address)) == writes_before,
            "the consume-once read wrote nothing back");
      if (saw_patch) saw[variant]++;
      else missed[variant]++;
      if (variant == 1) port_release(0, handles[0]);
      port_release(1, handles[1]);
      port_release(2, handles[2]);
    end
    $display(
        "consume_race: variant %0d (%s), the read saw the write in %0d trials and missed it in %0d",
        variant, variant_name[variant], saw[variant], missed[variant]);
  end
  check(wrong == 0, $sformatf(
        "after each race the line reads DRAM, plus the write exactly when the read missed it; %0d did not",
        wrong
        ));
  check(saw[0] > 0 && missed[0] > 0 && saw[1] > 0 && missed[1] > 0,
        "both orders seen in each variant of the sweep");
  $display("consume_race: model placed %0d writes before a drop, %0d after, %0d open",
           model.drop_orders_before, model.drop_orders_after, model.drop_orders_open);
  memory_latency(60, 200);
  progress("consume_race: done");
endtask

// Expected ECC log after one error
task automatic expect_ecc_log(logic [AddrWidth-1:0] address, int kind, int count, string what);
  logic [ApbDataWidth-1:0] value;
  expect_reg(RegEccErrAddrLo, {address[31:6], 6'd0}, {what, ": ECC_ERR_ADDR_LO"});
  expect_reg(RegEccErrAddrHi, (ApbDataWidth'(kind) << EccKindLsb) | ApbDataWidth'(address[39:32]), {
             what, ": ECC_ERR_ADDR_HI with the kind"});
  expect_reg(RegEccErrCount, ApbDataWidth'(count), {what, ": ECC_ERR_COUNT"});
  apb_get(RegIrqStatus, value);
  check(value[IrqEccErrBit], {what, ": IRQ_STATUS.ECC_ERR set"});
  check(irq === 1'b1, {what, ": irq high with ECC_ERR enabled"});
endtask

task automatic clear_ecc_log();
  apb_put(RegIrqStatus, 32'(1) << IrqEccErrBit);
  repeat (2) @(posedge clk);
  expect_reg(RegEccErrCount, 0, "ECC_ERR_COUNT cleared with IRQ_STATUS.ECC_ERR");
  expect_reg(RegEccErrAddrLo, 0, "ECC_ERR_ADDR_LO cleared");
  check(irq === 1'b0, "irq low after the ECC log is cleared");
endtask

// Write a line into the one-way partition, so into way 0, and return its data
task automatic ecc_line(int port, logic [AddrWidth-1:0] address, output line_data_t data);
  logic [1:0] resp;
  data = random_line();
  line_write(port, address, PartOne, data, '1, resp);
  check(resp == RespOkay, "line written into the one-way partition");
  wait_quiet();
endtask

// Flip data bits of one granule of a line held in way 0 and tell the model what it now holds
task automatic ecc_flip(logic [AddrWidth-1:0] address, int granule, logic [63:0] bits,
                        inout line_data_t data);
  line_strb_t strb;
  flip_data_bits(int'(slice_of(line_of(address))), int'(set_of(line_of(address), SetBits)), 0,
                 granule, {8'd0, bits});
  data[granule*64+:64] ^= bits;
  strb = '0;
  strb[granule*8+:8] = '1;
  model.stored_bytes(line_of(address), data, strb, cycle_t'(cycle));
endtask

// Data errors: a double-bit error on a read, a corrected single-bit error, a double-bit error
// on a dirty victim written back, and a partial write over a bad granule
task automatic test_ecc();
  part_masks_t masks;
  logic [AddrWidth-1:0] address;
  line_data_t data;
  line_data_t stored;
  logic [2*DataWidth-1:0] back;
  logic [1:0] resp;
  logic [ApbDataWidth-1:0] value;
  int handle;
  int unsigned reads_before;
  int unsigned writes_before;
  require_probes();
  masks = '1;
  masks[PartOne] = 16'h0001;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);
  apb_put(RegIrqStatus, '1);
  apb_put(RegIrqEnable, 32'(1) << IrqEccErrBit);
  expect_reg(RegEccErrCount, 0, "ECC_ERR_COUNT zero at the start");
  expect_reg(RegEccCorrCount, 0, "ECC_CORR_COUNT zero at the start");

  // Double-bit error in granule 5, in the upper beat, found by a read hit
  address = line_address(0, 1, 30000);
  ecc_line(0, address, data);
  stored = data;
  ecc_flip(address, 5, 64'h0000_0000_0000_0C00, stored);
  reads_before = dram.reads_of(line_of(address));
  handle = port_request(1, 1'b0, 3, address, 1, 5, BurstIncr, PartAll);
  port_wait(1, handle);
  check(port_results[1][handle].beat_resp[0] == RespOkay, "beat without the bad granule OKAY");
  check(port_results[1][handle].beat_resp[1] == RespSlvErr, "beat with the bad granule SLVERR");
  check(port_results[1][handle].data[DataWidth-1:0] == data[DataWidth-1:0],
        "the good beat returns the line's data");
  port_release(1, handle);
  expect_ecc_log(address, 0, 1, "read of a double-bit error");
  handle = port_request(2, 1'b0, 3, address + 40'h20, 0, 5, BurstIncr, PartAll);
  port_wait(2, handle);
  check(port_results[2][handle].resp == RespSlvErr, "a second read of the bad half SLVERR");
  port_release(2, handle);
  expect_ecc_log(address, 0, 2, "second read of the error, first address kept");
  check(dram.reads_of(line_of(address)) == reads_before, "the line stays in the cache as it is");
  expect_reg(RegEccCorrCount, 0, "no correction counted for a double-bit error");
  clear_ecc_log();
  progress("ecc: double-bit error on a read");

  // Single-bit error in granule 2: corrected on every read and counted, never logged
  address = line_address(1, 2, 30001);
  ecc_line(0, address, data);
  flip_data_bits(1, 2, 0, 2, 72'h0000_0000_0010_0000);
  line_read(1, address, PartAll, back, resp);
  check(resp == RespOkay && back == data, "a single-bit error is corrected on a read");
  expect_reg(RegEccCorrCount, 1, "ECC_CORR_COUNT counts the corrected read");
  line_read(2, address, PartAll, back, resp);
  check(resp == RespOkay && back == data, "the stored bit is not repaired, the read corrects it");
  expect_reg(RegEccCorrCount, 2, "ECC_CORR_COUNT counts each corrected read");
  flip_data_bits(1, 2, 0, 6, 72'h40_0000_0000_0000_0000);
  line_read(3, address, PartAll, back, resp);
  check(resp == RespOkay && back == data,
        "check-bit and data-bit errors in two granules corrected");
  expect_reg(RegEccCorrCount, 3, "one count for a read that corrected two granules");
  expect_reg(RegEccErrCount, 0, "no uncorrectable error logged for corrections");
  apb_get(RegIrqStatus, value);
  check(!value[IrqEccErrBit], "ECC_ERR not set by corrections");
  apb_put(RegCounterCtrl, ClearCorr);
  expect_reg(RegEccCorrCount, 0, "COUNTER_CTRL.CLEAR_CORR clears ECC_CORR_COUNT");
  progress("ecc: single-bit errors corrected and counted");

  // Double-bit error in a dirty victim: written to DRAM as stored, logged as a write-back
  address = line_address(2, 3, 30002);
  ecc_line(0, address, data);
  stored = data;
  ecc_flip(address, 6, 64'h0000_0100_0000_0001, stored);
  writes_before = dram.writes_of(line_of(address));
  line_read(1, line_address(2, 3, 30003), PartOne, back, resp);
  check(resp == RespOkay, "the miss that evicts the bad line answers OKAY");
  wait_quiet();
  check(dram.writes_of(line_of(address)) == writes_before + 1, "the dirty victim was written back");
  check(dram.read_line(line_of(address)) == stored,
        "DRAM holds the victim with the two flipped bits uncorrected");
  expect_ecc_log(address, 1, 1, "write-back of a double-bit error");
  line_read(2, address, PartAll, back, resp);
  check(resp == RespOkay && back == stored,
        "a later read from DRAM returns the flipped bits with OKAY");
  clear_ecc_log();
  progress("ecc: double-bit error written back");

  // Partial write over a bad granule: its bytes are merged into the granule as stored, B is
  // SLVERR, the granule stays bad, and a write-back takes the merged bytes to DRAM
  address = line_address(3, 4, 30004);
  ecc_line(0, address, data);
  stored = data;
  ecc_flip(address, 1, 64'h0000_0000_0000_8080, stored);
  begin
    logic [2*DataWidth-1:0] patch;
    line_strb_t strb;
    patch = random_line();
    strb  = 64'h0000_0000_0000_0600;
    line_write(2, address, PartOne, patch, strb, resp);
    check(resp == RespSlvErr, $sformatf(
          "partial write over a bad granule answers SLVERR, got %0d", resp));
    for (int index = 0; index < LineBytes; index++) begin
      if (strb[index]) stored[index*8+:8] = patch[index*8+:8];
    end
    model.stored_bytes(line_of(address), stored, strb, cycle_t'(cycle));
  end
  expect_ecc_log(address, 2, 1, "partial write over a double-bit error");
  handle = port_request(3, 1'b0, 3, address, 1, 5, BurstIncr, PartAll);
  port_wait(3, handle);
  check(port_results[3][handle].beat_resp[0] == RespSlvErr,
        "the granule stays bad after the write");
  check(
      port_results[3][handle].beat_resp[1] == RespOkay &&
        port_results[3][handle].data[2*DataWidth-1:DataWidth] == data[2*DataWidth-1:DataWidth],
      "the other beat OKAY with its data");
  port_release(3, handle);
  expect_ecc_log(address, 2, 2, "read of the granule after the partial write");
  clear_ecc_log();
  writes_before = dram.writes_of(line_of(address));
  line_read(1, line_address(3, 4, 30005), PartOne, back, resp);
  wait_quiet();
  check(dram.writes_of(line_of(address)) == writes_before + 1 && dram.read_line(line_of(address)
        ) == stored,
        "the evicted line reaches DRAM with the write's bytes merged over the flipped bits");
  expect_ecc_log(address, 1, 1, "write-back of the poisoned granule");
  clear_ecc_log();

  // A write of the whole granule replaces it with a good code
  address = line_address(0, 5, 30006);
  ecc_line(0, address, data);
  stored = data;
  ecc_flip(address, 1, 64'h0000_0000_0001_0001, stored);
  begin
    logic [2*DataWidth-1:0] patch;
    patch = random_line();
    line_write(2, address, PartOne, patch, 64'h0000_0000_0000_FF00, resp);
    check(resp == RespOkay, "a whole-granule write over the bad granule answers OKAY");
    line_read(1, address, PartAll, back, resp);
    check(resp == RespOkay && back[127:64] == patch[127:64],
          "the rewritten granule reads back OKAY");
  end
  expect_reg(RegEccErrCount, 0, "no error after the granule was rewritten");
  apb_put(RegIrqEnable, 0);
  progress("ecc: partial write over a bad granule");
endtask

// Hit counters: reads and writes that find their line, by the requester's partition, not merges,
// misses or prefills; CLEAR_HITS; occupancy by the owner's partition
task automatic test_counters();
  part_masks_t masks;
  logic [AddrWidth-1:0] lines[$];
  logic [AddrWidth-1:0] pair;
  logic [2*DataWidth-1:0] data;
  logic [1:0] resp;
  longint hits[NumParts];
  longint hits_then[NumParts];
  int occupancy[NumParts];
  int handles[2];
  int handle;
  require_probes();
  masks = '1;
  masks[PartOne] = 16'h0001;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);
  for (int part = 0; part < NumParts; part++) begin
    read_hits(part, hits[part]);
    check(hits[part] == 0, $sformatf("HIT_COUNT%0d zero at the start", part));
    read_occupancy(part, occupancy[part]);
    check(occupancy[part] == 0, $sformatf("OCCUPANCY%0d zero at the start", part));
  end

  // 40 write misses by partition 1 allocate and count no hit
  for (int index = 0; index < 40; index++) begin
    lines.push_back(line_address(index % NumSlices, index % SetsPerSlice, 31000 + index));
    line_write(index % NumPorts, lines[index], PartLow, random_line(), '1, resp);
  end
  wait_quiet();
  read_hits(PartLow, hits[PartLow]);
  check(hits[PartLow] == 0, $sformatf(
        "write misses count no hit, HIT_COUNT1 reads %0d", hits[PartLow]));
  read_occupancy(PartLow, occupancy[PartLow]);
  check(occupancy[PartLow] == 40, $sformatf(
        "OCCUPANCY1 counts 40 installed lines, reads %0d", occupancy[PartLow]));

  // Read hits by partition 2 count for partition 2, a two-line burst twice
  pair = 40'h0500_0000;
  line_read(0, pair, PartAll, data, resp);
  line_read(1, pair + 40'h40, PartAll, data, resp);
  foreach (lines[index]) line_read(index % NumPorts, lines[index], PartHigh, data, resp);
  handle = port_request(2, 1'b0, 1, pair, 3, 5, BurstIncr, PartHigh);
  port_wait(2, handle);
  port_release(2, handle);
  wait_quiet();
  read_hits(PartHigh, hits[PartHigh]);
  read_hits(PartLow, hits[PartLow]);
  read_hits(PartAll, hits[PartAll]);
  check(hits[PartHigh] == 42, $sformatf(
        "40 read hits and a two-line burst over cached lines count 42, HIT_COUNT2 reads %0d",
        hits[PartHigh]
        ));
  check(hits[PartLow] == 0 && hits[PartAll] == 0,
        "hits count for the requester, not for the owner, and read misses count none");

  // Write hits, narrow and whole, by partition 3
  for (int index = 0; index < 6; index++) begin
    line_write(index % NumPorts, lines[index], PartWide, random_line(),
               (index % 2 == 0) ? '1 : 64'h00FF_0000_0000_00F0, resp);
  end
  wait_quiet();
  read_hits(PartWide, hits[PartWide]);
  check(hits[PartWide] == 6, $sformatf("6 write hits, HIT_COUNT3 reads %0d", hits[PartWide]));

  // A read that merges into another's fill counts nothing, the read after it counts one
  memory_latency(150, 150);
  handles[0] = port_request(0, 1'b0, 2, line_address(2, 6, 31200), 1, 5, BurstIncr, PartUpper);
  handles[1] = port_request(1, 1'b0, 2, line_address(2, 6, 31200), 1, 5, BurstIncr, PartUpper);
  port_wait(0, handles[0]);
  port_wait(1, handles[1]);
  port_release(0, handles[0]);
  port_release(1, handles[1]);
  memory_latency(60, 200);
  wait_quiet();
  read_hits(PartUpper, hits[PartUpper]);
  check(hits[PartUpper] == 0, $sformatf(
        "a miss and a read merged into its fill count no hit, HIT_COUNT4 reads %0d", hits[PartUpper]
        ));
  line_read(2, line_address(2, 6, 31200), PartUpper, data, resp);
  read_hits(PartUpper, hits[PartUpper]);
  check(hits[PartUpper] == 1, $sformatf("the next read hits, HIT_COUNT4 reads %0d", hits[PartUpper]
        ));

  // A prefill over cached lines changes no counter
  for (int part = 0; part < NumParts; part++) begin
    read_hits(part, hits_then[part]);
    read_occupancy(part, occupancy[part]);
  end
  prefill_run(pair, 2, PartOne, 1'b0, "prefill over cached lines");
  wait_quiet();
  for (int part = 0; part < NumParts; part++) begin
    int lines_now;
    read_hits(part, hits[part]);
    read_occupancy(part, lines_now);
    check(hits[part] == hits_then[part] && lines_now == occupancy[part], $sformatf(
          "a prefill of cached lines leaves HIT_COUNT%0d and OCCUPANCY%0d alone", part, part));
  end

  // An empty-mask read hit and a consume-once read hit count; the consumed line leaves
  line_read(3, lines[10], PartEmpty, data, resp);
  read_hits(PartEmpty, hits[PartEmpty]);
  check(hits[PartEmpty] == 1, $sformatf(
        "an empty-mask read hit counts, HIT_COUNT7 reads %0d", hits[PartEmpty]));
  line_read(3, lines[11], 6 | UserConsume, data, resp);
  wait_quiet();
  read_hits(6, hits[6]);
  check(hits[6] == 1, $sformatf("a consume-once read hit counts, HIT_COUNT6 reads %0d", hits[6]));
  read_occupancy(PartLow, occupancy[PartLow]);
  check(occupancy[PartLow] == 39, $sformatf(
        "the consumed line leaves OCCUPANCY1, reads %0d", occupancy[PartLow]));

  // Three misses of the one-way partition in an empty set leave one line
  read_occupancy(PartOne, occupancy[PartOne]);
  for (int tag = 0; tag < 3; tag++) begin
    line_read(tag % NumPorts, line_address(0, SetsPerSlice - 1, 31300 + tag), PartOne, data, resp);
  end
  wait_quiet();
  begin
    int after;
    read_occupancy(PartOne, after);
    check(after == occupancy[PartOne] + 1, $sformatf(
          "three misses into one way add one line to OCCUPANCY5, %0d then %0d",
          occupancy[PartOne],
          after
          ));
  end

  // CLEAR_CORR leaves the hit counters alone, CLEAR_HITS clears all of them
  apb_put(RegCounterCtrl, ClearCorr);
  read_hits(PartHigh, hits[PartHigh]);
  check(hits[PartHigh] == 42, "CLEAR_CORR leaves HIT_COUNT alone");
  apb_put(RegCounterCtrl, ClearHits);
  for (int part = 0; part < NumParts; part++) begin
    read_hits(part, hits[part]);
    check(hits[part] == 0, $sformatf(
          "HIT_COUNT%0d cleared by CLEAR_HITS, reads %0d", part, hits[part]));
  end
  line_read(0, lines[20], PartHigh, data, resp);
  read_hits(PartHigh, hits[PartHigh]);
  check(hits[PartHigh] == 1, "counting goes on after CLEAR_HITS");
  progress("counters: done");
endtask

// Port 0 holds RREADY low with misses in every slice; the other ports' misses run at their rate
task automatic test_rready_hold();
  real rate[2];
  int hold_cycles;
  if (!$value$plusargs("hold_cycles=%d", hold_cycles)) hold_cycles = 20_000;
  masters_timing(0, 100, 0);
  for (int p = 1; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_max_rd = 16)
    `LND_PORT(p, cfg_max_wr = 8)
    `LND_PORT(p, cfg_incr_pct = 100)
    `LND_PORT(p, cfg_narrow_pct = 0)
    `LND_PORT(p, cfg_unaligned_pct = 0)
    `LND_PORT(p, cfg_max_len = 7)
  end
  g_port[0].u_master.cfg_stall_limit = 4 * hold_cycles;
  g_port[0].u_master.cfg_age_limit   = 4 * hold_cycles;
  for (int round = 0; round < 2; round++) begin
    int handles[$];
    logic [AddrWidth-1:0] base;
    longint start;
    longint hold_start;
    longint lines_before;
    longint port0_before;
    int fetched;
    base = 40'h0400_0000 + AddrWidth'(round) * 40'h0100_0000;

    // Port 0: 64 single-line read misses, 16 in each slice
    if (round == 1) g_port[0].u_master.cfg_rready_pct = 0;
    hold_start   = cycle;
    port0_before = g_port[0].u_master.lines_done;
    for (int index = 0; index < 64; index++) begin
      handles.push_back(
          port_request(
          0, 1'b0, index % 16, base + AddrWidth'(LineBytes * index), 1, 5, BurstIncr, PartAll));
    end
    start = cycle;
    do begin
      @(posedge clk);
      fetched = 0;
      for (int index = 0; index < 64; index++) begin
        fetched += dram.reads_of(line_of(base) + line_addr_t'(index)) != 0;
      end
    end while (fetched < 64 && cycle - start < 5000);
    check(fetched == 64, $sformatf("port 0's 64 lines fetched from every slice, %0d", fetched));
    if (round == 1) begin
      check(
          g_port[0].u_master.lines_done == port0_before && g_port[0].u_master.rd_outstanding == 64,
          "port 0 holds 64 reads outstanding with RREADY low");
    end else begin
      foreach (handles[index]) port_wait(0, handles[index]);
    end

    // Ports 1 to 3: random line misses in fresh windows
    lines_before = lines_done() - g_port[0].u_master.lines_done;
    start = cycle;
    fork
      port_traffic(1, 500, base + 40'h0010_0000, 40'h0004_0000);
      port_traffic(2, 500, base + 40'h0020_0000, 40'h0004_0000);
      port_traffic(3, 500, base + 40'h0030_0000, 40'h0004_0000);
    join
    rate[round] = real'(lines_done() - g_port[0].u_master.lines_done - lines_before) /
        real'(cycle - start);
    if (round == 1) begin
      $display(
          "rready_hold: ports 1 to 3 %0.3f lines per cycle over %0d cycles, port 0 holding RREADY low",
          rate[round], cycle - start);
    end else begin
      $display("rready_hold: ports 1 to 3 %0.3f lines per cycle over %0d cycles, without the hold",
               rate[round], cycle - start);
    end
    if (round == 1) begin
      check(cycle - hold_start < hold_cycles, "ports 1 to 3 finished within the hold");
      while (cycle - hold_start < hold_cycles) @(posedge clk);
      check(g_port[0].u_master.lines_done == port0_before, $sformatf(
            "port 0 took no read data during the %0d-cycle hold", hold_cycles));
      g_port[0].u_master.cfg_rready_pct = 100;
    end
    foreach (handles[index]) begin
      port_wait(0, handles[index]);
      check(port_results[0][handles[index]].resp == RespOkay, "port 0 read answered OKAY");
      port_release(0, handles[index]);
    end
    wait_quiet();
  end
  $display("rready_hold: figure %0.3f lines per cycle without the hold, %0.3f with it", rate[0],
           rate[1]);
  check(rate[1] >= 0.9 * rate[0], $sformatf(
        "ports 1 to 3 keep at least 90%% of their rate while port 0 holds RREADY, %0.3f of %0.3f",
        rate[1],
        rate[0]
        ));
  progress("rready_hold: done");
endtask

// Miss stream of one port until a cycle, with up to 48 lines in flight, counting the lines of
// bursts done in a window
task automatic miss_stream(int port, int part, int id_low, int id_high, int len, int size,
                           logic [AddrWidth-1:0] region, longint window_start, longint stop,
                           output longint lines, output longint worst);
  int pending[$];
  int bytes;
  int depth;
  lines = 0;
  worst = 0;
  bytes = (len + 1) << size;
  depth = 48 / ((bytes + LineBytes - 1) / LineBytes);
  while (cycle < stop || pending.size() > 0) begin
    int kept[$];
    if (cycle < stop && pending.size() < depth) begin
      logic [AddrWidth-1:0] address;
      address = region + AddrWidth'($urandom_range(16383) * bytes);
      pending.push_back(port_request(
                        port,
                        $urandom_range(
                            1
                        ),
                        $urandom_range(
                            id_high, id_low
                        ),
                        address,
                        len,
                        size,
                        BurstIncr,
                        part
                        ));
    end
    @(posedge clk);
    foreach (pending[index]) begin
      int handle;
      handle = pending[index];
      if (!port_results[port].exists(handle)) begin
        kept.push_back(handle);
        continue;
      end
      if (port_results[port][handle].done_cycle >= window_start &&
          port_results[port][handle].done_cycle < stop) begin
        lines += (bytes + LineBytes - 1) / LineBytes;
      end
      if (port_results[port][handle].done_cycle - port_results[port][handle].addr_cycle > worst)
        worst = port_results[port][handle].done_cycle - port_results[port][handle].addr_cycle;
      port_release(port, handle);
    end
    pending = kept;
  end
endtask

// Single-beat read hits of one partition from one port, one every few cycles
task automatic hit_probe(int port, logic [AddrWidth-1:0] lines[$], longint stop,
                         output longint done_cycles[$], output longint worst);
  int pending[$];
  done_cycles.delete();
  worst = 0;
  while (cycle < stop || pending.size() > 0) begin
    int kept[$];
    if (cycle < stop && pending.size() < 4 && $urandom_range(7) == 0) begin
      pending.push_back(
          port_request(
          port, 1'b0, 200 + port, lines[$urandom_range(lines.size()-1)], 0, 5, BurstIncr, PartAll));
    end
    @(posedge clk);
    foreach (pending[index]) begin
      int handle;
      handle = pending[index];
      if (!port_results[port].exists(handle)) begin
        kept.push_back(handle);
        continue;
      end
      done_cycles.push_back(port_results[port][handle].done_cycle);
      if (port_results[port][handle].done_cycle - port_results[port][handle].addr_cycle > worst)
        worst = port_results[port][handle].done_cycle - port_results[port][handle].addr_cycle;
      port_release(port, handle);
    end
    pending = kept;
  end
endtask

// Four ports miss into one-way and two-way masks with different IDs and burst sizes while a hit
// stream of another partition runs: each port's share of lines, its worst address wait, and
// every request done within the age limit
task automatic test_fairness();
  part_masks_t masks;
  logic [AddrWidth-1:0] warm[$];
  longint lines[NumPorts];
  longint worst[NumPorts];
  longint hit_worst[NumPorts];
  longint hit_done[NumPorts][$];
  longint window;
  longint window_start;
  longint stop;
  real mean;
  longint least;
  int quiet_gaps;
  int hits_total;
  require_probes();
  if (!$value$plusargs("measure_cycles=%d", window)) window = 30_000;
  masks = '1;
  masks[PartAll] = 16'hFF00;
  masks[PartLow] = 16'h0001;
  masks[PartHigh] = 16'h0002;
  masks[PartWide] = 16'h000C;
  masks[PartUpper] = 16'h0030;
  masks[PartEmpty] = 16'h0000;
  commit_masks(masks);

  // Lines of the hit stream, in the hit partition's ways
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int set = 0; set < SetsPerSlice; set++) begin
      for (int tag = 0; tag < 4; tag++) warm.push_back(line_address(slice, set, 50 + tag));
    end
  end
  prewarm(0, warm);
  wait_quiet();
  masters_timing(0, 100, 0);
  for (int p = 0; p < NumPorts; p++) `LND_PORT(p, cfg_age_limit = 20_000)
  window_start = cycle + 2000;
  stop = window_start + window;
  fork
    miss_stream(0, PartLow, 0, 3, 1, 5, 40'h0800_0000, window_start, stop, lines[0], worst[0]);
    miss_stream(1, PartHigh, 16, 23, 3, 5, 40'h0900_0000, window_start, stop, lines[1], worst[1]);
    miss_stream(2, PartWide, 32, 35, 3, 4, 40'h0A00_0000, window_start, stop, lines[2], worst[2]);
    miss_stream(3, PartUpper, 48, 63, 7, 5, 40'h0B00_0000, window_start, stop, lines[3], worst[3]);
    hit_probe(0, warm, stop, hit_done[0], hit_worst[0]);
    hit_probe(1, warm, stop, hit_done[1], hit_worst[1]);
    hit_probe(2, warm, stop, hit_done[2], hit_worst[2]);
    hit_probe(3, warm, stop, hit_done[3], hit_worst[3]);
    begin
      while (cycle < window_start) @(posedge clk);
      foreach (addr_wait_channel_max[index]) addr_wait_channel_max[index] = 0;
    end
  join

  // Shares of lines done in the window
  mean  = 0.0;
  least = lines[0];
  for (int p = 0; p < NumPorts; p++) begin
    mean += real'(lines[p]) / NumPorts;
    if (lines[p] < least) least = lines[p];
  end
  for (int p = 0; p < NumPorts; p++) begin
    $display(
        "fairness: port %0d, mask %h, %0d lines in %0d cycles (%0.1f%% of the mean), worst AR wait %0d, worst AW wait %0d, longest burst %0d cycles",
        p, masks[p+1], lines[p], window, 100.0 * real'(lines[p]) / mean, addr_wait_channel_max[p],
        addr_wait_channel_max[NumPorts+p], worst[p]);
  end
  check(
      mean > 0.0 && real'(least) >= 0.5 * mean, $sformatf(
      "every port gets at least half the mean share of lines, least %0d of mean %0.1f", least, mean
      ));
  for (int p = 0; p < NumPorts; p++) begin
    check(
        worst[p] < 20_000, $sformatf(
        "port %0d: every burst done within 20000 cycles of its handshake, longest %0d", p, worst[p]
        ));
  end

  // The hit stream kept completing through the window
  hits_total = 0;
  quiet_gaps = 0;
  for (longint from = window_start; from < stop; from += 2000) begin
    int count;
    count = 0;
    for (int p = 0; p < NumPorts; p++) begin
      longint done_cycles[$];
      done_cycles = hit_done[p];
      foreach (done_cycles[index]) begin
        count += done_cycles[index] >= from && done_cycles[index] < from + 2000;
      end
    end
    hits_total += count;
    if (count == 0) quiet_gaps++;
  end
  $display(
      "fairness: hit stream %0d reads in the window, %0.4f per cycle, worst %0d %0d %0d %0d cycles",
      hits_total, real'(hits_total) / real'(window), hit_worst[0], hit_worst[1], hit_worst[2],
      hit_worst[3]);
  check(quiet_gaps == 0, $sformatf(
        "the hit stream completed reads in every 2000-cycle interval, %0d intervals without",
        quiet_gaps
        ));
  for (int p = 0; p < NumPorts; p++) `LND_PORT(p, cfg_age_limit = 50_000)
  progress("fairness: done");
endtask

// Test dispatch; found is set if the name is one of these tests
task automatic run_stash_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "prefill": test_prefill();
    "prefill_queue": test_prefill_queue();
    "prefill_rate": test_prefill_rate();
    "prefill_error": test_prefill_error();
    "prefill_reclaim": test_prefill_reclaim();
    "prefill_first_cycles": test_prefill_first_cycles();
    "consume_race": test_consume_race();
    "ecc": test_ecc();
    "counters": test_counters();
    "rready_hold": test_rready_hold();
    "fairness": test_fairness();
    default: found = 1'b0;
  endcase
endtask
