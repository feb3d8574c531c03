// Slice tests, included in the slice test environment

int unsigned tag_next = 32'h100;
way_mask_t part_masks[NumParts] = '{
    16'hFFFF,
    16'h00FF,
    16'hFF00,
    16'h0001,
    16'h0000,
    16'h0F0F,
    16'h8000,
    16'hFFFF
};

function automatic line_addr_t fresh_line(int unsigned set);
  return make_line(set, tag_next++);
endfunction

function automatic int unsigned rand_set();
  return below(SetsPerSlice);
endfunction

function automatic way_mask_t one_way(int way);
  return way_mask_t'(1 << way);
endfunction

function automatic line_strb_t byte_strb(int index);
  line_strb_t strb;
  strb = '0;
  strb[index] = 1'b1;
  return strb;
endfunction

function automatic line_strb_t granule_strb(int granule);
  line_strb_t strb;
  strb = '0;
  strb[granule*8+:8] = '1;
  return strb;
endfunction

// Strobes that leave at least one granule partly written
function automatic line_strb_t rand_partial_strb();
  line_strb_t strb;
  case (below(
      4
  ))
    0: strb = byte_strb(below(LineBytes));
    1: strb = {rand32(), rand32()} & {rand32(), rand32()};
    2: strb = line_strb_t'(16'hFFFF) << below(LineBytes - 16) + 1;
    default: strb = {rand32(), rand32()};
  endcase
  if (!partial_of(strb)) strb[below(LineBytes)] ^= 1'b1;
  if (strb == '0 || !partial_of(strb)) strb = byte_strb(below(LineBytes));
  return strb;
endfunction

// Whole granules, but not the whole line
function automatic line_strb_t rand_granule_strb();
  logic [GranulesPerLine-1:0] granules;
  line_strb_t strb;
  granules = GranulesPerLine'(below(255) + 1);
  for (int granule = 0; granule < GranulesPerLine; granule++) begin
    strb[granule*8+:8] = {8{granules[granule]}};
  end
  return strb;
endfunction

function automatic logic [1:0] rand_halves();
  return 2'(below(3) + 1);
endfunction

// Wait for one request and note a time-out
task automatic run_wait(int unsigned id, string what, int timeout = 6000);
  bit ok;
  bit was_hung;
  was_hung = hung;
  wait_done(id, timeout, ok);
  if (!was_hung && !ok) begin
    test_notes++;
    $display("ERROR %s %s cycle %0d: %s (request %0d) did not finish in %0d cycles", name,
             test_name, cycle, what, id, timeout);
  end
endtask

task automatic prime(int port, line_addr_t line, way_mask_t mask);
  int unsigned id;
  id = send_read(port, line, BothHalves, mask);
  run_wait(id, "priming read");
endtask

function automatic int unsigned reads_of_line(line_addr_t line, longint unsigned since);
  return count_events(ar_log, line, since);
endfunction

function automatic int unsigned writebacks_of_line(line_addr_t line, longint unsigned since);
  return count_events(aw_log, line, since);
endfunction

// Fill the response queue of a port up to a number of beats with single-beat hits
task automatic fill_response_queue(int port, line_addr_t resident, int beats);
  int waited;
  hold_drain[port] = 1'b1;
  for (int index = 0; index < beats; index++) void'(send_read(port, resident, 2'b01, AllWays));
  waited = 0;
  while (rsp_fill[port] < beats && waited < 3000) begin
    tick();
    waited++;
  end
  expect_true(rsp_fill[port] == beats, $sformatf(
              "response queue of port %0d holds %0d of %0d beats", port, rsp_fill[port], beats));
endtask

