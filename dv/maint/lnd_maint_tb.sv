// Maintenance engine test

module lnd_maint_tb;

  import lnd_pkg::*;

  localparam int ResetLength = 3;
  localparam int StartSlack = 4;
  localparam int DoneSlack = 2;
  localparam int RandomCycles = 6000;
  localparam int ResetCycle = 3000;
  localparam int IdleTimeout = 2000;

  // Queued reclaim of one commit
  typedef struct {
    part_masks_t ways;
    int          cycle;
  } reclaim_rec_t;

  // Walk started by the design
  typedef struct {
    bit reclaim;
    int accept;
  } walk_rec_t;

  // Design ports
  logic                         clk;
  logic                         rst_n;
  logic                         clear_done;
  logic                         cmd_valid;
  maint_cmd_t                   cmd;
  logic                         reclaim_valid;
  part_masks_t                  reclaim_ways;
  logic                         busy;
  logic                         done;
  logic                         reclaim_done;
  logic                         err;
  logic         [NumSlices-1:0] wb_err_valid;
  logic                         start;
  maint_cmd_t                   slice_cmd;
  logic         [NumSlices-1:0] slice_done;

  // Expected state, from the specification
  bit                           cmd_pending;
  maint_cmd_t                   cmd_expect;
  int                           cmd_accept;
  reclaim_rec_t                 reclaims           [        $];
  bit                           running;
  walk_rec_t                    walk;
  int                           error_cycles       [        $];
  int                           clear_cycle;
  int                           idle_since;

  // Walker models
  bit           [NumSlices-1:0] walker_busy;
  int                           walker_due         [NumSlices];
  int                           last_walker_done;
  maint_cmd_t                   walk_cmd;
  int                           latency_min;
  int                           latency_max;

  // Stimulus of the coming cycle
  bit                           next_cmd_valid;
  maint_cmd_t                   next_cmd;
  bit                           next_reclaim_valid;
  part_masks_t                  next_reclaim_ways;
  logic         [NumSlices-1:0] next_wb_err;

  int                           cycle;
  int                           passed;
  int                           failed;
  int                           cmd_walks;
  int                           reclaim_walks;
  int                           merged_walks;
  int                           err_dones;
  int                           refused;

  lnd_maint u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_clear_done         (clear_done),
      .ctrl_maint_cmd_valid    (cmd_valid),
      .ctrl_maint_cmd          (cmd),
      .ctrl_maint_reclaim_valid(reclaim_valid),
      .ctrl_maint_reclaim_ways (reclaim_ways),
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

  function automatic part_masks_t random_ways();
    part_masks_t ways;
    ways = '0;
    while (ways == '0) begin
      for (int part = 0; part < NumParts; part++) begin
        ways[part] = ($urandom_range(3) == 0) ? way_mask_t'($urandom()) : '0;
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

  // Forget everything, as a reset of the block does
  task automatic clear_models();
    cmd_pending = 1'b0;
    reclaims.delete();
    running = 1'b0;
    error_cycles.delete();
    walker_busy = '0;
    idle_since = cycle;
    next_cmd_valid = 1'b0;
    next_reclaim_valid = 1'b0;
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

  // A walk starts: check its command against the queue
  task automatic take_start();
    check(!running && walker_busy == '0, "start while a walk runs");
    check(clear_done && clear_cycle < cycle, "start before the clear was done");
    walk_cmd = slice_cmd;
    if (slice_cmd.match == MatchReclaim) begin
      part_masks_t must;
      part_masks_t may;
      int accept;
      int mandatory;
      must = '0;
      may = '0;
      accept = cycle;
      mandatory = 0;
      foreach (reclaims[index]) begin
        if (reclaims[index].cycle < cycle - 1) begin
          must |= reclaims[index].ways;
          mandatory++;
        end else begin
          may |= reclaims[index].ways;
        end
      end
      check(slice_cmd.clean && slice_cmd.invalidate, "reclaim walk does not clean and invalidate");
      check(reclaims.size() != 0, "reclaim walk with nothing queued");
      if (slice_cmd.reclaim_ways == (must | may) && may != '0) begin
        mandatory = reclaims.size();
      end else begin
        check(slice_cmd.reclaim_ways == must, "reclaim walk ways differ from the merged commits");
      end
      for (int index = 0; index < mandatory; index++) begin
        accept = (reclaims[0].cycle < accept) ? reclaims[0].cycle : accept;
        void'(reclaims.pop_front());
      end
      if (mandatory > 1) begin
        merged_walks++;
      end
      walk = '{reclaim: 1'b1, accept: accept};
      reclaim_walks++;
    end else begin
      check(cmd_pending, "command walk with no command queued");
      check(slice_cmd == cmd_expect, "command walk differs from the command written");
      foreach (reclaims[index]) begin
        check(reclaims[index].cycle >= cycle - 1, "command started ahead of a queued reclaim");
      end
      cmd_pending = 1'b0;
      walk = '{reclaim: 1'b0, accept: cmd_accept};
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
    expect_busy = cmd_pending || reclaims.size() != 0 || running;
    check(busy == expect_busy, $sformatf("busy %0b, expected %0b", busy, expect_busy));

    // Queued work starts soon once the engine is idle
    if (running || !clear_done || !expect_busy) begin
      idle_since = cycle;
    end
    check(cycle - idle_since <= StartSlack, "queued walk not started");
  endtask

  // Inputs of this cycle
  task automatic drive();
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
    if (next_reclaim_valid) begin
      reclaim_valid = 1'b1;
      reclaim_ways  = next_reclaim_ways;
      reclaims.push_back('{ways: next_reclaim_ways, cycle: cycle});
    end
    wb_err_valid = next_wb_err;
    if (next_wb_err != '0) begin
      error_cycles.push_back(cycle);
    end
    next_cmd_valid = 1'b0;
    next_reclaim_valid = 1'b0;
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

  task automatic send_reclaim(part_masks_t ways);
    next_reclaim_valid = 1'b1;
    next_reclaim_ways  = ways;
    run_cycle();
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
    send_reclaim(random_ways());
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
    send_reclaim(random_ways());
    run_cycles(10);
    send_reclaim(random_ways());
    run_cycles(5);
    send_cmd(random_cmd());
    check(refused > 0, "command accepted while busy");
    wait_idle();
    check(reclaim_walks == reclaims_before + 1 && merged_walks == merged_before + 1,
          "reclaims not merged into one walk");
  endtask

  task automatic test_same_cycle();
    $display("maint: reclaim and command in the same cycle");
    next_reclaim_valid = 1'b1;
    next_reclaim_ways  = random_ways();
    send_cmd(random_cmd());
    wait_start();
    check(walk.reclaim, "command started ahead of a reclaim of the same cycle");
    wait_idle();
  endtask

  task automatic test_reclaim_during_reclaim();
    int reclaims_before;
    $display("maint: reclaim while a reclaim runs");
    reclaims_before = reclaim_walks;
    send_reclaim(random_ways());
    wait_start();
    run_cycles(10);
    send_err(3);
    send_reclaim(random_ways());
    wait_idle();
    check(reclaim_walks == reclaims_before + 2, "second reclaim did not get its own walk");
  endtask

  // Second request 0 to 6 cycles after the first, across the start of its walk
  task automatic test_sweep();
    $display("maint: second request swept across the start of a walk");
    latency_min = 5;
    latency_max = 30;
    for (int offset = 0; offset <= 6; offset++) begin
      send_reclaim(random_ways());
      run_cycles(offset);
      send_reclaim(random_ways());
      wait_idle();
      send_reclaim(random_ways());
      run_cycles(offset);
      send_cmd(random_cmd());
      wait_idle();
      send_cmd(random_cmd());
      run_cycles(offset);
      send_reclaim(random_ways());
      wait_idle();
    end
  endtask

  // Random traffic with a reset in the middle
  task automatic test_random();
    $display("maint: random commands, reclaims and errors");
    for (int step = 0; step < RandomCycles; step++) begin
      latency_min = (step / 1000 % 2 == 0) ? 1 : 20;
      latency_max = (step / 1000 % 2 == 0) ? 12 : 150;
      if ($urandom_range(29) == 0) begin
        next_cmd_valid = 1'b1;
        next_cmd = random_cmd();
      end
      if ($urandom_range(99) == 0) begin
        next_reclaim_valid = 1'b1;
        next_reclaim_ways  = random_ways();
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
    clear_done  = 1'b0;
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
    test_same_cycle();
    test_reclaim_during_reclaim();
    test_sweep();
    test_random();

    check(cmd_walks > 50 && reclaim_walks > 20 && merged_walks > 2 && err_dones > 5,
          "too little traffic");
    $display("maint: %0d commands, %0d reclaims (%0d merged), %0d with err, %0d refused",
             cmd_walks, reclaim_walks, merged_walks, err_dones, refused);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "maint: FAIL");
    end
    $finish;
  end

endmodule
