// Stash prefill engine test

module lnd_stash_tb;

  import lnd_pkg::*;

  localparam int MaxDescs = 20000;
  localparam int MaxLineRecords = 200000;
  localparam int MaxCycles = 400000;
  localparam int QueueDepth = 4;
  localparam int MaxOpenLines = 8;
  localparam int ResetLength = 3;
  localparam int RateLines = 4096;
  localparam int ClearWaitCycles = 300;
  localparam int RandomCycles = 40000;
  localparam int StallCycles = 3000;
  localparam int DrainLimit = 40000;

  // Design ports
  logic                        clk;
  logic                        rst_n;
  logic                        clear_done;
  logic                        desc_valid;
  pf_desc_t                    desc;
  part_masks_t                 masks;
  logic                        full;
  logic                        busy;
  logic                        done;
  logic                        err;
  logic        [NumSlices-1:0] pf_valid;
  pf_req_t     [NumSlices-1:0] pf;
  logic        [NumSlices-1:0] pf_ready;
  logic        [NumSlices-1:0] pf_done_valid;
  logic        [NumSlices-1:0] pf_done_err;

  // One record per descriptor, one per line of it
  typedef struct {
    line_addr_t base;
    int         lines;
    part_id_t   part;
    int         first_record;
    int         queue_cycle;
  } desc_t;

  desc_t desc_list[MaxDescs];
  int desc_count;
  int line_count;
  int line_sent_cycle[MaxLineRecords];
  bit line_finished[MaxLineRecords];
  bit line_err[MaxLineRecords];
  int queued[$];

  // Lines held by each slice model
  typedef struct {
    int record;
    int due;
    bit err;
  } held_t;

  held_t held[NumSlices][$];
  int finishing[$];
  int max_open[NumSlices];

  // Empty-mask cycles so far, per partition
  int empty_upto[NumParts][MaxCycles];

  // Traffic settings
  int ready_percent;
  int latency_min;
  int latency_max;
  int err_percent;
  int mask_change_percent;
  int empty_percent;
  bit [NumSlices-1:0] finish_stalled;
  bit [NumSlices-1:0] ready_stalled;

  // Descriptors waiting to be written
  pf_desc_t pending_desc[$];

  // Clear and masks for the next cycle, applied with the other inputs
  logic clear_done_next;
  part_masks_t masks_next;
  bit masks_load;

  int cycle;
  int passed;
  int failed;
  int sends;
  int empty_lines;
  int dones;
  int errors_reported;
  int latency_sum;
  int latency_lines;

  lnd_stash u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_clear_done          (clear_done),
      .ctrl_stash_desc_valid    (desc_valid),
      .ctrl_stash_desc          (desc),
      .ctrl_stash_masks         (masks),
      .stash_ctrl_full          (full),
      .stash_ctrl_busy          (busy),
      .stash_ctrl_done          (done),
      .stash_ctrl_err           (err),
      .stash_slice_pf_valid     (pf_valid),
      .stash_slice_pf           (pf),
      .slice_stash_pf_ready     (pf_ready),
      .slice_stash_pf_done_valid(pf_done_valid),
      .slice_stash_pf_done_err  (pf_done_err)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Helpers
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Slice of a line, written out from the address mapping
  function automatic int slice_of_line(line_addr_t line);
    return int'(line[1:0] ^ line[3:2] ^ line[5:4] ^ line[7:6]);
  endfunction

  function automatic way_mask_t random_mask();
    way_mask_t mask;
    mask = way_mask_t'($urandom());
    if (mask == '0) begin
      mask = way_mask_t'(1) << ($urandom() % NumWays);
    end
    return mask;
  endfunction

  // Set every mask from the next cycle on, to random masks or to empty ones
  task automatic load_masks(bit empty);
    for (int p = 0; p < NumParts; p++) begin
      masks_next[p] = empty ? '0 : random_mask();
    end
    masks_load = 1'b1;
  endtask

  function automatic bit percent(int value);
    return ($urandom() % 100) < value;
  endfunction

  function automatic int latency();
    return latency_min + int'($urandom() % (latency_max - latency_min + 1));
  endfunction

  // Forget every line and descriptor in flight
  task automatic clear_models();
    queued.delete();
    pending_desc.delete();
    finishing.delete();
    for (int s = 0; s < NumSlices; s++) begin
      held[s].delete();
    end
  endtask

  task automatic drive_idle();
    desc_valid    = 1'b0;
    desc          = '0;
    pf_ready      = '0;
    pf_done_valid = '0;
    pf_done_err   = '0;
  endtask

  task automatic set_traffic(int ready, int lat_min, int lat_max, int errors, int mask_change,
                             int empty);
    ready_percent       = ready;
    latency_min         = lat_min;
    latency_max         = lat_max;
    err_percent         = errors;
    mask_change_percent = mask_change;
    empty_percent       = empty;
  endtask

  // Queue a descriptor for the register side to write
  task automatic add_desc(line_addr_t base, int lines, part_id_t part);
    pf_desc_t entry;
    entry.base  = base;
    entry.lines = PfLinesWidth'(lines);
    entry.part  = part;
    pending_desc.push_back(entry);
  endtask

  // Random descriptor in its own part of the address space, so that no two overlap
  task automatic add_random_desc(int max_lines);
    line_addr_t base;
    int lines;
    if (desc_count + pending_desc.size() >= MaxDescs - QueueDepth ||
        line_count + 1000 >= MaxLineRecords) begin
      return;
    end
    base = line_addr_t'({$urandom(), $urandom()});
    base[LineAddrWidth-1-:6] = 6'(desc_count + pending_desc.size());
    base[LineAddrWidth-7] = 1'b0;
    lines = 1 + int'($urandom() % max_lines);
    add_desc(base, lines, part_id_t'($urandom()));
  endtask

  // Drive one cycle's inputs
  task automatic drive();
    drive_idle();
    clear_done = clear_done_next;
    if (masks_load) begin
      masks = masks_next;
      masks_load = 1'b0;
    end

    // Change masks now and then, sometimes to empty
    for (int p = 0; p < NumParts; p++) begin
      if (percent(mask_change_percent)) begin
        masks[p] = percent(empty_percent) ? '0 : random_mask();
      end
      empty_upto[p][cycle] = ((cycle == 0) ? 0 : empty_upto[p][cycle-1]) + int'(masks[p] == '0);
    end

    // Ready and finishes of each slice
    for (int s = 0; s < NumSlices; s++) begin
      pf_ready[s] = !ready_stalled[s] && percent(ready_percent);
      if (!finish_stalled[s]) begin
        int pick;
        pick = -1;
        for (int index = 0; index < held[s].size(); index++) begin
          if (held[s][index].due <= cycle && (pick < 0 || held[s][index].due < held[s][pick].due))
          begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          pf_done_valid[s] = 1'b1;
          pf_done_err[s]   = held[s][pick].err;
          finishing.push_back(held[s][pick].record);
          held[s].delete(pick);
        end
      end
    end

    // Write the next descriptor when the queue has room
    if (pending_desc.size() != 0 && !full) begin
      desc_valid = 1'b1;
      desc = pending_desc[0];
    end
  endtask

  // Check that every line of a done descriptor was sent once and has finished, or that its
  // partition's mask was empty at some cycle in which the engine could have reached it
  task automatic check_done(int id);
    int prev_cycle[NumSlices];
    int next_cycle;
    bit want_err;
    bit all_finished;
    bit empty_ok;
    desc_t entry;
    entry = desc_list[id];
    want_err = 1'b0;
    all_finished = 1'b1;
    empty_ok = 1'b1;
    for (int s = 0; s < NumSlices; s++) begin
      prev_cycle[s] = entry.queue_cycle;
    end
    for (int offset = 0; offset < entry.lines; offset++) begin
      int record;
      int slice;
      record = entry.first_record + offset;
      slice  = slice_of_line(entry.base + line_addr_t'(offset));
      if (line_sent_cycle[record] >= 0) begin
        all_finished &= line_finished[record];
        want_err |= line_err[record];
        prev_cycle[slice] = line_sent_cycle[record];
      end else begin
        // Next line of the same slice that was sent, else the done cycle
        next_cycle = cycle;
        for (int later = offset + 4; later < entry.lines; later++) begin
          int later_slice;
          int later_sent;
          later_slice = slice_of_line(entry.base + line_addr_t'(later));
          later_sent  = line_sent_cycle[entry.first_record+later];
          if (later_slice == slice && later_sent >= 0) begin
            next_cycle = later_sent;
            break;
          end
        end
        empty_lines++;
        if (next_cycle - 1 <= prev_cycle[slice] ||
            empty_upto[entry.part][next_cycle-1] == empty_upto[entry.part][prev_cycle[slice]]) begin
          empty_ok = 1'b0;
        end
      end
    end
    check(all_finished, $sformatf("descriptor %0d done before all its lines finished", id));
    check(empty_ok, $sformatf("descriptor %0d has a line neither sent nor empty-masked", id));
    check(err == want_err, $sformatf(
          "descriptor %0d error flag %0b, expected %0b", id, err, want_err));
    errors_reported += int'(err);
  endtask

  // Observe the cycle's outputs after the inputs settle
  task automatic observe();
    check(busy == (queued.size() != 0), "busy does not match the queue");
    check(full == (queued.size() == QueueDepth), "full does not match the queue");
    check(clear_done || pf_valid == '0, "line sent before the clear");
    check(!err || done, "error flag without done");

    // Done belongs to the oldest descriptor
    if (done) begin
      check(queued.size() != 0, "done with no descriptor queued");
      if (queued.size() != 0) begin
        int id;
        id = queued.pop_front();
        check_done(id);
        dones++;
      end
    end

    // Finishes driven in this cycle count from now on
    while (finishing.size() != 0) begin
      line_finished[finishing.pop_front()] = 1'b1;
    end

    // Each line sent goes to its slice, once, with the mask of this cycle
    check($onehot0(pf_valid), "two lines sent in one cycle");
    for (int s = 0; s < NumSlices; s++) begin
      if (pf_valid[s]) begin
        int found;
        int record;
        check(pf_ready[s], "line sent to a slice that is not ready");
        check(slice_of_line(pf[s].line_addr) == s, "line sent to the wrong slice");
        found = -1;
        foreach (queued[index]) begin
          desc_t entry;
          entry = desc_list[queued[index]];
          if (found < 0 && pf[s].line_addr >= entry.base &&
              pf[s].line_addr <= entry.base + line_addr_t'(entry.lines - 1)) begin
            int candidate;
            candidate = entry.first_record + int'(pf[s].line_addr - entry.base);
            if (line_sent_cycle[candidate] < 0) begin
              found  = queued[index];
              record = candidate;
            end
          end
        end
        check(found >= 0, $sformatf(
              "line %h sent twice or outside every descriptor", pf[s].line_addr));
        if (found >= 0) begin
          held_t item;
          check(pf[s].part == desc_list[found].part, "line sent with the wrong partition");
          check(pf[s].mask == masks[desc_list[found].part] && pf[s].mask != '0,
                "line sent without the mask of its send cycle");
          line_sent_cycle[record] = cycle;
          item.record = record;
          item.due = cycle + latency();
          item.err = percent(err_percent);
          line_err[record] = item.err;
          latency_sum += item.due - cycle;
          latency_lines++;
          held[s].push_back(item);
          check(held[s].size() <= MaxOpenLines, "slice holds more than eight lines");
          if (held[s].size() > max_open[s]) begin
            max_open[s] = held[s].size();
          end
          sends++;
        end
      end
    end

    // A descriptor written in this cycle is queued from the next
    if (desc_valid) begin
      desc_t entry;
      pf_desc_t written;
      written = pending_desc.pop_front();
      entry.base = written.base;
      entry.lines = int'(written.lines);
      entry.part = written.part;
      entry.first_record = line_count;
      entry.queue_cycle = cycle;
      for (int offset = 0; offset < entry.lines; offset++) begin
        line_sent_cycle[line_count+offset] = -1;
        line_finished[line_count+offset] = 1'b0;
        line_err[line_count+offset] = 1'b0;
      end
      line_count += entry.lines;
      desc_list[desc_count] = entry;
      queued.push_back(desc_count);
      desc_count++;
    end
  endtask

  task automatic step();
    @(negedge clk);
    drive();
    #1;
    observe();
    cycle++;
  endtask

  // Run until every descriptor written is done
  task automatic drain(string phase);
    int start;
    start = cycle;
    while ((pending_desc.size() != 0 || queued.size() != 0) && cycle - start < DrainLimit) begin
      step();
    end
    check(pending_desc.size() == 0 && queued.size() == 0, $sformatf(
          "%s: descriptors left after %0d cycles", phase, DrainLimit));
    for (int s = 0; s < NumSlices; s++) begin
      check(held[s].size() == 0, $sformatf("%s: slice %0d still holds lines", phase, s));
    end
    step();
    check(!busy, $sformatf("%s: busy after the drain", phase));
  endtask

  task automatic do_reset();
    @(negedge clk);
    drive_idle();
    rst_n = 1'b0;
    #1;
    check(pf_valid == '0 && !done && !busy && !full, "outputs active in reset");
    repeat (ResetLength) begin
      @(negedge clk);
      cycle++;
      for (int p = 0; p < NumParts; p++) begin
        empty_upto[p][cycle] = empty_upto[p][cycle-1] + int'(masks[p] == '0);
      end
    end
    clear_models();
    clear_done = 1'b0;
    clear_done_next = 1'b0;
    rst_n = 1'b1;
  endtask

  // Descriptors written before the clear wait for it
  task automatic test_clear_wait();
    int sends_before;
    $display("stash: descriptors written before the clear");
    clear_done_next = 1'b0;
    set_traffic(80, 5, 40, 5, 0, 0);
    load_masks(1'b0);
    for (int index = 0; index < QueueDepth + 1; index++) begin
      add_random_desc(40);
    end
    sends_before = sends;
    repeat (ClearWaitCycles) begin
      step();
    end
    check(sends == sends_before && dones == 0, "lines sent or done before the clear");
    check(full && queued.size() == QueueDepth && pending_desc.size() == 1,
          "queue did not fill while waiting for the clear");
    clear_done_next = 1'b1;
    drain("clear wait");
  endtask

  // Random descriptors, ready, latencies, errors and masks
  task automatic test_random(int cycles, int max_lines);
    int stop;
    $display("stash: random traffic for %0d cycles, up to %0d lines a descriptor", cycles,
             max_lines);
    stop = cycle + cycles;
    while (cycle < stop) begin
      case (((stop - cycle) / 4000) % 4)
        0: set_traffic(90, 1, 12, 10, 20, 30);
        1: set_traffic(60, 60, 200, 5, 2, 20);
        2: set_traffic(30, 1, 300, 20, 5, 10);
        default: set_traffic(100, 20, 80, 3, 1, 50);
      endcase
      if (pending_desc.size() < 2 && percent(30)) begin
        add_random_desc(max_lines);
      end
      step();
      if ((stop - cycle) % 10000 == 0) begin
        $display("stash: cycle %0d, %0d descriptors done, %0d lines sent, %0d empty", cycle, dones,
                 sends, empty_lines);
      end
    end
    drain("random");
  endtask

  // A slice at its limit, or one that is never ready, does not hold back the others
  task automatic test_stalled_slice(int slice, bit never_ready);
    int dones_before;
    int sent_other;
    int lines_other;
    line_addr_t base;
    $display("stash: slice %0d %s", slice, never_ready ? "never ready" : "stops finishing");
    set_traffic(100, 4, 20, 0, 0, 0);
    load_masks(1'b0);
    ready_stalled[slice] = never_ready;
    finish_stalled[slice] = !never_ready;
    base = line_addr_t'(34'h1_2345_6780) + line_addr_t'(slice);
    add_desc(base, 600, part_id_t'(slice));
    lines_other = 0;
    for (int offset = 0; offset < 600; offset++) begin
      lines_other += int'(slice_of_line(base + line_addr_t'(offset)) != slice);
    end
    sent_other   = 0;
    dones_before = dones;
    repeat (StallCycles) begin
      step();
      for (int s = 0; s < NumSlices; s++) begin
        sent_other += int'(pf_valid[s] && s != slice);
      end
    end
    check(sent_other == lines_other, $sformatf(
          "other slices sent %0d of %0d lines while slice %0d was stuck",
          sent_other,
          lines_other,
          slice
          ));
    check(held[slice].size() == (never_ready ? 0 : MaxOpenLines),
          "stuck slice holds the wrong number of lines");
    check(dones == dones_before && busy, "descriptor done while a slice holds its lines");
    ready_stalled[slice]  = 1'b0;
    finish_stalled[slice] = 1'b0;
    drain("stalled slice");
  endtask

  // The same lines twice, and ranges at the top and bottom of the address space
  task automatic test_edges();
    $display("stash: repeated ranges and the ends of the address space");
    set_traffic(70, 1, 30, 10, 0, 0);
    load_masks(1'b0);
    add_desc(line_addr_t'(1000), 37, 3'd1);
    add_desc(line_addr_t'(1000), 37, 3'd1);
    add_desc('1 - line_addr_t'(6), 7, 3'd2);
    add_desc('0, 9, 3'd3);
    add_desc(line_addr_t'(77), 1, 3'd4);
    drain("edges");
    check(sends >= 2 * 37 + 7 + 9 + 1, "lines of the edge cases not sent");

    // Every mask empty: nothing is sent and each descriptor is still done
    $display("stash: empty masks");
    load_masks(1'b1);
    begin
      int sends_before;
      sends_before = sends;
      add_desc(line_addr_t'(5000), 100, 3'd5);
      add_desc(line_addr_t'(9000), 3, 3'd6);
      drain("empty masks");
      check(sends == sends_before, "line sent with an empty mask");
    end
  endtask

  // Reset in mid-run, then traffic again
  task automatic test_reset_mid();
    int sends_before;
    $display("stash: reset in mid-run");
    set_traffic(80, 5, 100, 10, 5, 10);
    for (int index = 0; index < 6; index++) begin
      add_random_desc(200);
    end
    repeat (700) begin
      step();
    end
    check(busy, "engine idle before the reset");
    do_reset();
    sends_before = sends;
    check(!busy && !full, "queue not empty after the reset");
    for (int index = 0; index < 6; index++) begin
      add_random_desc(60);
    end
    repeat (50) begin
      step();
    end
    check(sends == sends_before, "line sent after the reset before the clear");
    clear_done_next = 1'b1;
    drain("after reset");
  endtask

  // Lines per cycle of one long descriptor
  task automatic measure_rate(int lat_min, int lat_max, int lines, int count, output real rate,
                              output real bound);
    int start;
    int first_sum;
    int first_lines;
    set_traffic(100, lat_min, lat_max, 0, 0, 0);
    load_masks(1'b0);
    first_sum   = latency_sum;
    first_lines = latency_lines;
    for (int index = 0; index < count; index++) begin
      add_desc(line_addr_t'(34'h0_8000_0000) + line_addr_t'(index * lines), lines, 3'd7);
    end
    step();
    start = cycle;
    drain("rate");
    rate = real'(lines * count) / real'(cycle - start);

    // Eight lines in each of four slices over the mean finish latency, and one line a cycle
    bound = real'(NumSlices * MaxOpenLines) /
        (real'(latency_sum - first_sum) / real'(latency_lines - first_lines));
    if (bound > 1.0) begin
      bound = 1.0;
    end
    $display(
        "stash: %0d x %0d lines, finish latency %0d to %0d: %0d cycles, %.3f lines per cycle (limit %.3f)",
        count, lines, lat_min, lat_max, cycle - start, rate, bound);
  endtask

  // The engine keeps every slice at its limit within one descriptor. Between descriptors a
  // slice waits for its lines to finish, which costs up to one finish latency per descriptor.
  task automatic test_rate();
    real rate;
    real bound;
    measure_rate(60, 200, RateLines, 1, rate, bound);
    check(rate <= bound * 1.01 && rate >= bound * 0.9, "rate with latency 60 to 200");
    measure_rate(60, 60, RateLines, 1, rate, bound);
    check(rate <= bound * 1.01 && rate >= bound * 0.9, "rate with latency 60");
    measure_rate(200, 200, RateLines, 1, rate, bound);
    check(rate <= bound * 1.01 && rate >= bound * 0.9, "rate with latency 200");
    measure_rate(1, 1, RateLines, 1, rate, bound);
    check(rate <= bound && rate >= bound * 0.95, "rate with latency 1");
    measure_rate(60, 200, 256, 16, rate, bound);
    check(rate <= bound * 1.01 && rate >= bound * 0.8, "rate of 256-line descriptors");
    measure_rate(60, 200, 64, 32, rate, bound);
    check(rate <= bound * 1.01 && rate >= bound * 0.6, "rate of 64-line descriptors");
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    sends = 0;
    empty_lines = 0;
    dones = 0;
    errors_reported = 0;
    desc_count = 0;
    line_count = 0;
    latency_sum = 0;
    latency_lines = 0;
    finish_stalled = '0;
    ready_stalled = '0;
    masks = '0;
    masks_load = 1'b0;
    clear_done = 1'b0;
    clear_done_next = 1'b0;
    for (int s = 0; s < NumSlices; s++) begin
      max_open[s] = 0;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("stash: seed %0d", seed);
    clear_models();
    drive_idle();

    rst_n = 1'b0;
    repeat (ResetLength) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_clear_wait();
    test_edges();
    test_random(RandomCycles, 300);
    for (int s = 0; s < NumSlices; s++) begin
      check(max_open[s] == MaxOpenLines, $sformatf("slice %0d never reached its limit", s));
    end
    test_stalled_slice(2, 1'b0);
    test_stalled_slice(1, 1'b1);
    test_reset_mid();
    test_random(RandomCycles / 2, 12);
    test_rate();

    check(dones > 300 && errors_reported > 20 && empty_lines > 100, "too little traffic");
    $display("stash: %0d descriptors done, %0d lines sent, %0d finished empty, %0d errors", dones,
             sends, empty_lines, errors_reported);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "stash: FAIL");
    end
    $finish;
  end

endmodule