task automatic test_smoke();
  line_addr_t first, second;
  int unsigned id;
  test_begin("smoke");
  memory_fixed(60);
  first = fresh_line(rand_set());
  second = fresh_line(rand_set());
  id = send_write(0, first, rand_line(), '1, AllWays);
  run_wait(id, "full write to a missing line");
  id = send_read(1, first, BothHalves, AllWays);
  run_wait(id, "read of the written line");
  id = send_read(2, second, BothHalves, AllWays);
  run_wait(id, "read of a missing line");
  id = send_write(3, first, rand_line(), rand_partial_strb(), AllWays);
  run_wait(id, "partial write hit");
  id = send_read(0, first, 2'b01, AllWays);
  run_wait(id, "read of the low half");
  id = send_read(0, first, 2'b10, AllWays);
  run_wait(id, "read of the high half");
  test_end();
endtask

// Review finding 1: a partial write, then a full write, read or partial write, back to back
task automatic test_partial_then_full();
  int cases;
  test_begin("partial_write_back_to_back");
  memory_fixed(60);
  cases = 0;
  for (int hit = 0; hit < 2; hit++) begin
    for (int two_ports = 0; two_ports < 2; two_ports++) begin
      for (int second = 0; second < 3; second++) begin
        for (int gap = 0; gap < 4; gap++) begin
          line_addr_t line;
          int unsigned first_id, second_id, final_id;
          int byte_index;
          int port_b;
          line = fresh_line(rand_set());
          if (hit != 0) prime(3, line, AllWays);
          port_b = two_ports != 0 ? 1 : 0;
          byte_index = below(LineBytes);
          tick();
          first_id = send_write(0, line, rand_line(), byte_strb(byte_index), AllWays);
          tick(gap);
          case (second)
            0: second_id = send_write(port_b, line, rand_line(), '1, AllWays);
            1: second_id = send_read(port_b, line, BothHalves, AllWays);
            default: begin
              second_id =
                  send_write(port_b, line, rand_line(), byte_strb(byte_index ^ below(2)), AllWays);
            end
          endcase
          run_wait(first_id, "partial write");
          run_wait(second_id, "second request");
          final_id = send_read(2, line, BothHalves, AllWays);
          run_wait(final_id, "read back");
          cases++;
        end
      end
    end
    $display("%s: %0d cases done (hit=%0d)", name, cases, hit);
  end
  test_end();
endtask

// Review finding 2: a request to a missing line timed around its fill and install
task automatic test_fill_install_sweep();
  localparam int Latency = 60;
  int cases;
  test_begin("fill_install_sweep");
  memory_fixed(Latency);
  cases = 0;
  for (int first = 0; first < 2; first++) begin
    for (int second = 0; second < 5; second++) begin
      for (int same_port = 0; same_port < 2; same_port++) begin

        // Stash writes and consume-once reads are also swept across the whole miss
        for (int offset = second < 3 ? -4 : -56; offset <= 12; offset += second < 3 ? 1 : 2) begin
          line_addr_t line;
          way_mask_t  first_mask;
          int unsigned first_id, second_id, final_id;
          longint unsigned start, fill_ar, target;
          int port_b;
          line = fresh_line(rand_set());
          port_b = same_port != 0 ? 0 : 1;
          first_mask = second == 3 ? 16'h00FF : AllWays;
          tick();
          start = cycle;
          if (first == 0) first_id = send_read(0, line, BothHalves, first_mask);
          else first_id = send_write(0, line, rand_line(), rand_partial_strb(), first_mask);
          wait_event(ar_log, line, start, 500, fill_ar);
          if (fill_ar == 0) begin
            expect_true(1'b0, $sformatf("no fill read for a miss to %h", line));
            run_wait(first_id, "first request");
            continue;
          end

          // RVALID of the fill rises Latency cycles after its AR handshake
          target = longint'(fill_ar) + longint'(Latency) + longint'(offset);
          if (target <= cycle + 1) target = cycle + 1;
          until_cycle(target);
          case (second)
            0: second_id = send_write(port_b, line, rand_line(), rand_partial_strb(), AllWays);
            1: second_id = send_write(port_b, line, rand_line(), '1, AllWays);
            2: second_id = send_read(port_b, line, BothHalves, AllWays);
            3: second_id = send_write(port_b, line, rand_line(), '1, 16'hFF00, 3'd2, 1'b1);
            default: second_id = send_read(port_b, line, rand_halves(), AllWays, '0, 1'b1);
          endcase
          run_wait(first_id, "first request");
          run_wait(second_id, "request timed to the fill");
          final_id = send_read(2, line, BothHalves, AllWays);
          run_wait(final_id, "read back");
          cases++;
        end
      end
    end
    $display("%s: %0d cases done", name, cases);
  end
  test_end();
endtask

// Review finding 4: consume-once target between two read targets, also with every MSHR busy
task automatic test_consume_between_reads();
  test_begin("consume_between_reads");
  memory_fixed(100);
  for (int variant = 0; variant < 9; variant++) begin
    line_addr_t line;
    line_data_t dram;
    int unsigned first_id, consume_id, last_id, write_id, check_id;
    int unsigned misses[$];
    int unsigned rewinds_before;
    int spacing;
    line = fresh_line(rand_set());
    dram = image.read_line(line);
    spacing = variant == 2 ? 4 : 1;
    write_id = 0;
    misses.delete();
    tick();
    rewinds_before = rewinds[1] + rewinds[2] + rewinds[3];

    // Variants 4 and 5 first fill every MSHR with misses to other lines
    if (variant == 4) begin
      memory_fixed(200);
      for (int index = 0; index < NumMshrs + 8; index++) begin
        misses.push_back(send_read(index % NumPorts, fresh_line(rand_set()), BothHalves, AllWays));
      end
      tick(20);
    end
    first_id = send_read(0, line, BothHalves, AllWays);
    tick(spacing);

    // Variants 1, 6, 7 and 8 merge a partial, full, stash or granule write ahead of the drop
    case (variant)
      1: write_id = send_write(3, line, rand_line(), rand_partial_strb(), AllWays);
      6: write_id = send_write(3, line, rand_line(), '1, AllWays);
      7: write_id = send_write(3, line, rand_line(), '1, AllWays, '0, 1'b1);
      8: write_id = send_write(3, line, rand_line(), rand_granule_strb(), AllWays);
      default: ;
    endcase
    if (write_id != 0) tick(spacing);
    consume_id = send_read(1, line, variant == 3 ? 2'b01 : BothHalves, AllWays, '0, 1'b1);
    tick(spacing);
    last_id = send_read(2, line, BothHalves, AllWays);
    if (variant == 5) begin
      memory_fixed(200);
      for (int index = 0; index < NumMshrs + 8; index++) begin
        misses.push_back(send_read(3, fresh_line(rand_set()), BothHalves, AllWays));
      end
    end
    run_wait(first_id, "first read target", 20000);
    run_wait(consume_id, "consume-once target", 20000);
    run_wait(last_id, "read target after the consume-once", 20000);
    if (write_id != 0) run_wait(write_id, "merged write", 20000);
    foreach (misses[index]) run_wait(misses[index], "miss filling the MSHRs", 20000);
    check_id = send_read(3, line, BothHalves, AllWays);
    run_wait(check_id, "read after the consume-once", 20000);

    // With no reject the targets kept their arrival order, so a merged write precedes the drop
    if (write_id == 0 || rewinds[1] + rewinds[2] + rewinds[3] == rewinds_before) begin
      if (is_done(last_id) && !done_error[last_id]) begin
        expect_true(
            done_data[last_id] == dram, $sformatf(
            "variant %0d: read target after the consume-once of %h differs from DRAM", variant, line
            ));
      end
      if (is_done(check_id) && !done_error[check_id]) begin
        expect_true(done_data[check_id] == dram, $sformatf(
                    "variant %0d: line %h after consume-once differs from DRAM", variant, line));
      end
    end
    memory_fixed(100);
    $display("%s: variant %0d done", name, variant);
  end
  test_end();
endtask

// Review finding 5: read of an evicted line timed to the write-back's B
task automatic test_evict_b_sweep();
  localparam int Latency = 60;
  int cases;
  test_begin("evict_b_sweep");
  memory_fixed(Latency);
  cases = 0;
  for (int mode = 0; mode < 3; mode++) begin
    for (int offset = -6; offset <= 10; offset++) begin
      line_addr_t victim, other;
      way_mask_t mask, read_mask;
      int unsigned write_id, evict_id, read_id;
      longint unsigned start, last_w, target;
      bit ok;
      int set;
      set = rand_set();
      victim = fresh_line(set);
      other = fresh_line(set);
      mask = one_way(below(NumWays));
      read_mask = mode == 0 ? mask : mode == 1 ? AllWays : NoWays;
      write_id = send_write(0, victim, rand_line(), '1, mask);
      run_wait(write_id, "write making the victim dirty");
      wait_idle(3000, ok);
      tick();
      start = cycle;
      evict_id = send_read(1, other, BothHalves, mask);
      wait_event(wlast_log, victim, start, 2000, last_w);
      if (last_w == 0) begin
        expect_true(1'b0, $sformatf("no write-back of dirty victim %h", victim));
        run_wait(evict_id, "evicting read");
        continue;
      end

      // B is presented Latency cycles after the last W beat
      target = longint'(last_w) + longint'(Latency) + longint'(offset);
      if (target <= cycle + 1) target = cycle + 1;
      until_cycle(target);
      read_id = send_read(2, victim, BothHalves, read_mask);
      run_wait(evict_id, "evicting read");
      run_wait(read_id, "read of the evicted line");
      cases++;
    end
    $display("%s: %0d cases done", name, cases);
  end
  test_end();
endtask

// Second review case 1: one-way mask, X and Y in one set, one port's response queue held full
task automatic test_held_response_queue();
  test_begin("held_response_queue");
  memory_fixed(60);
  for (int credits = 0; credits < 3; credits++) begin
    for (int resident = 0; resident < 2; resident++) begin
      line_addr_t x, y, filler;
      way_mask_t mask;
      int unsigned read_x, read_y;
      bit ok;
      int set;
      set = rand_set();
      x = fresh_line(set);
      y = fresh_line(set);
      filler = fresh_line(rand_set());
      mask = one_way(below(NumWays));
      prime(0, filler, AllWays);
      if (resident != 0) prime(0, x, mask);
      fill_response_queue(0, filler, RspQueueDepth - credits);
      read_x = send_read(0, x, BothHalves, mask);
      read_y = send_read(1, y, BothHalves, mask);
      wait_done(read_y, 4000, ok);
      expect_true(ok, $sformatf(
                  "credits %0d resident %0d: port 1 read of Y stuck behind port 0's full response queue",
                  credits,
                  resident
                  ));
      tick(50);
      hold_drain[0] = 1'b0;
      run_wait(read_x, "port 0 read of X after the release", 8000);
      if (!ok) run_wait(read_y, "port 1 read of Y after the release", 8000);
      $display("%s: credits %0d resident %0d done", name, credits, resident);
    end
  end
  test_end();
endtask

// Second review case 3: ordered reads of one word around another port's write
task automatic test_ordered_reads_around_write();
  int cases;
  test_begin("ordered_reads_around_write");
  memory_fixed(60);
  cases = 0;
  for (int credits = 0; credits < 3; credits++) begin
    for (int offset = -1; offset <= 4; offset++) begin
      for (int release_delay = 0; release_delay <= 30; release_delay += 15) begin
        line_addr_t line, filler;
        line_data_t old_line, new_line;
        line_strb_t known;
        logic [1:0] halves;
        logic [63:0] old_word, new_word, first_word, second_word;
        int unsigned first_id, second_id, write_id;
        longint unsigned start;
        int granule;
        line   = fresh_line(rand_set());
        filler = fresh_line(rand_set());
        prime(2, filler, AllWays);
        prime(2, line, AllWays);
        model.settled_line(line, old_line, known);
        granule  = below(GranulesPerLine);
        halves   = granule < GranulesPerLine / 2 ? 2'b01 : 2'b10;
        new_line = rand_line();
        fill_response_queue(0, filler, RspQueueDepth - credits);
        tick();
        start = cycle;
        first_id = send_read(0, line, halves, AllWays);
        tick();
        second_id = send_read(0, line, halves, AllWays);
        until_cycle(longint'(start) + longint'(offset) + 3);
        write_id = send_write(1, line, new_line, granule_strb(granule), AllWays);
        tick(release_delay);
        hold_drain[0] = 1'b0;
        run_wait(first_id, "first ordered read");
        run_wait(second_id, "second ordered read");
        run_wait(write_id, "write from the other port");
        if (is_done(first_id) && is_done(second_id)) begin
          old_word = old_line[granule*64+:64];
          new_word = new_line[granule*64+:64];
          first_word = done_data[first_id][granule*64+:64];
          second_word = done_data[second_id][granule*64+:64];
          expect_true(!(first_word == new_word && second_word == old_word && known[granule*8]),
                      $sformatf(
                      "second read returned the old word after the first saw the new (credits %0d offset %0d release %0d)",
                      credits,
                      offset,
                      release_delay
                      ));
        end
        cases++;
      end
    end
    $display("%s: %0d cases done", name, cases);
  end
  test_end();
endtask

// Second review case 4: hits of one port while dirty misses saturate the eviction buffer
task automatic test_hits_under_writebacks();
  localparam way_mask_t HotMask = 16'h8000;
  localparam way_mask_t BusyMask = 16'h7FFF;
  line_addr_t hot[16];
  int background_sets;
  int unsigned hot_done_start, hot_done_end, hot_next;
  longint unsigned window_start;
  real alone, loaded;
  bit ok;
  test_begin("hits_under_writebacks");
  memory_fixed(200);
  background_sets = SetsPerSlice < 16 ? SetsPerSlice : 16;

  // Resident lines of port 3 in way 15, dirty lines everywhere else
  for (int index = 0; index < 16; index++) begin
    hot[index] = fresh_line(index % SetsPerSlice);
    void'(send_read(3, hot[index], 2'b01, HotMask));
  end
  for (int set = 0; set < background_sets; set++) begin
    for (int way = 0; way < NumWays - 1; way++) begin
      int port;
      port = (set * NumWays + way) % 3;
      while (port_load(port) > 24) tick();
      void'(send_write(port, fresh_line(set), rand_line(), '1, BusyMask));
    end
  end
  wait_idle(40000, ok);
  expect_true(ok, "setup did not finish");

  // Hits alone
  hot_next = 0;
  hot_done_start = reads_done_on_port(3);
  window_start = cycle;
  while (cycle < window_start + 2000) begin
    while (port_load(3) < 12) void'(send_read(3, hot[hot_next++%16], 2'b01, HotMask));
    tick();
  end
  hot_done_end = reads_done_on_port(3);
  alone = real'(hot_done_end - hot_done_start) / 2000.0;
  wait_idle(20000, ok);

  // Hits while dirty misses keep the eviction buffer full
  memory_max_open_writes = 0;
  window_start = cycle;
  hot_done_start = 0;
  while (cycle < window_start + 4000) begin
    if (cycle == window_start + 1000) hot_done_start = reads_done_on_port(3);
    for (int port = 0; port < 3; port++) begin
      if (port_load(port) < 16) begin
        void'(send_write(port, fresh_line(below(background_sets)), rand_line(), '1, BusyMask));
      end
    end
    while (port_load(3) < 12) void'(send_read(3, hot[hot_next++%16], 2'b01, HotMask));
    tick();
  end
  hot_done_end = reads_done_on_port(3);
  loaded = real'(hot_done_end - hot_done_start) / 3000.0;
  $display(
      "%s: hit throughput of port 3: %0.3f per cycle alone, %0.3f per cycle with write-backs saturated (at most %0d write bursts open at the memory, %0d rewinds on port 3)",
      name, alone, loaded, memory_max_open_writes, rewinds[3]);
  expect_true(hot_done_end > hot_done_start, "no hit completed while write-backs were saturated");
  test_end();
endtask

function automatic int unsigned reads_done_on_port(int port);
  return port_reads_done[port];
endfunction

// Allocation stays inside the mask; an empty mask never allocates
task automatic test_mask_confinement();
  line_addr_t owned[4];
  line_addr_t spare, x, y;
  longint unsigned since;
  int unsigned id;
  int set;
  bit ok;
  test_begin("mask_confinement");
  memory_fixed(60);
  set = rand_set();
  for (int index = 0; index < 4; index++) owned[index] = fresh_line(set);

  // Older lines of the set may outlive new ones under RRIP, so read until all four hit
  for (int round = 0; round < 6; round++) begin
    int unsigned misses;
    since = cycle;
    for (int index = 0; index < 4; index++) prime(index % NumPorts, owned[index], 16'h000F);
    misses = 0;
    for (int index = 0; index < 4; index++) misses += reads_of_line(owned[index], since);
    if (round > 0 && misses == 0) break;
    expect_true(round < 5, "four lines of mask 000f never all resident in its four ways");
  end
  for (int index = 0; index < 40; index++) begin
    void'(send_read(index % NumPorts, fresh_line(set), BothHalves, 16'hFFF0, 3'd2));
  end
  wait_idle(20000, ok);
  since = cycle;
  for (int index = 0; index < 4; index++) prime(index % NumPorts, owned[index], 16'h000F);
  for (int index = 0; index < 4; index++) begin
    expect_true(reads_of_line(owned[index], since) == 0, $sformatf(
                "line %h of mask 000f was evicted by allocations with mask fff0", owned[index]));
  end

  // Empty mask reads come from DRAM every time
  spare = fresh_line(set);
  since = cycle;
  for (int round = 0; round < 3; round++) begin
    id = send_read(round, spare, BothHalves, NoWays, 3'd4);
    run_wait(id, "empty-mask read");
  end
  expect_true(reads_of_line(spare, since) == 3, $sformatf(
              "three empty-mask reads made %0d DRAM reads", reads_of_line(spare, since)));
  since = cycle;
  for (int index = 0; index < 4; index++) prime(index % NumPorts, owned[index], 16'h000F);
  for (int index = 0; index < 4; index++) begin
    expect_true(reads_of_line(owned[index], since) == 0, $sformatf(
                "line %h evicted by an empty-mask read", owned[index]));
  end

  // Empty mask writes go to DRAM
  for (int round = 0; round < 2; round++) begin
    int unsigned writes_before;
    writes_before = image.writes_of(spare);
    id = send_write(round, spare, rand_line(), round == 0 ? rand_partial_strb() : '1, NoWays, 3'd4);
    run_wait(id, "empty-mask write");
    wait_idle(3000, ok);
    expect_true(image.writes_of(spare) == writes_before + 1, $sformatf(
                "empty-mask write made %0d DRAM writes", image.writes_of(spare) - writes_before));
    id = send_read(2, spare, BothHalves, NoWays, 3'd4);
    run_wait(id, "empty-mask read back");
  end

  // One way: X and Y take turns
  set = rand_set();
  x = fresh_line(set);
  y = fresh_line(set);
  since = cycle;
  for (int round = 0; round < 2; round++) begin
    prime(0, x, 16'h0010);
    prime(1, y, 16'h0010);
  end
  expect_true(reads_of_line(x, since) == 2 && reads_of_line(y, since) == 2, $sformatf(
              "one-way mask: %0d and %0d DRAM reads for X and Y, 2 each expected",
              reads_of_line(
                  x, since
              ),
              reads_of_line(
                  y, since
              )
              ));
  test_end();
endtask

// Stash writes allocate without DRAM reads; consume-once drops without write-back
task automatic test_stash_and_consume();
  test_begin("stash_and_consume");
  memory_fixed(60);

  // Full-line stash write
  for (int round = 0; round < 4; round++) begin
    line_addr_t line;
    longint unsigned since;
    int unsigned id;
    line = fresh_line(rand_set());
    since = cycle;
    id = send_write(round, line, rand_line(), '1, AllWays, '0, 1'b1);
    run_wait(id, "stash write");
    id = send_read((round + 1) % NumPorts, line, BothHalves, AllWays);
    run_wait(id, "read after the stash write");
    expect_true(reads_of_line(line, since) == 0, $sformatf(
                "full-line stash write and hit made %0d DRAM reads", reads_of_line(line, since)));
  end

  // Consume-once of a dirty line, whole and half
  for (int round = 0; round < 4; round++) begin
    line_addr_t line;
    line_data_t dram;
    longint unsigned since;
    int unsigned id, writes_before;
    bit ok;
    line = fresh_line(rand_set());
    id   = send_write(0, line, rand_line(), '1, AllWays);
    run_wait(id, "write making the line dirty");
    if (round >= 2) begin
      id = send_write(3, line, rand_line(), rand_partial_strb(), AllWays);
      run_wait(id, "partial write to the dirty line");
    end
    wait_idle(3000, ok);
    writes_before = image.writes_of(line);
    dram = image.read_line(line);
    since = cycle;
    id = send_read(1, line, round % 2 == 0 ? BothHalves : 2'b01, AllWays, '0, 1'b1);
    run_wait(id, "consume-once read");
    wait_idle(3000, ok);
    tick(200);
    expect_true(image.writes_of(line) == writes_before, "consume-once wrote the dropped line back");
    id = send_read(2, line, BothHalves, AllWays);
    run_wait(id, "read after the consume-once");
    if (is_done(id) && !done_error[id]) begin
      expect_true(done_data[id] == dram, $sformatf(
                  "line %h after consume-once differs from what DRAM held", line));
    end
    expect_true(reads_of_line(line, since) == 1, $sformatf(
                "read after the drop made %0d DRAM reads", reads_of_line(line, since)));
  end

  // Consume-once miss does not allocate
  for (int round = 0; round < 2; round++) begin
    line_addr_t line;
    longint unsigned since;
    int unsigned id;
    line = fresh_line(rand_set());
    since = cycle;
    id = send_read(round, line, BothHalves, AllWays, '0, 1'b1);
    run_wait(id, "consume-once miss");
    id = send_read(round + 1, line, BothHalves, AllWays);
    run_wait(id, "read after the consume-once miss");
    expect_true(
        reads_of_line(line, since) == 2, $sformatf(
        "consume-once miss and read made %0d DRAM reads, 2 expected", reads_of_line(line, since)));
  end
  test_end();
endtask

// A full-line stash write to a line held in a way outside its own mask
task automatic test_stash_hit_outside_mask();
  test_begin("stash_hit_outside_mask");
  memory_fixed(60);
  for (int round = 0; round < 8; round++) begin
    line_addr_t line;
    way_mask_t first_mask, stash_mask;
    int unsigned id;
    bit ok;
    line = fresh_line(rand_set());
    first_mask = one_way(below(8));
    stash_mask = round % 2 == 0 ? 16'hFF00 : 16'hFFFF & ~first_mask;
    id = send_write(0, line, rand_line(), round < 4 ? '1 : rand_partial_strb(), first_mask);
    run_wait(id, "write placing the line");
    id = send_write(1, line, rand_line(), '1, stash_mask, 3'd2, 1'b1);
    run_wait(id, "stash write to the resident line");
    id = send_read(2, line, BothHalves, AllWays);
    run_wait(id, "read after the stash write");
    id = send_write(3, line, rand_line(), rand_partial_strb(), AllWays);
    run_wait(id, "partial write after the stash write");
    id = send_read(0, line, BothHalves, AllWays);
    run_wait(id, "read after the partial write");
    id = send_read(1, line, BothHalves, AllWays, '0, 1'b1);
    run_wait(id, "consume-once read");
    wait_idle(3000, ok);
    id = send_read(2, line, BothHalves, AllWays);
    run_wait(id, "read after the consume-once");
    if (is_done(id) && !done_error[id]) begin
      expect_true(done_data[id] == image.read_line(line), $sformatf(
                  "round %0d: line %h after consume-once differs from DRAM", round, line));
    end
  end
  test_end();
endtask

// A miss that copies its line from an eviction entry, with writes merging around the copy
task automatic test_forward_merge_sweep();
  int cases;
  test_begin("forward_merge_sweep");
  memory_fixed(200);
  cases = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int offset = 0; offset <= 14; offset++) begin
      line_addr_t line;
      line_data_t written;
      line_strb_t strb;
      int unsigned around_id, read_id, write_id, final_id;
      longint unsigned start;
      line = fresh_line(rand_set());

      // An empty-mask full-line write leaves the line in a full eviction entry until its B
      around_id = send_write(0, line, rand_line(), '1, NoWays, 3'd4);
      run_wait(around_id, "empty-mask write");
      tick();
      start   = cycle;
      read_id = send_read(1, line, BothHalves, AllWays);
      until_cycle(longint'(start) + longint'(offset) + 1);
      written = rand_line();
      strb = kind == 0 ? '1 : kind == 1 ? rand_partial_strb() : rand_granule_strb();
      write_id = send_write(2, line, written, strb, AllWays);
      run_wait(read_id, "read copying from the eviction entry");
      run_wait(write_id, "write merging around the copy");
      final_id = send_read(3, line, BothHalves, AllWays);
      run_wait(final_id, "read back");
      if (is_done(
              final_id
          ) && !done_error[final_id] && is_done(
              write_id
          ) && !done_error[write_id]) begin
        for (int index = 0; index < LineBytes; index++) begin
          if (strb[index] && done_data[final_id][index*8+:8] != written[index*8+:8]) begin
            expect_true(1'b0, $sformatf(
                        "kind %0d offset %0d: byte %0d of %h lost the write acknowledged before the read",
                        kind,
                        offset,
                        index,
                        line
                        ));
            break;
          end
        end
      end
      cases++;
    end
    $display("%s: %0d cases done", name, cases);
  end
  test_end();
endtask

// DRAM errors: a failed fill answers every target with SLVERR, a failed write-back is reported
task automatic test_memory_errors();
  test_begin("memory_errors");
  memory_fixed(60);
  for (int round = 0; round < 6; round++) begin
    line_addr_t line;
    int unsigned read_id, write_id, target_id, check_id;
    line = fresh_line(rand_set());
    image.read_error_lines[line] = 1;
    read_id = send_read(0, line, BothHalves, AllWays);
    tick(1 + round);
    write_id  = send_write(1, line, rand_line(), rand_partial_strb(), AllWays);
    target_id = send_read(2, line, round % 2 == 0 ? 2'b01 : BothHalves, AllWays);
    run_wait(read_id, "read of a line whose fill fails");
    run_wait(write_id, "write merged into the failed fill");
    run_wait(target_id, "read target of the failed fill");
    expect_true(!is_done(read_id) || done_error[read_id], "read of a failed fill answered OKAY");
    check_id = send_read(3, line, BothHalves, AllWays);
    run_wait(check_id, "read after the failed fill");
  end

  // Write-backs answered with SLVERR, from a dirty eviction and from an empty-mask write
  for (int round = 0; round < 4; round++) begin
    line_addr_t victim, other;
    way_mask_t mask;
    int unsigned id;
    int set;
    bit ok;
    set = rand_set();
    victim = fresh_line(set);
    other = fresh_line(set);
    mask = one_way(below(NumWays));
    image.write_error_lines[victim] = 1;
    if (round % 2 == 0) begin
      id = send_write(0, victim, rand_line(), '1, mask);
      run_wait(id, "write making the victim dirty");
      id = send_read(1, other, BothHalves, mask);
      run_wait(id, "read evicting the dirty victim");
    end else begin
      id = send_write(0, victim, rand_line(), rand_partial_strb(), NoWays, 3'd4);
      run_wait(id, "empty-mask write");
    end
    wait_idle(3000, ok);
    expect_true(image.write_error_lines[victim] == 0, "write-back of the victim never sent");
    id = send_read(2, victim, BothHalves, AllWays);
    run_wait(id, "read after the failed write-back");
  end
  test_end();
endtask

// A partial or full write timed around the failed fill of the line's MSHR
task automatic test_failed_fill_merge_sweep();
  localparam int Latency = 60;
  int cases;
  int merged;
  test_begin("failed_fill_merge_sweep");
  memory_fixed(Latency);
  cases  = 0;
  merged = 0;
  for (int kind = 0; kind < 2; kind++) begin
    string outcomes;
    outcomes = "";
    for (int offset = -4; offset <= 6; offset++) begin
      line_addr_t line;
      line_data_t written, late_data, expected;
      line_strb_t strb, late_strb;
      int unsigned read_id, target_id, write_id, late_id, final_id;
      longint unsigned start, fill_ar, target;
      bit ok;
      line = fresh_line(rand_set());
      image.read_error_lines[line] = 1;

      // Miss, then give the failing fill a second read target
      tick();
      start   = cycle;
      read_id = send_read(0, line, BothHalves, AllWays);
      wait_event(ar_log, line, start, 500, fill_ar);
      if (fill_ar == 0) begin
        expect_true(1'b0, $sformatf("no fill read for a miss to %h", line));
        run_wait(read_id, "read of a line whose fill fails");
        continue;
      end
      target_id = send_read(2, line, kind == 0 ? 2'b01 : BothHalves, AllWays);

      // RVALID of the fill rises Latency cycles after its AR handshake
      target = longint'(fill_ar) + longint'(Latency) + longint'(offset);
      if (target <= cycle + 1) target = cycle + 1;
      until_cycle(target);
      written = rand_line();
      strb = kind == 0 ? rand_partial_strb() : '1;
      write_id = send_write(1, line, written, strb, AllWays);
      run_wait(read_id, "read of a line whose fill fails");
      run_wait(target_id, "read target of the failed fill");
      run_wait(write_id, "write timed to the failed fill");
      expect_true(!is_done(read_id) || done_error[read_id], $sformatf(
                  "offset %0d: read of a failed fill answered OKAY", offset));
      expect_true(!is_done(target_id) || done_error[target_id], $sformatf(
                  "offset %0d: read target of a failed fill answered OKAY", offset));
      if (is_done(write_id) && done_error[write_id]) begin
        merged++;
        outcomes = {outcomes, "E"};
      end else begin
        outcomes = {outcomes, "."};
      end

      // Write again once the slice is idle, when the MSHR has surely closed
      wait_idle(3000, ok);
      late_data = rand_line();
      late_strb = rand_partial_strb();
      late_id   = send_write(3, line, late_data, late_strb, AllWays);
      run_wait(late_id, "write after the failed fill closed");
      expect_true(!is_done(late_id) || !done_error[late_id], $sformatf(
                  "offset %0d: write after the failed fill answered SLVERR", offset));

      // Check that the swept write landed exactly when it was answered OKAY
      final_id = send_read(2, line, BothHalves, AllWays);
      run_wait(final_id, "read back");
      if (is_done(final_id) && !done_error[final_id] && is_done(write_id)) begin
        expected = image.read_line(line);
        for (int index = 0; index < LineBytes; index++) begin
          if (strb[index] && !done_error[write_id]) expected[index*8+:8] = written[index*8+:8];
          if (late_strb[index]) expected[index*8+:8] = late_data[index*8+:8];
        end
        expect_true(done_data[final_id] == expected, $sformatf(
                    "kind %0d offset %0d: line %h reads back wrong after a write answered %s",
                    kind,
                    offset,
                    line,
                    done_error[write_id] ? "SLVERR" : "OKAY"
                    ));
      end
      cases++;
    end
    $display("%s: %0d cases done, %0d writes merged into a failed fill (offsets -4 to 6: %s)",
             name, cases, merged, outcomes);
  end
  test_end();
endtask

// Random mix on a small set of lines
task automatic test_random(string test, int count, int unsigned stall, int unsigned read_errors,
                           int unsigned write_errors, int set_count, int tag_count,
                           int unsigned drain_stall, int unsigned push_stall);
  int unsigned set_pool[$];
  int unsigned tag_base;
  int sent;
  test_begin(test);
  memory_random(stall, read_errors, write_errors);
  mem.interleave_r = 1'b1;
  drain_stall_permille = drain_stall;
  push_stall_permille = push_stall;
  for (int index = 0; index < set_count; index++) set_pool.push_back(rand_set());
  tag_base = tag_next;
  tag_next += tag_count;
  sent = 0;
  while (sent < count) begin
    tick();
    for (int attempt = 0; attempt < 3 && sent < count; attempt++) begin
      int port;
      line_addr_t line;
      port = below(NumPorts);
      if (port_load(port) >= 24) continue;
      if (chance(850)) line = make_line(set_pool[below(set_count)], tag_base + below(tag_count));
      else line = make_line(rand_set(), tag_base + below(tag_count));
      random_request(port, line);
      sent++;
      if (sent % 500 == 0) begin
        $display("%s: %s %0d of %0d requests sent at cycle %0d", name, test, sent, count, cycle);
      end
    end
    if (chance(4)) begin
      int port;
      port = below(NumPorts);
      hold_drain[port] = !hold_drain[port] && chance(500);
    end
  end
  for (int port = 0; port < NumPorts; port++) hold_drain[port] = 1'b0;
  test_end();
endtask

function automatic void random_request(int port, line_addr_t line);
  part_id_t part;
  way_mask_t mask;
  int kind;
  part = part_id_t'(below(NumParts));
  mask = part_masks[part];
  kind = below(100);
  if (kind < 40) void'(send_read(port, line, rand_halves(), mask, part));
  else if (kind < 46) void'(send_read(port, line, rand_halves(), mask, part, 1'b1));
  else if (kind < 60) void'(send_write(port, line, rand_line(), '1, mask, part));
  else if (kind < 66) void'(send_write(port, line, rand_line(), '1, mask, part, 1'b1));
  else if (kind < 82) void'(send_write(port, line, rand_line(), rand_partial_strb(), mask, part));
  else if (kind < 94) void'(send_write(port, line, rand_line(), rand_granule_strb(), mask, part));
  else void'(send_write(port, line, rand_line(), rand_partial_strb(), mask, part, 1'b1));
endfunction

// A request's cycles from its push to its answer
function automatic int latency_of(int unsigned id);
  return int'(done_cycle[id] - done_push_cycle[id]);
endfunction

function automatic void expect_latency(int unsigned id, int limit, string what);
  if (is_done(id)) begin
    expect_true(latency_of(id) <= limit, $sformatf(
                "%s took %0d cycles, at most %0d allowed", what, latency_of(id), limit));
  end
endfunction

function automatic void expect_data(int unsigned id, line_data_t expected, string what);
  if (is_done(id) && !done_error[id]) begin
    expect_true(done_data[id] == expected, $sformatf(
                "%s returned %h, expected %h", what, done_data[id], expected));
  end
endfunction

function automatic line_data_t overlay(line_data_t base, line_data_t data, line_strb_t strb);
  for (int index = 0; index < LineBytes; index++) begin
    if (strb[index]) base[index*8+:8] = data[index*8+:8];
  end
  return base;
endfunction

function automatic int unsigned events_since(ref bus_event_t log[$], input longint unsigned since);
  int unsigned count;
  count = 0;
  foreach (log[index]) if (log[index].cycle >= since) count++;
  return count;
endfunction

// Wait until a log holds a number of events since a cycle
task automatic wait_events(ref bus_event_t log[$], input longint unsigned since,
                           input int unsigned count, input int timeout);
  int waited;
  waited = 0;
  while (events_since(
      log, since
  ) < count && waited < timeout && !hung) begin
    tick();
    waited++;
  end
endtask

// Wait for the cycle in which a B is presented, counted from a cycle on
task automatic wait_b(longint unsigned since, int unsigned index, int timeout,
                      output longint unsigned when);
  int found;
  wait_events(b_log, since, index + 1, timeout);
  when  = 0;
  found = 0;
  foreach (b_log[slot]) begin
    if (b_log[slot].cycle >= since) begin
      if (found == index) when = b_log[slot].cycle;
      found++;
    end
  end
endtask

// Reserved way: X and Y of one set take turns in a one-way mask before either fill returns
task automatic test_reserved_way_sweep();
  int unsigned rejects;
  test_begin("reserved_way_sweep");
  rejects = 0;
  for (int latency = 0; latency <= 10; latency++) begin
    for (int lag = 0; lag < 2; lag++) begin
      line_addr_t x, y;
      line_data_t x_dram, y_dram;
      way_mask_t mask;
      int unsigned ids[4];
      int unsigned rewinds_before;
      int set;
      memory_fixed(latency);
      set = rand_set();
      x = fresh_line(set);
      y = fresh_line(set);
      x_dram = image.read_line(x);
      y_dram = image.read_line(y);
      mask = one_way(below(NumWays));
      rewinds_before = rewinds[0] + rewinds[1];
      tick();
      ids[0] = send_read(0, x, BothHalves, mask, 3'd3);
      ids[2] = send_read(0, x, BothHalves, mask, 3'd3);
      tick(lag);
      ids[1] = send_read(1, y, BothHalves, mask, 3'd3);
      ids[3] = send_read(1, y, BothHalves, mask, 3'd3);
      foreach (ids[index]) begin
        run_wait(ids[index], "read of X or Y", 2000);
        expect_latency(ids[index], 2000, $sformatf("latency %0d: read of X or Y", latency));
      end
      expect_data(ids[0], x_dram, "first read of X");
      expect_data(ids[2], x_dram, "second read of X");
      expect_data(ids[1], y_dram, "first read of Y");
      expect_data(ids[3], y_dram, "second read of Y");
      rejects += rewinds[0] + rewinds[1] - rewinds_before;
    end
  end
  $display("%s: 22 cases done, %0d rejects of reads of X or Y", name, rejects);
  test_end();
endtask

// Replay block: a read and a consume-once read of a dirty line from one queue
task automatic test_dirty_read_then_consume();
  localparam int Latency = 60;
  int cases;
  test_begin("dirty_read_then_consume");
  memory_fixed(Latency);
  cases = 0;
  for (int variant = 0; variant < 2; variant++) begin
    for (int offset = variant == 0 ? 0 : -6; offset <= (variant == 0 ? 3 : 6); offset++) begin
      line_addr_t line;
      line_data_t dram, written, dirty;
      line_strb_t strb;
      int unsigned write_id, read_id, consume_id, later_id, writes_before;
      longint unsigned start, fill_ar, target;
      bit ok;
      line = fresh_line(rand_set());
      dram = image.read_line(line);
      written = rand_line();
      strb = variant == 0 ? '1 : rand_partial_strb();
      dirty = overlay(dram, written, strb);
      tick();
      start = cycle;
      write_id = send_write(0, line, written, strb, AllWays);
      if (variant == 0) begin

        // Resident and dirty, then the two reads spaced by offset cycles
        run_wait(write_id, "write making the line dirty");
        wait_idle(3000, ok);
        writes_before = image.writes_of(line);
        read_id = send_read(0, line, BothHalves, AllWays);
        tick(offset);
        consume_id = send_read(0, line, BothHalves, AllWays, '0, 1'b1);
      end else begin

        // Dirty in the MSHR, with the fill's RVALID offset cycles from the read
        writes_before = image.writes_of(line);
        wait_event(ar_log, line, start, 500, fill_ar);
        if (fill_ar == 0) begin
          expect_true(1'b0, $sformatf("no fill read for a write miss to %h", line));
          run_wait(write_id, "write miss");
          continue;
        end
        target = longint'(fill_ar) + longint'(Latency) - longint'(offset);
        if (target <= cycle + 1) target = cycle + 1;
        until_cycle(target);
        read_id = send_read(0, line, BothHalves, AllWays);
        consume_id = send_read(0, line, BothHalves, AllWays, '0, 1'b1);
      end
      run_wait(write_id, "write of the line");
      run_wait(read_id, "read of the dirty line");
      run_wait(consume_id, "consume-once read behind it");
      wait_idle(3000, ok);
      expect_data(read_id, dirty, $sformatf("variant %0d offset %0d: read", variant, offset));
      expect_data(consume_id, dirty, $sformatf(
                  "variant %0d offset %0d: consume-once read", variant, offset));
      expect_true(image.writes_of(line) == writes_before, $sformatf(
                  "variant %0d offset %0d: the dropped line was written back", variant, offset));
      later_id = send_read(1, line, BothHalves, AllWays);
      run_wait(later_id, "read after the consume-once");
      expect_data(later_id, dram, $sformatf(
                  "variant %0d offset %0d: read after the drop", variant, offset));
      cases++;
    end
  end
  $display("%s: %0d cases done", name, cases);
  test_end();
endtask

// AW order: a full and a partial write-back of one line, with the first AW held
task automatic test_aw_order_sweep();
  int cases;
  test_begin("aw_order_sweep");
  cases = 0;
  for (int mode = 0; mode < 2; mode++) begin
    for (int hold = 0; hold <= 20; hold++) begin
      line_addr_t y, other;
      line_data_t full_data, partial_data, expected;
      line_strb_t strb;
      way_mask_t  mask;
      int unsigned first_id, second_id, read_id;
      int waited;
      int set;
      bit ok;
      memory_fixed(20);
      set = rand_set();
      y = fresh_line(set);
      other = fresh_line(set);
      mask = one_way(below(NumWays));
      full_data = rand_line();
      partial_data = rand_line();
      strb = rand_partial_strb();
      expected = overlay(full_data, partial_data, strb);

      // Mode 1 makes Y dirty in a one-way mask, so a miss to another line evicts it
      if (mode == 1) begin
        first_id = send_write(0, y, full_data, '1, mask, 3'd3);
        run_wait(first_id, "write making Y dirty");
        wait_idle(3000, ok);
      end
      if (hold > 0) mem.aw_stall_permille = 1000;
      tick();
      if (mode == 0) first_id = send_write(0, y, full_data, '1, NoWays, 3'd4);
      else first_id = send_read(0, other, BothHalves, mask, 3'd3);
      second_id = send_write(0, y, partial_data, strb, NoWays, 3'd4);

      // Hold AWREADY low for hold cycles after the first AWVALID
      if (hold > 0) begin
        waited = 0;
        while (m_axi_awvalid !== 1'b1 && waited < 500) begin
          tick();
          waited++;
        end
        expect_true(m_axi_awvalid === 1'b1, "no write-back offered");
        tick(hold);
        mem.aw_stall_permille = 0;
      end
      run_wait(first_id, mode == 0 ? "full empty-mask write" : "miss evicting Y");
      run_wait(second_id, "partial empty-mask write");
      wait_idle(3000, ok);
      expect_true(image.read_line(y) == expected, $sformatf(
                  "mode %0d hold %0d: DRAM holds %h for %h, expected %h",
                  mode,
                  hold,
                  image.read_line(
                      y
                  ),
                  y,
                  expected
                  ));
      read_id = send_read(1, y, BothHalves, NoWays, 3'd4);
      run_wait(read_id, "empty-mask read back");
      expect_data(read_id, expected, $sformatf("mode %0d hold %0d: read back", mode, hold));
      cases++;
    end
  end
  $display("%s: %0d cases done", name, cases);
  test_end();
endtask

// B order: two write-backs of one line, a non-allocating read between their B responses
task automatic test_b_order_read();
  localparam int Latency = 50;
  localparam int Spacing = 12;
  int cases;
  int between;
  test_begin("b_order_read");
  memory_fixed(Latency);
  cases   = 0;
  between = 0;
  for (int mode = 0; mode < 3; mode++) begin
    for (int offset = 0; offset < 8; offset++) begin
      line_addr_t y, other;
      line_data_t older, younger, expected;
      line_strb_t strb;
      way_mask_t  mask;
      int unsigned id, first_id, second_id, read_id;
      longint unsigned start, first_aw, first_b, second_b;
      int set;
      bit ok;
      set = rand_set();
      y = fresh_line(set);
      other = fresh_line(set);
      mask = one_way(below(NumWays));
      older = rand_line();
      younger = rand_line();
      strb = mode == 2 ? rand_partial_strb() : '1;
      expected = overlay(older, younger, strb);

      // Mode 0 writes back a dirty victim first, modes 1 and 2 a full empty-mask write
      if (mode == 0) begin
        id = send_write(0, y, older, '1, mask, 3'd3);
        run_wait(id, "write making Y dirty");
        wait_idle(3000, ok);
      end
      tick();
      start = cycle;
      if (mode == 0) first_id = send_read(1, other, BothHalves, mask, 3'd3);
      else first_id = send_write(0, y, older, '1, NoWays, 3'd4);
      wait_event(aw_log, y, start, 500, first_aw);
      if (first_aw == 0) begin
        expect_true(1'b0, $sformatf("mode %0d: no first write-back of %h", mode, y));
        run_wait(first_id, "first request");
        continue;
      end
      until_cycle(longint'(first_aw) + longint'(Spacing));
      second_id = send_write(0, y, younger, strb, NoWays, 3'd4);
      run_wait(second_id, "second empty-mask write");

      // Read between the two B responses, which come back in order about Latency cycles late
      wait_b(start, 0, 500, first_b);
      until_cycle(longint'(first_b) + 1 + longint'(offset));
      read_id = send_read(2, y, BothHalves, NoWays, 3'd4);
      run_wait(first_id, "first request");
      run_wait(read_id, "empty-mask read between the B responses");
      wait_b(start, 1, 500, second_b);
      if (is_done(read_id) && done_push_cycle[read_id] < second_b) between++;
      if (is_done(
              second_id
          ) && is_done(
              read_id
          ) && done_cycle[second_id] < done_push_cycle[read_id]) begin
        expect_data(read_id, expected, $sformatf(
                    "mode %0d offset %0d: read between the B responses", mode, offset));
      end
      wait_idle(3000, ok);
      expect_true(image.read_line(y) == expected, $sformatf(
                  "mode %0d offset %0d: DRAM does not hold the younger write of %h", mode, offset, y
                  ));
      cases++;
    end
  end
  $display("%s: %0d cases done, %0d reads issued between the two B responses", name, cases,
           between);
  expect_true(between * 2 >= cases, "too few reads fell between the two B responses");
  test_end();
endtask

// Same-set gap: two ports read one missing line 0 to 3 cycles apart
task automatic test_same_set_gap();
  int cases;
  test_begin("same_set_gap");
  memory_fixed(60);
  cases = 0;
  for (int kind = 0; kind < 2; kind++) begin
    for (int gap = 0; gap <= 3; gap++) begin
      for (int pair = 0; pair < 2; pair++) begin
        line_addr_t line;
        line_data_t dram;
        way_mask_t  mask;
        int unsigned first_id, second_id, reads_before;
        longint unsigned start;
        bit ok;
        line = fresh_line(rand_set());
        dram = image.read_line(line);
        mask = kind == 0 ? AllWays : one_way(below(NumWays));
        reads_before = image.reads_of(line);
        tick();
        start = cycle;
        first_id = send_read(pair * 2, line, BothHalves, mask);
        tick(gap);
        second_id = send_read(pair * 2 + 1, line, BothHalves, mask);
        run_wait(first_id, "first read of the missing line");
        run_wait(second_id, "second read of the missing line");
        wait_idle(3000, ok);
        expect_true(image.reads_of(line) - reads_before == 1, $sformatf(
                    "kind %0d gap %0d: %0d reads of %h at the memory, 1 expected",
                    kind,
                    gap,
                    image.reads_of(
                        line
                    ) - reads_before,
                    line
                    ));
        expect_true(reads_of_line(line, start) == 1, $sformatf(
                    "kind %0d gap %0d: %0d ARs for %h", kind, gap, reads_of_line(line, start), line
                    ));
        expect_data(first_id, dram, $sformatf("kind %0d gap %0d: first read", kind, gap));
        expect_data(second_id, dram, $sformatf("kind %0d gap %0d: second read", kind, gap));
        cases++;
      end
    end
  end
  $display("%s: %0d cases done", name, cases);
  test_end();
endtask

// Registered forward: a miss, then another line of its set 1 to 4 cycles later
task automatic test_forward_same_set();
  int cases;
  test_begin("forward_same_set");
  memory_fixed(60);
  cases = 0;
  for (int kind = 0; kind < 6; kind++) begin
    for (int gap = 1; gap <= 4; gap++) begin
      line_addr_t x, y, z;
      line_data_t written;
      line_strb_t strb;
      way_mask_t  mask;
      int unsigned miss_id, second_id, third_id, x_id, y_id;
      int set;
      set = rand_set();
      x = fresh_line(set);
      y = fresh_line(set);
      z = fresh_line(set);
      mask = one_way(below(NumWays));
      written = rand_line();
      strb = rand_partial_strb();
      if (kind == 4) prime(2, y, AllWays & ~mask);
      tick();
      miss_id = send_read(0, x, BothHalves, mask, 3'd3);
      tick(gap);
      case (kind)
        0: second_id = send_write(1, y, written, strb, NoWays, 3'd4);
        1: second_id = send_read(1, y, BothHalves, NoWays, 3'd4);
        2: second_id = send_read(1, y, BothHalves, AllWays);
        3: second_id = send_write(1, y, written, strb, AllWays);
        4: second_id = send_write(1, y, written, strb, AllWays);
        default: second_id = send_read(1, y, BothHalves, mask, 3'd3);
      endcase

      // A later miss in the same way needs the reservation kept intact
      third_id = send_read(3, z, BothHalves, mask, 3'd3);
      run_wait(miss_id, "miss");
      run_wait(second_id, "request to another line of the set");
      run_wait(third_id, "miss to a third line of the set");
      x_id = send_read(2, x, BothHalves, AllWays);
      y_id = send_read(2, y, BothHalves, AllWays);
      run_wait(x_id, "read back of X");
      run_wait(y_id, "read back of Y");
      if (kind == 0 || kind == 3 || kind == 4) begin
        if (is_done(
                second_id
            ) && !done_error[second_id] && is_done(
                y_id
            ) && !done_error[y_id]) begin
          expect_true(overlay(done_data[y_id], written, strb) == done_data[y_id], $sformatf(
                      "kind %0d gap %0d: read back of %h lost the acknowledged write", kind, gap, y
                      ));
        end
      end
      cases++;
    end
  end
  $display("%s: %0d cases done", name, cases);
  test_end();
endtask

// Resources at issue: hits while every MSHR or eviction entry is held

line_addr_t hit_lines[$];

// Hits of one port, one at a time; the longest read and write latency
task automatic hit_latency(int port, int rounds, output int read_worst, output int write_worst);
  read_worst  = 0;
  write_worst = 0;
  for (int round = 0; round < rounds; round++) begin
    line_addr_t  line;
    line_strb_t  strb;
    int unsigned id;
    line = hit_lines[round%hit_lines.size()];
    id   = send_read(port, line, 2'b01, AllWays);
    run_wait(id, "read hit", 2000);
    if (is_done(id) && latency_of(id) > read_worst) read_worst = latency_of(id);
    strb = round % 2 == 0 ? granule_strb(below(GranulesPerLine / 2)) : byte_strb(below(StrbWidth));
    id   = send_write(port, line, rand_line(), strb, AllWays);
    run_wait(id, "write hit", 2000);
    if (is_done(id) && latency_of(id) > write_worst) write_worst = latency_of(id);
  end
endtask

// Wait until the hold stage has taken a number of fills or B responses
task automatic wait_held(bit responses, int unsigned count);
  int waited;
  waited = 0;
  while ((responses ? b_held.size() : r_held.size() / 2) < count && waited < 1000 && !hung) begin
    tick();
    waited++;
  end
endtask

// Take every MSHR with held fills, or every eviction entry with held B responses
task automatic occupy(bit evictions, int set_base, output longint unsigned since);
  int unsigned count;
  count = evictions ? NumEvict : NumMshrs;
  since = cycle;
  if (evictions) hold_b = 1'b1;
  else hold_r = 1'b1;
  for (int index = 0; index < count; index++) begin
    line_addr_t line;
    line = make_line((set_base + index) % SetsPerSlice, tag_next++);
    if (evictions) begin
      void'(send_write(1 + index % 3, line, rand_line(), rand_partial_strb(), NoWays, 3'd4));
    end else begin
      void'(send_read(1 + index % 3, line, BothHalves, 16'hFF00, 3'd2));
    end
  end
  if (evictions) begin
    wait_events(aw_log, since, count, 3000);
    wait_held(1'b1, count);
    expect_true(events_since(aw_log, since) == count && b_held.size() == count, $sformatf(
                "%0d write-backs sent and %0d B held, %0d expected",
                events_since(
                    aw_log, since
                ),
                b_held.size(),
                count
                ));
  end else begin
    wait_events(ar_log, since, count, 3000);
    wait_held(1'b0, count);
    expect_true(events_since(ar_log, since) == count && r_held.size() == 2 * count, $sformatf(
                "%0d fills requested and %0d beats held, %0d fills expected",
                events_since(
                    ar_log, since
                ),
                r_held.size(),
                count
                ));
  end
endtask

task automatic release_all();
  bit ok;
  hold_r = 1'b0;
  hold_b = 1'b0;
  wait_idle(20000, ok);
endtask

task automatic test_resources_at_issue();
  localparam int Slack = 4;
  int base_read, base_write, read_worst, write_worst;
  int set_base;
  test_begin("resources_at_issue");
  memory_fixed(10);
  hit_lines.delete();
  set_base = rand_set();
  for (int index = 0; index < 8; index++) begin
    hit_lines.push_back(fresh_line((set_base + 3 * index) % SetsPerSlice));
    prime(0, hit_lines[index], 16'h00FF);
  end

  // Unloaded hit latency
  tick(20);
  hit_latency(0, 8, base_read, base_write);
  $display("%s: unloaded hit latency %0d cycles for reads, %0d for writes", name, base_read,
           base_write);

  // Every MSHR or every eviction entry held, one more request waiting on port 1
  for (int evictions = 0; evictions < 2; evictions++) begin
    line_addr_t extra;
    longint unsigned since;
    int unsigned extra_id;
    string what;
    what = evictions != 0 ? "eviction entry" : "MSHR";
    occupy(evictions != 0, set_base, since);
    extra = fresh_line((set_base + 7) % SetsPerSlice);
    if (evictions != 0) extra_id = send_write(1, extra, rand_line(), '1, NoWays, 3'd4);
    else extra_id = send_read(1, extra, BothHalves, 16'hFF00, 3'd2);
    tick(30);
    hit_latency(0, 8, read_worst, write_worst);
    $display("%s: with every %s held, hit latency %0d cycles for reads, %0d for writes", name,
             what, read_worst, write_worst);
    expect_true(
        read_worst <= base_read + Slack, $sformatf(
        "read hits took %0d cycles with every %s held, unloaded %0d", read_worst, what, base_read));
    expect_true(
        write_worst <= base_write + Slack, $sformatf(
        "write hits took %0d cycles with every %s held, unloaded %0d", write_worst, what, base_write
        ));
    expect_true(!is_done(extra_id), $sformatf(
                "request beyond the last %s finished while all were held", what));
    release_all();
    run_wait(extra_id, "request waiting for a free resource", 2000);

    // The waiting request on port 0 itself gets the one resource released, then port 0 hits
    begin
      longint unsigned taken;
      occupy(evictions != 0, set_base + 1, since);
      extra = fresh_line((set_base + 5) % SetsPerSlice);
      if (evictions != 0) extra_id = send_write(0, extra, rand_line(), '1, NoWays, 3'd4);
      else extra_id = send_read(0, extra, BothHalves, 16'hFF00, 3'd2);
      tick(50);
      expect_true(!is_done(extra_id), $sformatf("port 0 request finished with every %s held", what
                  ));
      if (evictions != 0) begin
        expect_true(writebacks_of_line(extra, since) == 0, "write-back sent without a free entry");
        release_b_responses = 1;
        wait_event(aw_log, extra, since, 1000, taken);
      end else begin
        expect_true(reads_of_line(extra, since) == 0, "fill requested without a free MSHR");
        release_r_bursts = 1;
        wait_event(ar_log, extra, since, 1000, taken);
      end
      expect_true(taken != 0, $sformatf("port 0 request never took the released %s", what));
      tick(40);
      expect_true(release_r_bursts == 0 && release_b_responses == 0,
                  "released response not taken by the slice");
      if (evictions != 0) wait_held(1'b1, NumEvict);
      else wait_held(1'b0, NumMshrs);
      expect_true(
          (evictions != 0 ? b_held.size() : r_held.size() / 2) ==
                  (evictions != 0 ? NumEvict : NumMshrs),
          $sformatf("every %s is not held again after port 0 took the released one", what));
      hit_latency(0, 8, read_worst, write_worst);
      $display("%s: port 0 behind its own resource wait: hit latency %0d for reads, %0d for writes",
               name, read_worst, write_worst);
      expect_true(read_worst <= base_read + Slack, $sformatf(
                  "port 0 read hits took %0d cycles after its wait for %s, unloaded %0d",
                  read_worst,
                  what,
                  base_read
                  ));
      expect_true(write_worst <= base_write + Slack, $sformatf(
                  "port 0 write hits took %0d cycles after its wait for %s, unloaded %0d",
                  write_worst,
                  what,
                  base_write
                  ));
      release_all();
      run_wait(extra_id, "port 0 request after the release", 2000);
    end
  end
  test_end();
endtask

// Wake-up window: an empty-mask read of Y and a write of Y behind it, fill swept around the write
task automatic test_wake_window_sweep();
  localparam int Latency = 40;
  int cases;
  test_begin("wake_window_sweep");
  memory_fixed(Latency);
  cases = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int offset = -5; offset <= 5; offset++) begin
      line_addr_t y;
      line_data_t written;
      line_strb_t strb;
      way_mask_t  mask;
      part_id_t   part;
      int unsigned read_id, write_id, check_id;
      longint unsigned start, fill_ar, target;
      bit ok;
      y = fresh_line(rand_set());
      written = rand_line();
      strb = kind == 0 ? '1 : kind == 1 ? rand_partial_strb() : byte_strb(below(StrbWidth));
      mask = kind == 2 ? AllWays : NoWays;
      part = kind == 2 ? 3'd0 : 3'd4;
      tick();
      start   = cycle;
      read_id = send_read(1, y, BothHalves, NoWays, 3'd4);
      wait_event(ar_log, y, start, 500, fill_ar);
      if (fill_ar == 0) begin
        expect_true(1'b0, $sformatf("no fill read for the empty-mask read of %h", y));
        run_wait(read_id, "empty-mask read");
        continue;
      end

      // RVALID rises Latency cycles after the AR handshake; the write issues the cycle after its
      // push, so the fill lands offset cycles after the write's issue
      target = longint'(fill_ar) + longint'(Latency) - longint'(offset) - 1;
      if (target <= cycle + 1) target = cycle + 1;
      until_cycle(target);
      write_id = send_write(1, y, written, strb, mask, part);
      wait_done(write_id, 200, ok);
      expect_true(ok, $sformatf(
                  "kind %0d offset %0d: write not acknowledged in 200 cycles", kind, offset));
      expect_latency(write_id, 200, $sformatf("kind %0d offset %0d: write", kind, offset));
      run_wait(read_id, "empty-mask read");
      wait_idle(3000, ok);
      if (kind != 2 && is_done(write_id) && !done_error[write_id]) begin
        expect_true(overlay(image.read_line(y), written, strb) == image.read_line(y), $sformatf(
                    "kind %0d offset %0d: DRAM lacks the empty-mask write to %h", kind, offset, y));
      end
      check_id = send_read(2, y, BothHalves, AllWays);
      run_wait(check_id, "read back");
      if (is_done(
              write_id
          ) && !done_error[write_id] && is_done(
              check_id
          ) && !done_error[check_id]) begin
        expect_true(overlay(done_data[check_id], written, strb) == done_data[check_id], $sformatf(
                    "kind %0d offset %0d: read back of %h lacks the write", kind, offset, y));
      end
      cases++;
    end
  end
  $display("%s: %0d cases done", name, cases);
  test_end();
endtask

`include "tb_slice_maint_tests.svh"
`include "tb_slice_ack_tests.svh"

// Run every test, or only those named by +test=NAME
function automatic bit selected(string test);
  string only;
  if (!$value$plusargs("test=%s", only)) return 1'b1;
  return only == test;
endfunction

task automatic run_tests();
  if (selected("smoke")) test_smoke();
  if (selected("mask_confinement")) test_mask_confinement();
  if (selected("stash_and_consume")) test_stash_and_consume();
  if (selected("partial_write_back_to_back")) test_partial_then_full();
  if (selected("fill_install_sweep")) test_fill_install_sweep();
  if (selected("consume_between_reads")) test_consume_between_reads();
  if (selected("evict_b_sweep")) test_evict_b_sweep();
  if (selected("held_response_queue")) test_held_response_queue();
  if (selected("ordered_reads_around_write")) test_ordered_reads_around_write();
  if (selected("hits_under_writebacks")) test_hits_under_writebacks();
  if (selected("memory_errors")) test_memory_errors();
  if (selected("stash_hit_outside_mask")) test_stash_hit_outside_mask();
  if (selected("forward_merge_sweep")) test_forward_merge_sweep();
  if (selected("failed_fill_merge_sweep")) test_failed_fill_merge_sweep();
  if (selected("random")) test_random("random", 8000, 100, 0, 0, 4, 24, 200, 100);
  if (selected("random_backpressure")) begin
    test_random("random_backpressure", 4000, 400, 0, 0, 2, 24, 600, 300);
  end
  if (selected("random_errors")) test_random("random_errors", 4000, 200, 20, 20, 3, 24, 300, 100);
  if (selected("random_one_set")) test_random("random_one_set", 4000, 100, 0, 0, 1, 20, 200, 50);
  if (selected("random_few_lines")) test_random("random_few_lines", 4000, 100, 0, 0, 1, 3, 300, 50);
  if (selected("reserved_way_sweep")) test_reserved_way_sweep();
  if (selected("dirty_read_then_consume")) test_dirty_read_then_consume();
  if (selected("aw_order_sweep")) test_aw_order_sweep();
  if (selected("b_order_read")) test_b_order_read();
  if (selected("same_set_gap")) test_same_set_gap();
  if (selected("forward_same_set")) test_forward_same_set();
  if (selected("resources_at_issue")) test_resources_at_issue();
  if (selected("wake_window_sweep")) test_wake_window_sweep();
  if (selected("walk_scope")) test_walk_scope();
  if (selected("walk_idle_time")) test_walk_idle_time();
  if (selected("walk_rearm")) test_walk_rearm();
  if (selected("prefill")) test_prefill();
  if (selected("counters")) test_counters();
  if (selected("ecc_reports")) test_ecc_reports();
  if (selected("held_credits_replays")) test_held_credits_replays();
  if (selected("hits_under_walk")) test_hits_under_walk();
  if (selected("walk_under_writebacks")) test_walk_under_writebacks();
  if (selected("walk_pending_lines")) test_walk_pending_lines();
  if (selected("readout_reports_under_errors")) test_readout_reports_under_errors();
  if (selected("walk_lane_window")) test_walk_lane_window();
  if (selected("replay_under_hits")) test_replay_under_hits();
  if (selected("merged_write_acks")) test_merged_write_acks();
  if (selected("install_edge_acks")) test_install_edge_acks();
  if (selected("failed_fill_acks")) test_failed_fill_acks();
  if (selected("consume_rearm_acks")) test_consume_rearm_acks();
  if (selected("replay_other_port")) test_replay_other_port();
endtask

