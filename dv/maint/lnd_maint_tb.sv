// Maintenance engine test

module lnd_maint_tb;

  import lnd_pkg::*;

  localparam int ResetLength = 3;
  localparam int StartSlack = 4;
  localparam int DoneSlack = 2;
  localparam int RandomCycles = 6000;
  localparam int ResetCycle = 3000;
  localparam int IdleTimeout = 2000;

  // Walk started by the design
  typedef struct {
    bit          reclaim;
    int          accept;
    part_masks_t ways;
  } walk_rec_t;

  // Design ports
  logic                        clk;
  logic                        rst_n;
  logic                        clear_done;
  logic                        cmd_valid;
  maint_cmd_t                  cmd;
  logic                        reclaim_valid;
  part_masks_t                 reclaim_ways;
  part_masks_t                 active;
  logic                        busy;
  logic                        done;
  logic                        reclaim_done;
  logic                        err;
  logic        [NumSlices-1:0] wb_err_valid;
  logic                        start;
  maint_cmd_t                  slice_cmd;
  logic        [NumSlices-1:0] slice_done;

  // Expected state, from the specification
  bit                          cmd_pending;
  maint_cmd_t                  cmd_expect;
  int                          cmd_accept;
  part_masks_t                 pend;
  int                          pend_since;
  int                          pend_commits;
  part_masks_t                 last_left;
  part_masks_t                 last_pulse;
  int                          last_since;
  int                          last_commits;
  bit                          running;
  walk_rec_t                   walk;
  int                          error_cycles        [        $];
  int                          clear_cycle;
  int                          idle_since;

  // Walker models
  bit          [NumSlices-1:0] walker_busy;
  int                          walker_due          [NumSlices];
  int                          last_walker_done;
  maint_cmd_t                  walk_cmd;
  int                          latency_min;
  int                          latency_max;

  // Active masks, and the commit of the coming cycle
  part_masks_t                 active_masks;
  bit                          next_commit_valid;
  part_masks_t                 next_commit_masks;
  logic        [ NumParts-1:0] next_commit_reclaim;

  // Stimulus of the coming cycle
  bit                          next_cmd_valid;
  maint_cmd_t                  next_cmd;
  logic        [NumSlices-1:0] next_wb_err;

  int                          cycle;
  int                          passed;
  int                          failed;
  int                          cmd_walks;
  int                          reclaim_walks;
  int                          merged_walks;
  int                          err_dones;
  int                          refused;
  int                          commits;
  int                          ways_dropped;
  int                          reclaims_dropped;

  lnd_maint u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_clear_done         (clear_done),
      .ctrl_maint_cmd_valid    (cmd_valid),
      .ctrl_maint_cmd          (cmd),
      .ctrl_maint_reclaim_valid(reclaim_valid),
      .ctrl_maint_reclaim_ways (reclaim_ways),
      .ctrl_maint_masks        (active),
      .maint_ctrl_busy         (busy),
      .maint_ctrl_done         (done),
      .maint_ctrl_reclaim_done (reclaim_done),
      .maint_ctrl_err          (err),
      .slice_maint_wb_err_valid(wb_err_valid),
      .maint_slice_start       (start),
      .maint_slice_cmd         (slice_cmd),
      .slice_maint_done        (slice_done)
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

  function automatic maint_cmd_t random_cmd();
    maint_cmd_t value;
    value = '0;
    value.clean = 1'($urandom_range(1));
    value.invalidate = 1'($urandom_range(1));
    value.match = $urandom_range(1) ? MatchRange : MatchPart;
    value.part = part_id_t'($urandom_range(NumParts - 1));
    value.lo = line_addr_t'({$urandom(), $urandom()});
    value.hi = line_addr_t'({$urandom(), $urandom()});
    return value;
  endfunction

  function automatic part_masks_t and_not(part_masks_t left, part_masks_t right);
    part_masks_t result;
    for (int part = 0; part < NumParts; part++) begin
      result[part] = left[part] & ~right[part];
    end
    return result;
  endfunction

  // Ways that some partitions lose, taken from their active masks
  function automatic part_masks_t random_loss();
    part_masks_t ways;
    ways = '0;
    if (active_masks == '0) begin
      return ways;
    end
    while (ways == '0) begin
      for (int part = 0; part < NumParts; part++) begin
        if ($urandom_range(3) == 0) begin
          ways[part] = active_masks[part] & way_mask_t'($urandom());
        end
      end
    end
    return ways;
  endfunction

  // Any write-back error in the cycles first to last
  function automatic bit error_between(int first, int last);
    foreach (error_cycles[index]) begin
      if (error_cycles[index] >= first && error_cycles[index] <= last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Forget everything, as a reset of the block does. The active masks are
  // not the engine's, so they stay.
  task automatic clear_models();
    cmd_pending = 1'b0;
    pend = '0;
    pend_since = 0;
    pend_commits = 0;
    last_left = '0;
    last_pulse = '0;
    last_since = 0;
    last_commits = 0;
    running = 1'b0;
    error_cycles.delete();
    walker_busy = '0;
    idle_since = cycle;
    next_cmd_valid = 1'b0;
    next_commit_valid = 1'b0;
    next_wb_err = '0;
  endtask

  task automatic drive_idle();
    cmd_valid = 1'b0;
    cmd = '0;
    reclaim_valid = 1'b0;
    reclaim_ways = '0;
    wb_err_valid = '0;
    slice_done = '0;
  endtask

  // A walk starts, decided in the previous cycle: check its command against
  // the ways left queued in that cycle. A reclaim of that cycle waits for
  // the next walk.
  task automatic take_start();
    check(!running && walker_busy == '0, "start while a walk runs");
    check(clear_done && clear_cycle < cycle, "start before the clear was done");
    walk_cmd = slice_cmd;
    if (slice_cmd.match == MatchReclaim) begin
      check(slice_cmd.clean && slice_cmd.invalidate, "reclaim walk does not clean and invalidate");
      check(last_left != '0, "reclaim walk with nothing queued");
      check(slice_cmd.reclaim_ways == last_left, $sformatf(
            "reclaim walk ways %h, expected %h", slice_cmd.reclaim_ways, last_left));
      if (last_commits > 1) begin
        merged_walks++;
      end
      walk = '{reclaim: 1'b1, accept: last_since, ways: slice_cmd.reclaim_ways};
      pend = last_pulse;
      pend_since = cycle - 1;
      pend_commits = (last_pulse != '0) ? 1 : 0;
      reclaim_walks++;
    end else begin
      check(cmd_pending, "command walk with no command queued");
      check(slice_cmd == cmd_expect, "command walk differs from the command written");
      check(last_left == '0, "command started ahead of a queued reclaim");
      cmd_pending = 1'b0;
      walk = '{reclaim: 1'b0, accept: cmd_accept, ways: '0};
      cmd_walks++;
    end
    running = 1'b1;
    for (int slice = 0; slice < NumSlices; slice++) begin
      walker_due[slice] = cycle + $urandom_range(latency_max, latency_min);
    end
    walker_busy = '1;
  endtask

  // A done pulse: kind, timing and error of the walk
  task automatic take_done();
    bit expect_err;
    bit allow_err;
    check(running && walker_busy == '0, "done before every walker was done");
    check(!(done && reclaim_done), "command and reclaim done together");
    check(cycle - last_walker_done >= 1 && cycle - last_walker_done <= DoneSlack,
          "done not right after the last walker");
    if (running) begin
      check(done == !walk.reclaim && reclaim_done == walk.reclaim, "done of the wrong kind");
      expect_err = error_between(walk.accept + 1, cycle - 1);
      allow_err  = error_between(walk.accept, cycle);
      check(expect_err ? err : !err || allow_err, $sformatf(
            "err %0b for a walk accepted at cycle %0d", err, walk.accept));
      err_dones += err ? 1 : 0;
    end
    running = 1'b0;
  endtask

  // Outputs of the last clock edge
  task automatic observe();
    bit expect_busy;

    check(!err || done || reclaim_done, "err without a done pulse");
    if (start) begin
      take_start();
    end
    if (done || reclaim_done) begin
      take_done();
    end else if (running) begin
      check(slice_cmd == walk_cmd, "walk command changed while the walk runs");
    end

    // Busy while a command or reclaim is queued or running
    expect_busy = cmd_pending || pend != '0 || running;
    check(busy == expect_busy, $sformatf("busy %0b, expected %0b", busy, expect_busy));

    // Queued work starts soon once the engine is idle
    if (running || !clear_done || !expect_busy) begin
      idle_since = cycle;
    end
    check(cycle - idle_since <= StartSlack, "queued walk not started");
  endtask

  // Inputs of this cycle
  task automatic drive();
    part_masks_t pulse;
    part_masks_t left;
    drive_idle();
    clear_done = (cycle >= clear_cycle);
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (walker_busy[slice] && walker_due[slice] <= cycle) begin
        slice_done[slice]  = 1'b1;
        walker_busy[slice] = 1'b0;
        last_walker_done   = cycle;
      end
    end

    // The registers refuse a command while busy
    if (next_cmd_valid) begin
      if (busy) begin
        refused++;
      end else begin
        cmd_valid = 1'b1;
        cmd = next_cmd;
        cmd_pending = 1'b1;
        cmd_expect = next_cmd;
        cmd_accept = cycle;
      end
    end

    // A commit changes the active masks at the end of its cycle, and
    // reclaims the ways lost by partitions with the reclaim bit
    active = active_masks;
    pulse  = '0;
    if (next_commit_valid) begin
      for (int part = 0; part < NumParts; part++) begin
        if (next_commit_reclaim[part]) begin
          pulse[part] = active_masks[part] & ~next_commit_masks[part];
        end
      end
      active_masks = next_commit_masks;
      commits++;
    end
    if (pulse != '0) begin
      reclaim_valid = 1'b1;
      reclaim_ways  = pulse;
    end

    // Queued ways drop out while their partition has them active
    left = and_not(pend, active);
    ways_dropped += (left != pend) ? 1 : 0;
    reclaims_dropped += (pend != '0 && left == '0) ? 1 : 0;
    last_left = left;
    last_pulse = pulse;
    last_since = pend_since;
    last_commits = pend_commits;
    if (left == '0) begin
      pend_since   = cycle;
      pend_commits = 0;
    end
    pend_commits += (pulse != '0) ? 1 : 0;
    pend = part_masks_t'(left | pulse);
    wb_err_valid = next_wb_err;
    if (next_wb_err != '0) begin
      error_cycles.push_back(cycle);
    end
    next_cmd_valid = 1'b0;
    next_commit_valid = 1'b0;
    next_wb_err = '0;
  endtask

  task automatic run_cycle();
    @(negedge clk);
    observe();
    drive();
    cycle++;
  endtask

  task automatic run_cycles(int count);
    for (int step = 0; step < count; step++) begin
      run_cycle();
    end
  endtask

  // Directed stimulus, each in the coming cycle
  task automatic send_cmd(maint_cmd_t value);
    next_cmd_valid = 1'b1;
    next_cmd = value;
    run_cycle();
  endtask

  // A commit to new masks, with the reclaim bit of the partitions given
  task automatic send_commit(part_masks_t masks, logic [NumParts-1:0] reclaim_bits);
    next_commit_valid   = 1'b1;
    next_commit_masks   = masks;
    next_commit_reclaim = reclaim_bits;
    run_cycle();
  endtask

  // A commit where partitions lose the ways given, with reclaim
  task automatic send_loss(part_masks_t ways);
    logic [NumParts-1:0] reclaim_bits;
    for (int part = 0; part < NumParts; part++) begin
      reclaim_bits[part] = (ways[part] != '0);
    end
    send_commit(and_not(active_masks, ways), reclaim_bits);
  endtask

  // A commit where partitions get the ways given back, without reclaim
  task automatic send_gain(part_masks_t ways);
    send_commit(part_masks_t'(active_masks | ways), '0);
  endtask

  task automatic send_reclaim();
    send_loss(random_loss());
  endtask

  // Every partition gets every way back, once nothing is queued
  task automatic restore_masks();
    part_masks_t all_ways;
    all_ways = '1;
    if (active_masks != all_ways) begin
      send_commit(all_ways, '0);
    end
  endtask

  task automatic send_err(int slice);
    next_wb_err[slice] = 1'b1;
    run_cycle();
  endtask

  task automatic wait_idle();
    int steps;
    steps = 0;
    while ((busy || running) && steps < IdleTimeout) begin
      run_cycle();
      steps++;
    end
    check(!busy && !running, "engine not idle in time");
    run_cycle();
  endtask

  task automatic wait_start();
    int steps;
    steps = 0;
    while (!running && steps < IdleTimeout) begin
      run_cycle();
      steps++;
    end
    check(running, "no walk started");
  endtask

  // Wait for the next walk to start, after the one running
  task automatic wait_next_start();
    int walks;
    int steps;
    walks = cmd_walks + reclaim_walks;
    steps = 0;
    while (cmd_walks + reclaim_walks == walks && steps < IdleTimeout) begin
      run_cycle();
      steps++;
    end
    check(cmd_walks + reclaim_walks != walks, "no next walk started");
  endtask

  // Reset of the block, with the clear after it
  task automatic block_reset(int clear_after);
    @(negedge clk);
    drive_idle();
    rst_n = 1'b0;
    clear_done = 1'b0;
    #1;
    check(!busy && !start && !done && !reclaim_done && !err, "outputs high in reset");
    repeat (ResetLength) @(negedge clk);
    cycle += ResetLength + 1;
    clear_models();
    rst_n = 1'b1;
    clear_cycle = cycle + clear_after;
  endtask

  // Directed tests
  task automatic test_before_clear();
    int walks;
    $display("maint: command and reclaim before the clear");
    block_reset(60);
    run_cycles(4);
    send_cmd(random_cmd());
    run_cycles(3);
    send_reclaim();
    run_cycles(5);
    send_err(2);
    run_cycles(20);
    check(busy && !running, "walk started before the clear");
    walks = cmd_walks + reclaim_walks;
    wait_start();
    check(walk.reclaim, "command started ahead of the reclaim queued with it");
    wait_idle();
    check(cmd_walks + reclaim_walks == walks + 2, "two walks expected after the clear");
  endtask

  task automatic test_single(bit with_err);
    int errs;
    $display("maint: single command, write-back error %0b", with_err);
    errs = err_dones;
    send_cmd(random_cmd());
    wait_start();
    run_cycles(10);
    if (with_err) begin
      send_err($urandom_range(NumSlices - 1));
    end
    wait_idle();
    check(err_dones == errs + (with_err ? 1 : 0), "err pulse count");
    if (with_err) begin
      send_err(0);
      send_cmd(random_cmd());
      wait_idle();
      check(err_dones == errs + 1, "error before the acceptance reached the next command");
    end
  endtask

  task automatic test_merge();
    int reclaims_before;
    int merged_before;
    $display("maint: two reclaims merged while a command runs");
    reclaims_before = reclaim_walks;
    merged_before = merged_walks;
    latency_min = 80;
    latency_max = 120;
    send_cmd(random_cmd());
    wait_start();
    run_cycles(5);
    send_reclaim();
    run_cycles(10);
    send_reclaim();
    run_cycles(5);
    send_cmd(random_cmd());
    check(refused > 0, "command accepted while busy");
    wait_idle();
    check(reclaim_walks == reclaims_before + 1 && merged_walks == merged_before + 1,
          "reclaims not merged into one walk");
  endtask

  task automatic test_same_cycle();
    $display("maint: reclaim and command in the same cycle");
    next_commit_valid   = 1'b1;
    next_commit_masks   = and_not(active_masks, random_loss());
    next_commit_reclaim = '1;
    send_cmd(random_cmd());
    wait_start();
    check(walk.reclaim, "command started ahead of a reclaim of the same cycle");
    wait_idle();
  endtask

  task automatic test_reclaim_during_reclaim();
    int reclaims_before;
    $display("maint: reclaim while a reclaim runs");
    reclaims_before = reclaim_walks;
    send_reclaim();
    wait_start();
    run_cycles(10);
    send_err(3);
    send_reclaim();
    wait_idle();
    check(reclaim_walks == reclaims_before + 2, "second reclaim did not get its own walk");
  endtask

  // Second request 0 to 6 cycles after the first, across the start of its walk
  task automatic test_sweep();
    $display("maint: second request swept across the start of a walk");
    latency_min = 5;
    latency_max = 30;
    for (int offset = 0; offset <= 6; offset++) begin
      restore_masks();
      send_reclaim();
      run_cycles(offset);
      send_reclaim();
      wait_idle();
      restore_masks();
      send_reclaim();
      run_cycles(offset);
      send_cmd(random_cmd());
      wait_idle();
      restore_masks();
      send_cmd(random_cmd());
      run_cycles(offset);
      send_reclaim();
      wait_idle();
    end
  endtask

  // Ways lost with reclaim while a command runs, and given back before the
  // reclaim starts: all of them, those of one partition, or some of them
  task automatic test_regain();
    part_masks_t lost;
    part_masks_t back;
    int reclaims_before;
    int drops_before;
    int errs;
    $display("maint: ways given back before their reclaim starts");
    latency_min = 60;
    latency_max = 90;

    // All ways back: the reclaim never starts, busy falls with the command
    restore_masks();
    reclaims_before = reclaim_walks;
    drops_before = reclaims_dropped;
    lost = '0;
    lost[2] = 16'h0f00;
    send_cmd(random_cmd());
    wait_start();
    run_cycles(5);
    send_loss(lost);
    run_cycles(8);
    check(busy, "not busy with a reclaim queued");
    send_gain(lost);
    wait_idle();
    check(reclaim_walks == reclaims_before, "reclaim walked after its ways came back");
    check(reclaims_dropped == drops_before + 1, "queued reclaim not dropped");

    // One partition's ways back: the walk takes only the other's
    restore_masks();
    reclaims_before = reclaim_walks;
    lost = '0;
    lost[2] = 16'h00f0;
    lost[5] = 16'h8001;
    back = '0;
    back[2] = lost[2];
    send_cmd(random_cmd());
    wait_start();
    run_cycles(3);
    send_loss(lost);
    run_cycles(4);
    send_gain(back);
    wait_next_start();
    check(walk.reclaim && walk.ways[2] == '0 && walk.ways[5] == lost[5] && walk.ways == and_not(
          lost, back), $sformatf(
          "reclaim walk ways %h after partition 2 got its ways back", walk.ways));
    wait_idle();
    check(reclaim_walks == reclaims_before + 1, "reclaim of partition 5 did not walk");

    // Some ways back, over two commits
    restore_masks();
    lost = '0;
    lost[0] = 16'hf000;
    back = '0;
    back[0] = 16'h3000;
    send_cmd(random_cmd());
    wait_start();
    send_loss(lost);
    run_cycles(2);
    back[0] = 16'h1000;
    send_gain(back);
    back[0] = 16'h2000;
    send_gain(back);
    wait_next_start();
    check(walk.reclaim && walk.ways[0] == 16'hc000, $sformatf(
          "reclaim walk ways %h after ways 12 and 13 came back", walk.ways));
    wait_idle();

    // Lost, back and lost again: the way is reclaimed
    restore_masks();
    lost = '0;
    lost[7] = 16'h0003;
    send_cmd(random_cmd());
    wait_start();
    send_loss(lost);
    send_gain(lost);
    run_cycles(3);
    send_loss(lost);
    wait_next_start();
    check(walk.reclaim && walk.ways == lost, "reclaim lost again after coming back");
    wait_idle();

    // A reclaim waiting for the clear goes away and busy falls
    restore_masks();
    reclaims_before = reclaim_walks;
    block_reset(100);
    run_cycles(3);
    lost = '0;
    lost[4] = 16'h00ff;
    send_loss(lost);
    run_cycles(10);
    check(busy, "not busy with a reclaim waiting for the clear");
    send_gain(lost);
    run_cycles(2);
    check(!busy, "busy after the queued reclaim's ways all came back");
    wait_idle();
    run_cycles(100);
    check(reclaim_walks == reclaims_before, "reclaim walked after its ways came back");

    // Ways of one partition back a few cycles either side of the clear, the
    // first cycle a walk may start
    for (int offset = -3; offset <= 1; offset++) begin
      restore_masks();
      block_reset(20);
      run_cycles(2);
      lost = '0;
      lost[1] = 16'h0f0f;
      lost[3] = 16'h00c0;
      back = '0;
      back[1] = lost[1];
      send_loss(lost);
      while (cycle < clear_cycle + offset - 1) begin
        run_cycle();
      end
      send_gain(back);
      wait_idle();
      check(walk.reclaim && walk.ways == ((offset <= 0) ? and_not(lost, back) : lost), $sformatf(
            "reclaim walk ways %h with the ways back %0d cycles from the clear", walk.ways, offset
            ));
    end

    // Ways back one to five cycles after the loss, with the engine idle
    for (int offset = 1; offset <= 5; offset++) begin
      restore_masks();
      lost = '0;
      lost[offset] = 16'h0ff0;
      send_loss(lost);
      run_cycles(offset - 1);
      send_gain(lost);
      wait_idle();
    end

    // A write-back error of a reclaim that went away is not reported by the
    // reclaim of the next commit
    restore_masks();
    latency_min = 60;
    latency_max = 90;
    send_cmd(random_cmd());
    wait_start();
    run_cycles(20);
    lost = '0;
    lost[3] = 16'h0300;
    send_loss(lost);
    run_cycles(2);
    send_err(1);
    run_cycles(10);
    send_gain(lost);
    lost = '0;
    lost[5] = 16'h0030;
    send_loss(lost);
    wait_next_start();
    check(walk.reclaim && walk.ways == lost, "reclaim of the later commit did not walk alone");
    errs = err_dones;
    wait_idle();
    check(err_dones == errs, "error of a dropped reclaim reported by the next one");

    // A command behind a reclaim whose ways all came back starts at once
    restore_masks();
    latency_min = 60;
    latency_max = 90;
    send_cmd(random_cmd());
    wait_start();
    lost = '0;
    lost[6] = 16'h0010;
    send_loss(lost);
    run_cycles(2);
    send_gain(lost);
    wait_idle();
    restore_masks();
  endtask

  // Random traffic with a reset in the middle
  task automatic test_random();
    $display("maint: random commands, commits, reclaims and errors");
    for (int step = 0; step < RandomCycles; step++) begin
      latency_min = (step / 1000 % 2 == 0) ? 1 : 20;
      latency_max = (step / 1000 % 2 == 0) ? 12 : 150;
      if ($urandom_range(29) == 0) begin
        next_cmd_valid = 1'b1;
        next_cmd = random_cmd();
      end
      if ($urandom_range(49) == 0) begin
        next_commit_valid = 1'b1;
        for (int part = 0; part < NumParts; part++) begin
          next_commit_masks[part] = active_masks[part] ^ (way_mask_t'($urandom())
              & way_mask_t'($urandom()) & way_mask_t'($urandom()));
          next_commit_reclaim[part] = ($urandom_range(2) != 0);
        end
        // Some commits give every partition all its ways back
        if ($urandom_range(3) == 0) begin
          next_commit_masks = '1;
        end
      end
      for (int slice = 0; slice < NumSlices; slice++) begin
        next_wb_err[slice] = ($urandom_range(399) == 0);
      end
      if (step == ResetCycle) begin
        $display("maint: reset at cycle %0d", cycle);
        block_reset($urandom_range(40, 5));
        next_cmd_valid = 1'b1;
        next_cmd = random_cmd();
      end
      run_cycle();
      if (step % 2000 == 1999) begin
        $display("maint: cycle %0d, %0d commands, %0d reclaims (%0d merged), %0d with err", cycle,
                 cmd_walks, reclaim_walks, merged_walks, err_dones);
      end
    end
    wait_idle();
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cmd_walks = 0;
    reclaim_walks = 0;
    merged_walks = 0;
    err_dones = 0;
    refused = 0;
    commits = 0;
    ways_dropped = 0;
    reclaims_dropped = 0;
    cycle = 0;
    last_walker_done = 0;
    latency_min = 10;
    latency_max = 60;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("maint: seed %0d", seed);

    drive_idle();
    active_masks = '1;
    active = active_masks;
    clear_done = 1'b0;
    clear_cycle = 1 << 30;
    clear_models();
    rst_n = 1'b0;
    repeat (ResetLength) @(posedge clk);

    test_before_clear();
    test_single(1'b0);
    test_single(1'b1);
    test_merge();
    latency_min = 10;
    latency_max = 60;
    restore_masks();
    test_same_cycle();
    test_reclaim_during_reclaim();
    test_sweep();
    test_regain();
    test_random();

    check(cmd_walks > 50 && reclaim_walks > 20 && merged_walks > 2 && err_dones > 5,
          "too little traffic");
    check(ways_dropped > 20 && reclaims_dropped > 5, "too few queued ways given back");
    $display("maint: %0d commands, %0d reclaims (%0d merged), %0d with err, %0d refused",
             cmd_walks, reclaim_walks, merged_walks, err_dones, refused);
    $display("maint: %0d commits, queued ways given back in %0d cycles, %0d reclaims dropped",
             commits, ways_dropped, reclaims_dropped);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "maint: FAIL");
    end
    $finish;
  end

endmodule
