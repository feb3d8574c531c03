// Slice tests of write targets acknowledged at the install

// Granules written by one of up to eight writes, so the writes of a case never share a byte
function automatic line_strb_t write_granule(int index);
  return granule_strb(index % GranulesPerLine);
endfunction

// Several ports merge writes, and maybe reads, into one missing line. Every write is
// acknowledged at the install without a replay slot of its own, also while a read target of
// port 2 waits for response credit, and the read back matches the reference model.
task automatic test_merged_write_acks();
  localparam int Latency = 60;
  int cases;
  test_begin("merged_write_acks");
  memory_fixed(Latency);
  cases = 0;
  for (int pattern = 0; pattern < 6; pattern++) begin
    for (int held = 0; held < 2; held++) begin
      line_addr_t line, filler;
      line_data_t expected;
      line_strb_t known;
      int unsigned write_ids[$];
      int unsigned read_ids[$];
      int unsigned final_id;
      longint unsigned start;
      longint unsigned replays_before;
      int writes_sent;
      int fills;
      line   = fresh_line(rand_set());
      filler = fresh_line(rand_set());
      prime(3, filler, AllWays);
      // Leave port 2 the credit for one read only, so that its read merges and then waits
      // for credit at the install, while its later write must still be acknowledged
      if (held != 0) fill_response_queue(2, filler, RspQueueDepth - 2);
      replays_before = write_replays;
      writes_sent = 0;
      tick();
      start = cycle;

      // Send the targets back to back, well inside the fill latency
      case (pattern)
        0: begin
          for (int port = 0; port < 3; port++) begin
            write_ids.push_back(send_write(
                                port, line, rand_line(), write_granule(writes_sent++), AllWays));
          end
        end
        1: begin
          read_ids.push_back(send_read(3, line, BothHalves, AllWays));
          for (int port = 0; port < 3; port++) begin
            write_ids.push_back(send_write(
                                port, line, rand_line(), write_granule(writes_sent++), AllWays));
          end
        end
        2: begin
          write_ids.push_back(send_write(0, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
          read_ids.push_back(send_read(2, line, 2'b01, AllWays));
          write_ids.push_back(send_write(1, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
          read_ids.push_back(send_read(3, line, BothHalves, AllWays));
          write_ids.push_back(send_write(3, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
          write_ids.push_back(send_write(2, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
        end
        3: begin
          for (int index = 0; index < 7; index++) begin
            write_ids.push_back(
                send_write(
                index % NumPorts, line, rand_line(), write_granule(writes_sent++), AllWays));
          end
        end
        4: begin
          // Full-line stash write at the head, which fetches nothing, then a partial write of
          // the same port over part of it and writes and a read of other ports
          write_ids.push_back(send_write(0, line, rand_line(), '1, AllWays, '0, 1'b1));
          write_ids.push_back(send_write(0, line, rand_line(), rand_partial_strb(), AllWays));
          write_ids.push_back(send_write(1, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
          read_ids.push_back(send_read(2, line, BothHalves, AllWays));
          write_ids.push_back(send_write(3, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
        end
        default: begin
          // A consume-once read between the writes drops the line with the writes before it
          write_ids.push_back(send_write(0, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
          read_ids.push_back(send_read(2, line, BothHalves, AllWays, '0, 1'b1));
          write_ids.push_back(send_write(1, line, rand_line(), write_granule(writes_sent++), AllWays
                              ));
          read_ids.push_back(send_read(3, line, BothHalves, AllWays));
        end
      endcase

      // Every write is acknowledged even while port 2 takes no response
      foreach (write_ids[index]) run_wait(write_ids[index], "merged write", 3000);
      foreach (write_ids[index]) begin
        expect_true(
            is_done(write_ids[index]) && !done_error[write_ids[index]], $sformatf(
            "pattern %0d held %0d: write %0d answered SLVERR or not at all", pattern, held, index));
      end
      if (held != 0) begin
        tick(20);
        hold_drain[2] = 1'b0;
      end
      foreach (read_ids[index]) run_wait(read_ids[index], "merged read");

      // One fill served every target, and no write target took a replay slot. The stash write
      // fetches nothing if it comes first, and a read replayed after the consume-once read
      // dropped the line fetches it again.
      fills = reads_of_line(line, start);
      expect_true(fills == 1 || (pattern == 4 && fills == 0) || (pattern == 5 && fills == 2),
                  $sformatf("pattern %0d held %0d: %0d fill reads of the line", pattern, held, fills
                  ));
      expect_true(write_replays == replays_before, $sformatf(
                  "pattern %0d held %0d: %0d write targets replayed",
                  pattern,
                  held,
                  write_replays - replays_before
                  ));

      // Read the line back and compare it with the reference model. The stash write overlaps
      // the writes of other ports, whose order is free, and the consume-once read drops the
      // line, so for these two the model may accept more than one value and checks the read
      // itself.
      final_id = send_read(1, line, BothHalves, AllWays);
      run_wait(final_id, "read back");
      model.settled_line(line, expected, known);
      if (pattern < 4) begin
        expect_true(
            known == '1, $sformatf(
            "pattern %0d held %0d: reference model leaves bytes %h open", pattern, held, ~known));
        expect_data(final_id, expected, $sformatf("pattern %0d held %0d read back", pattern, held));
      end
      cases++;
    end
    $display("%s: pattern %0d done, %0d cases, %0d write replays in all", name, pattern, cases,
             write_replays);
  end
  test_end();
endtask

// Writes of two more ports timed around the install of a write miss: merged just before the
// install is offered, or refused and retried once it is. Either way no write target replays.
task automatic test_install_edge_acks();
  localparam int Latency = 60;
  int cases;
  test_begin("install_edge_acks");
  memory_fixed(Latency);
  cases = 0;
  for (int offset = -6; offset <= 8; offset++) begin
    line_addr_t line;
    line_data_t expected;
    line_strb_t known;
    int unsigned ids[3];
    int unsigned final_id;
    longint unsigned start, fill_ar, target;
    longint unsigned replays_before;
    line = fresh_line(rand_set());
    replays_before = write_replays;
    tick();
    start  = cycle;
    ids[0] = send_write(0, line, rand_line(), write_granule(0), AllWays);
    wait_event(ar_log, line, start, 500, fill_ar);
    if (fill_ar == 0) begin
      expect_true(1'b0, $sformatf("no fill read for a write miss to %h", line));
      run_wait(ids[0], "first write");
      continue;
    end
    target = longint'(fill_ar) + longint'(Latency) + longint'(offset);
    if (target <= cycle + 1) target = cycle + 1;
    until_cycle(target);
    ids[1] = send_write(1, line, rand_line(), write_granule(1), AllWays);
    tick();
    ids[2] = send_write(2, line, rand_line(), write_granule(2), AllWays);
    foreach (ids[index]) begin
      run_wait(ids[index], "write around the install");
      expect_true(is_done(ids[index]) && !done_error[ids[index]], $sformatf(
                  "offset %0d: write %0d answered SLVERR or not at all", offset, index));
    end
    expect_true(write_replays == replays_before, $sformatf(
                "offset %0d: %0d write targets replayed", offset, write_replays - replays_before));
    final_id = send_read(3, line, BothHalves, AllWays);
    run_wait(final_id, "read back");
    model.settled_line(line, expected, known);
    expect_true(known == '1, $sformatf("offset %0d: reference model leaves bytes open", offset));
    expect_data(final_id, expected, $sformatf("offset %0d read back", offset));
    cases++;
  end
  $display("%s: %0d cases done, %0d write replays in all", name, cases, write_replays);
  test_end();
endtask

// A fill that fails answers every merged write with SLVERR at its replay, and the line keeps
// what DRAM holds
task automatic test_failed_fill_acks();
  int cases;
  test_begin("failed_fill_acks");
  cases = 0;
  for (int round = 0; round < 4; round++) begin
    line_addr_t line;
    line_data_t expected;
    line_strb_t known;
    int unsigned write_ids[$];
    int unsigned read_id;
    int unsigned final_id;
    longint unsigned failed_before;
    line = fresh_line(rand_set());
    failed_before = failed_write_replays;
    memory_random(0, 1000, 0);
    mem.latency_min = 80;
    mem.latency_max = 80;
    tick();
    for (int port = 0; port < 3; port++) begin
      write_ids.push_back(send_write(port, line, rand_line(), write_granule(port), AllWays));
    end
    read_id = send_read(3, line, BothHalves, AllWays);
    foreach (write_ids[index]) begin
      run_wait(write_ids[index], "write into a failing fill");
      expect_true(is_done(write_ids[index]) && done_error[write_ids[index]], $sformatf(
                  "round %0d: write %0d into a failed fill not answered SLVERR", round, index));
    end
    run_wait(read_id, "read of a failing fill");
    expect_true(is_done(read_id) && done_error[read_id], $sformatf(
                "round %0d: read of a failed fill not answered SLVERR", round));
    expect_true(failed_write_replays - failed_before == 3, $sformatf(
                "round %0d: %0d write targets of the failed fill replayed, expected 3",
                round,
                failed_write_replays - failed_before
                ));
    memory_fixed(60);
    final_id = send_read(1, line, BothHalves, AllWays);
    run_wait(final_id, "read back");
    model.settled_line(line, expected, known);
    expect_true(known == '1, $sformatf("round %0d: reference model leaves bytes open", round));
    expect_data(final_id, expected, $sformatf("round %0d read back", round));
    cases++;
  end
  $display("%s: %0d cases done", name, cases);
  test_end();
endtask

// Every request sent so far has passed S2
function automatic bit all_committed();
  for (int port = 0; port < NumPorts; port++) if (pending[port].size() != 0) return 1'b0;
  foreach (open_reads[key]) if (!open_reads[key].committed) return 1'b0;
  foreach (open_writes[key]) if (!open_writes[key].committed) return 1'b0;
  return 1'b1;
endfunction

// A consume-once target drops the installed line, the next read target misses and re-arms the
// MSHR while a write target behind it has its ack queued or sent. Each write must be acknowledged
// exactly once, also when the new fill fails, and a write merged after the re-arm must stay.
task automatic test_consume_rearm_acks();
  localparam int Latency = 60;
  localparam int OtherLines = 12;
  int cases;
  int queued_cases;
  test_begin("consume_rearm_acks");
  cases = 0;
  queued_cases = 0;
  for (int failing = 0; failing < 2; failing++) begin
    for (int crowded = 0; crowded < 2; crowded++) begin
      for (int head_write = 0; head_write < 2; head_write++) begin
        line_addr_t  line;
        int unsigned write_ids[$];
        int unsigned head_id, consume_id, read_id, write_id, late_id, final_id;
        int unsigned acks_before[NumPorts];
        int unsigned writes_sent[NumPorts];
        longint unsigned start, fill_ar, rearm_at;
        int waited;
        bit ok;
        string label;
        label = $sformatf("failing %0d crowded %0d head write %0d", failing, crowded, head_write);
        memory_fixed(Latency);
        line = fresh_line(rand_set());
        tick();
        start = cycle;
        for (int port = 0; port < NumPorts; port++) begin
          acks_before[port] = acks_seen[port];
          writes_sent[port] = 0;
        end

        // Crowd the acknowledge pick with seven merged writes in each of twelve MSHRs, whose
        // fills are held and land just ahead of the fill of the line
        if (crowded != 0) begin
          hold_r = 1'b1;
          for (int other = 0; other < OtherLines; other++) begin
            line_addr_t other_line;
            other_line = fresh_line(rand_set());
            for (int index = 0; index < 7; index++) begin
              int port;
              port = (other + index) % NumPorts;
              write_ids.push_back(send_write(
                                  port, other_line, rand_line(), write_granule(index), AllWays));
              writes_sent[port]++;
            end
          end
          waited = 0;
          while (!all_committed() && waited < 3000) begin
            tick();
            waited++;
          end
          expect_true(all_committed(), $sformatf("%s: crowding writes not taken", label));
        end

        // Build the target list in arrival order: head, consume-once read, read, write
        if (head_write != 0) begin
          head_id = send_write(3, line, rand_line(), write_granule(0), AllWays);
          write_ids.push_back(head_id);
          writes_sent[3]++;
        end else begin
          head_id = send_read(3, line, BothHalves, AllWays);
        end
        tick(4);
        consume_id = send_read(0, line, BothHalves, AllWays, '0, 1'b1);
        tick(4);
        read_id = send_read(2, line, BothHalves, AllWays);
        tick(4);
        write_id = send_write(1, line, rand_line(), write_granule(1), AllWays);
        write_ids.push_back(write_id);
        writes_sent[1]++;

        // Fail the fill of the re-arm only
        wait_event(ar_log, line, start, 3000, fill_ar);
        expect_true(fill_ar != 0, $sformatf("%s: no fill read of the line", label));
        if (failing != 0) image.read_error_lines[line] = 1;
        tick(8);
        hold_r = 1'b0;

        // Merge a write of port 3 into the re-armed MSHR; it follows the drop and must stay
        wait_event(rearm_log, line, start, 3000, rearm_at);
        expect_true(rearm_at != 0, $sformatf("%s: the MSHR was not re-armed", label));
        late_id = send_write(3, line, rand_line(), write_granule(2), AllWays);
        write_ids.push_back(late_id);
        writes_sent[3]++;
        if (crowded != 0 && rearm_at != 0 && (!is_done(
                write_id
            ) || done_cycle[write_id] > rearm_at)) begin
          queued_cases++;
        end

        foreach (write_ids[index]) run_wait(write_ids[index], "write", 4000);
        run_wait(head_id, "head target");
        run_wait(consume_id, "consume-once read");
        run_wait(read_id, "read re-armed by the drop");
        wait_idle(4000, ok);
        tick(100);

        // Exactly one acknowledgement per write line request, and the expected responses
        for (int port = 0; port < NumPorts; port++) begin
          expect_true(acks_seen[port] - acks_before[port] == writes_sent[port], $sformatf(
                      "%s: port %0d got %0d write acks for %0d writes",
                      label,
                      port,
                      acks_seen[port] - acks_before[port],
                      writes_sent[port]
                      ));
        end
        expect_true(is_done(write_id) && !done_error[write_id], $sformatf(
                    "%s: write behind the consume-once read not answered OKAY", label));
        expect_true(is_done(read_id) && (done_error[read_id] == (failing != 0)), $sformatf(
                    "%s: re-armed read answered with the wrong status", label));
        expect_true(is_done(late_id) && (done_error[late_id] == (failing != 0)), $sformatf(
                    "%s: write merged after the re-arm answered with the wrong status", label));
        expect_true(reads_of_line(line, start) == 2, $sformatf(
                    "%s: %0d fill reads of the line, expected 2", label, reads_of_line(line, start)
                    ));

        // Read the line back; the reference model checks it
        final_id = send_read(1, line, BothHalves, AllWays);
        run_wait(final_id, "read back");
        cases++;
        $display("%s: %s done, write ack %s at the re-arm", name, label, (is_done(write_id
                 ) && done_cycle[write_id] <= rearm_at) ? "sent" : "queued");
      end
    end
  end
  expect_true(queued_cases > 0, "no case re-armed the MSHR with the write ack still queued");
  $display("%s: %0d cases done, %0d with the write ack queued at the re-arm", name, cases,
           queued_cases);
  test_end();
endtask

// Port 2 misses on X and then holds its responses, port 0's write merges and is acknowledged
// at the install. Port 0's later read of X and its next requests must finish while port 2
// still holds its read target, because a port with no read target in the MSHR cannot see
// data go backwards there.
task automatic test_replay_other_port();
  localparam int Bound = 300;
  int cases;
  test_begin("replay_other_port");
  cases = 0;
  for (int credits = 0; credits < 2; credits++) begin
    for (int after = 0; after < 4; after++) begin
      line_addr_t line, filler, other;
      int unsigned held_id, write_id, read_id, next_id, own_id;
      longint unsigned sent;
      string label;
      label = $sformatf("credits %0d request %0d", credits, after);
      memory_fixed(100);
      line   = fresh_line(rand_set());
      filler = fresh_line(rand_set());
      other  = fresh_line(rand_set());
      prime(2, filler, AllWays);
      prime(0, other, AllWays);

      // Port 2 misses, then fills its response queue before the fill returns
      held_id = send_read(2, line, BothHalves, AllWays);
      tick(8);
      write_id = send_write(0, line, rand_line(), write_granule(0), AllWays);
      fill_response_queue(2, filler, RspQueueDepth - credits);
      run_wait(write_id, "merged write of port 0", 2000);
      expect_true(is_done(write_id) && !done_error[write_id], $sformatf(
                  "%s: merged write not answered OKAY", label));
      expect_true(!is_done(held_id), $sformatf("%s: held read answered without credits", label));

      // Port 0 reads X, writes X or consumes X, or port 3 reads X, then the same port hits
      // another line
      tick();
      sent = cycle;
      case (after)
        0: read_id = send_read(0, line, BothHalves, AllWays);
        1: read_id = send_write(0, line, rand_line(), write_granule(1), AllWays);
        2: read_id = send_read(0, line, BothHalves, AllWays, '0, 1'b1);
        default: read_id = send_read(3, line, 2'b01, AllWays);
      endcase
      next_id = send_read(after == 3 ? 3 : 0, other, 2'b01, AllWays);
      while (!(is_done(read_id) && is_done(next_id)) && cycle < sent + Bound) tick();
      expect_true(is_done(read_id), $sformatf(
                  "%s: port 0 request to X held while port 2 holds its read target", label));
      expect_true(is_done(next_id), $sformatf("%s: port 0 hit held behind its request to X", label
                  ));
      expect_true(!is_done(held_id), $sformatf("%s: held read answered without credits", label));

      // Port 2 writes X behind its own held read, so the write waits for the read's replay
      own_id = send_write(2, line, rand_line(), write_granule(2), AllWays);
      tick(50);
      expect_true(!is_done(own_id), $sformatf(
                  "%s: port 2 write to X passed its own read target", label));
      if (is_done(read_id)) begin
        $display("%s: %s request to X done in %0d cycles", name, label, done_cycle[read_id] - sent);
      end

      // Release port 2; its read returns the line with port 0's writes or without them
      hold_drain[2] = 1'b0;
      run_wait(held_id, "held read after the release", 4000);
      run_wait(own_id, "port 2 write after its read", 4000);
      run_wait(read_id, "request to X after the release", 4000);
      run_wait(next_id, "hit after the release", 4000);
      cases++;
    end
  end
  $display("%s: %0d cases done", name, cases);
  test_end();
endtask
