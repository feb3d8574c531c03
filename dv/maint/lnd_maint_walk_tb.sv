// Maintenance walker test

module lnd_maint_walk_tb
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024,
    parameter int QueueDepth   = 8
);

  localparam int Rounds = (SetsPerSlice >= 256) ? 1 : 8;
  localparam int SlotDelay = 3;
  localparam int ResetLength = 3;
  localparam int IdleSlack = 8;
  localparam int DoneSlack = 4;
  localparam int WalkTimeout = 400 * SetsPerSlice + 20000;
  localparam int QuietCycles = 60;
  localparam int FullThroughputDepth = 5;
  localparam int MaxLater = 3;
  localparam int RateSets = 256;
  localparam int RateDepth = 8;
  localparam real RateShare = 0.9;

  typedef logic [NumEvict-1:0] evict_vec_t;

  // Traffic around one walk
  typedef struct {
    string name;
    int    dirty_max;
    int    dirty_min;
    int    take_pct;
    int    other_pct;
    int    port_evict_pct;
    int    port_write_pct;
    int    skip_pct;
    int    latency_min;
    int    latency_max;
    bit    tail;
    bit    timed;
    bit    rated;
  } scenario_t;

  // Slot between its take and its S2
  typedef struct {
    walk_slot_t slot;
    int         s2_cycle;
  } slot_rec_t;

  // Result between S2 and its return
  typedef struct {
    walk_rsp_t rsp;
    bit        again;
    int        due;
  } rsp_rec_t;

  // Design ports
  logic                             clk;
  logic                             rst_n;
  logic                             start;
  maint_cmd_t                       cmd;
  logic                             done;
  logic                             offer_valid;
  walk_slot_t                       offer_slot;
  maint_cmd_t                       offer_cmd;
  logic                             take;
  logic                             rsp_valid;
  walk_rsp_t                        rsp;
  logic       [EvictCountWidth-1:0] free_count;
  evict_vec_t                       live;
  logic                             retire_valid;
  evict_idx_t                       retire_idx;

  // Cache model: matching dirty ways, and ways the walk still owes
  way_mask_t                        dirty_model      [SetsPerSlice];
  way_mask_t                        owed             [SetsPerSlice];
  int                               first_seen       [SetsPerSlice];
  way_mask_t                        left             [SetsPerSlice];
  bit                               left_valid       [SetsPerSlice];
  int                               next_first;
  int                               later_inflight;
  bit                               visit_out        [SetsPerSlice];
  int                               returned_set;
  int                               results_due;

  // Tag pipeline model
  slot_rec_t                        slot_queue       [           $];
  rsp_rec_t                         rsp_queue        [           $];

  // Eviction buffer model
  bit                               entry_live       [    NumEvict];
  int                               entry_due        [    NumEvict];
  int                               alloc_idx;
  int                               alloc_latency;
  int                               retire_pick;

  // Walk bookkeeping
  scenario_t                        scen;
  bit                               walking;
  int                               start_cycle;
  int                               last_rsp_cycle;
  bit                               last_seen;
  bit                               late_taken;
  evict_vec_t                       need_retire;
  evict_vec_t                       need_late;
  int                               late_empty_cycle;
  int                               tail_from;
  bit                               done_seen;

  // Previous cycle, for the offer rules
  bit                               prev_valid;
  bit                               prev_take;
  walk_slot_t                       prev_slot;
  int                               prev_free;
  int                               prev_later;

  int                               cycle;
  int                               passed;
  int                               failed;
  int                               walks_done;
  int                               slots_taken;
  int                               later_taken;
  int                               walk_writebacks;
  int                               other_allocs;
  int                               max_queue;
  int                               max_later;

  lnd_maint_walk #(
      .SetsPerSlice(SetsPerSlice),
      .QueueDepth  (QueueDepth)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .maint_walk_start       (start),
      .maint_walk_cmd         (cmd),
      .walk_maint_done        (done),
      .walk_tag_valid         (offer_valid),
      .walk_tag_slot          (offer_slot),
      .walk_tag_cmd           (offer_cmd),
      .tag_walk_take_s0       (take),
      .tag_walk_rsp_valid     (rsp_valid),
      .tag_walk_rsp           (rsp),
      .tag_walk_busy          (1'b0),
      .evict_walk_free_count  (free_count),
      .evict_walk_live        (live),
      .evict_walk_retire_valid(retire_valid),
      .evict_walk_retire_idx  (retire_idx)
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

  function automatic int lowest_way(way_mask_t ways);
    for (int way = 0; way < NumWays; way++) begin
      if (ways[way]) begin
        return way;
      end
    end
    return -1;
  endfunction

  // Exactly count ways, picked at random
  function automatic way_mask_t random_ways(int count);
    way_mask_t ways;
    int picked;
    ways   = '0;
    picked = 0;
    while (picked < count && picked < NumWays) begin
      int way;
      way = $urandom_range(NumWays - 1);
      if (!ways[way]) begin
        ways[way] = 1'b1;
        picked++;
      end
    end
    return ways;
  endfunction

  function automatic evict_vec_t live_vec();
    evict_vec_t vec;
    for (int entry = 0; entry < NumEvict; entry++) begin
      vec[entry] = entry_live[entry];
    end
    return vec;
  endfunction

  function automatic int free_entries();
    int count;
    count = 0;
    for (int entry = 0; entry < NumEvict; entry++) begin
      count += entry_live[entry] ? 0 : 1;
    end
    return count;
  endfunction

  function automatic int lowest_free();
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (!entry_live[entry]) begin
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic maint_cmd_t random_cmd();
    maint_cmd_t value;
    value = '0;
    value.clean = 1'($urandom_range(1));
    value.invalidate = 1'($urandom_range(1));
    value.match = maint_match_e'($urandom_range(2));
    value.part = part_id_t'($urandom_range(NumParts - 1));
    value.lo = line_addr_t'({$urandom(), $urandom()});
    value.hi = line_addr_t'({$urandom(), $urandom()});
    for (int part = 0; part < NumParts; part++) begin
      value.reclaim_ways[part] = way_mask_t'($urandom());
    end
    return value;
  endfunction

  // Forget everything in flight, as a reset of the slice does
  task automatic clear_models();
    for (int set = 0; set < SetsPerSlice; set++) begin
      dirty_model[set] = '0;
      owed[set] = '0;
      first_seen[set] = 0;
      left[set] = '0;
      left_valid[set] = 1'b0;
      visit_out[set] = 1'b0;
    end
    for (int entry = 0; entry < NumEvict; entry++) begin
      entry_live[entry] = 1'b0;
      entry_due[entry]  = 0;
    end
    slot_queue.delete();
    rsp_queue.delete();
    next_first = 0;
    later_inflight = 0;
    results_due = 0;
    walking = 1'b0;
    last_seen = 1'b0;
    late_taken = 1'b0;
    prev_valid = 1'b0;
    prev_take = 1'b0;
    prev_free = NumEvict;
    prev_later = 0;
    returned_set = -1;
  endtask

  task automatic drive_idle();
    start = 1'b0;
    take = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    free_count = (EvictCountWidth)'(NumEvict);
    live = '0;
    retire_valid = 1'b0;
    retire_idx = '0;
  endtask

  // Fill the cache model before a walk
  task automatic fill_cache();
    for (int set = 0; set < SetsPerSlice; set++) begin
      dirty_model[set] = random_ways($urandom_range(scen.dirty_max, scen.dirty_min));
      owed[set] = '0;
      first_seen[set] = 0;
      left[set] = '0;
      left_valid[set] = 1'b0;
    end
  endtask

  // Walk complete as the model sees it
  function automatic bit model_complete();
    if (next_first != SetsPerSlice || results_due != 0) begin
      return 1'b0;
    end
    for (int set = 0; set < SetsPerSlice; set++) begin
      if (left_valid[set]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Outputs of the last clock edge
  task automatic observe();
    bit new_offer;
    int later_now;

    if (offer_valid) begin
      check(walking, "slot offered while no walk runs");
      check(offer_cmd == cmd, "walk command differs from the command at start");
    end
    if (prev_valid && !prev_take) begin
      check(offer_valid && offer_slot == prev_slot, "offer changed before it was taken");
    end
    new_offer = offer_valid && !(prev_valid && !prev_take);
    if (new_offer && offer_slot.again) begin
      check(prev_free > prev_later, $sformatf(
            "later visit loaded with %0d free entries and %0d later visits in flight",
            prev_free,
            prev_later
            ));
    end
    later_now = (offer_valid && offer_slot.again ? 1 : 0) + later_inflight;
    check(later_now <= MaxLater, "more than three later visits in flight");
    max_later = (later_now > max_later) ? later_now : max_later;

    if (done) begin
      check(walking, "done while no walk runs");
      check(!done_seen, "second done pulse");
      done_seen = 1'b1;
      check(last_seen && model_complete(), "done before the walk was complete");
      check(need_retire == '0, "done before the entries live at the last result retired");
      if (late_taken) begin
        int bound;
        bound = (late_empty_cycle > last_rsp_cycle ? late_empty_cycle : last_rsp_cycle) + DoneSlack;
        check(need_late == '0 && cycle <= bound, "done later than the retirement of the snapshot");
      end
      for (int set = 0; set < SetsPerSlice; set++) begin
        check(first_seen[set] == 1, $sformatf("set %0d visited %0d times", set, first_seen[set]));
        check(owed[set] == '0, $sformatf("set %0d has dirty ways never written back", set));
      end
      walking = 1'b0;
    end
  endtask

  // Tag pipeline, cache and eviction buffer for one cycle
  task automatic drive_models();
    bit s2_walk;
    int pick;

    // Eviction buffer state of this cycle
    live = live_vec();
    free_count = (EvictCountWidth)'(free_entries());
    alloc_idx = -1;
    retire_pick = -1;
    for (int entry = 0; entry < NumEvict; entry++) begin
      if (entry_live[entry] && entry_due[entry] <= cycle && retire_pick < 0) begin
        retire_pick = entry;
      end
    end
    retire_valid = (retire_pick >= 0);
    retire_idx   = evict_idx_t'(retire_pick < 0 ? 0 : retire_pick);

    // Result of a slot taken three cycles ago
    if (rsp_queue.size() != 0 && rsp_queue[0].due == cycle) begin
      rsp_rec_t record;
      record = rsp_queue.pop_front();
      rsp_valid = 1'b1;
      rsp = record.rsp;
      left[record.rsp.set] = record.rsp.dirty_left;
      left_valid[record.rsp.set] = (record.rsp.dirty_left != '0);
      results_due--;
      if (record.again) begin
        later_inflight--;
      end
      returned_set = record.rsp.set;
      if (walking && !last_seen && model_complete()) begin
        last_seen = 1'b1;
        last_rsp_cycle = cycle;
        need_retire = live & ~(retire_valid ? evict_vec_t'(1) << retire_idx : '0);
      end
    end

    // Entries live one cycle after the last result bound the done
    if (last_seen && !late_taken && cycle == last_rsp_cycle + 1) begin
      late_taken = 1'b1;
      need_late = live;
      late_empty_cycle = cycle;
    end

    // Slot at S2
    s2_walk = 1'b0;
    if (slot_queue.size() != 0 && slot_queue[0].s2_cycle == cycle) begin
      slot_rec_t record;
      way_mask_t matching;
      way_mask_t written;
      int way;
      record   = slot_queue.pop_front();
      s2_walk  = 1'b1;
      matching = dirty_model[record.slot.set] & (record.slot.again ? record.slot.ways : '1);
      if (!record.slot.again) begin
        owed[record.slot.set] = matching;
      end
      written = '0;
      way = lowest_way(matching);
      if (way >= 0 && free_entries() != 0 && $urandom_range(99) >= scen.skip_pct) begin
        written[way] = 1'b1;
        dirty_model[record.slot.set][way] = 1'b0;
        owed[record.slot.set][way] = 1'b0;
        alloc_idx = lowest_free();
        alloc_latency = $urandom_range(scen.latency_max, scen.latency_min);
        walk_writebacks++;
      end
      rsp_queue.push_back(
          '{
          rsp: '{set: record.slot.set, dirty_left: matching & ~written, found: matching != '0},
          again: record.slot.again, due: cycle + 1});
    end

    // Other slots at S2: misses evicting dirty lines, writes, other allocations
    if (!s2_walk) begin
      pick = $urandom_range(99);
      if (pick < scen.port_evict_pct) begin
        int set;
        int way;
        set = $urandom_range(SetsPerSlice - 1);
        way = lowest_way(dirty_model[set]);
        if (way >= 0 && free_entries() != 0) begin
          dirty_model[set][way] = 1'b0;
          owed[set][way] = 1'b0;
          alloc_idx = lowest_free();
          alloc_latency = $urandom_range(scen.latency_max, scen.latency_min);
          other_allocs++;
        end
      end else if (pick < scen.port_evict_pct + scen.port_write_pct) begin
        dirty_model[$urandom_range(SetsPerSlice-1)][$urandom_range(NumWays-1)] = 1'b1;
      end else if (pick < scen.port_evict_pct + scen.port_write_pct + scen.other_pct
                   || (scen.tail && next_first >= tail_from && $urandom_range(
              1
          ) == 0)) begin
        if (free_entries() != 0) begin
          alloc_idx = lowest_free();
          alloc_latency = scen.tail ? $urandom_range(scen.latency_max * 3, scen.latency_max) :
              $urandom_range(scen.latency_max, scen.latency_min);
          other_allocs++;
        end
      end
    end

    // Take the offer
    take = offer_valid && ($urandom_range(99) < scen.take_pct);
    if (take) begin
      slots_taken++;
      if (!offer_slot.again) begin
        check(
            offer_slot.set == set_idx_t'(next_first) && next_first < SetsPerSlice
                && offer_slot.ways == '1,
            "first visit out of set order or not of every way");
        if (offer_slot.set < SetsPerSlice) begin
          first_seen[offer_slot.set]++;
        end
        next_first++;
      end else begin
        check(
            offer_slot.set < SetsPerSlice && left_valid[offer_slot.set]
                && offer_slot.ways == left[offer_slot.set],
            "later visit differs from the dirty ways left");
        later_inflight++;
        later_taken++;
        if (offer_slot.set < SetsPerSlice) begin
          left_valid[offer_slot.set] = 1'b0;
        end
      end
      if (offer_slot.set < SetsPerSlice) begin
        check(!visit_out[offer_slot.set], "second visit to a set in flight");
        visit_out[offer_slot.set] = 1'b1;
      end
      results_due++;
      slot_queue.push_back('{slot: offer_slot, s2_cycle: cycle + SlotDelay - 1});
    end
  endtask

  // Clock edge of the models
  task automatic update_models();
    if (returned_set >= 0) begin
      visit_out[returned_set] = 1'b0;
      returned_set = -1;
    end
    if (retire_pick >= 0) begin
      entry_live[retire_pick]  = 1'b0;
      need_retire[retire_pick] = 1'b0;
      if (late_taken && need_late[retire_pick]) begin
        need_late[retire_pick] = 1'b0;
        late_empty_cycle = cycle;
      end
    end
    if (alloc_idx >= 0) begin
      entry_live[alloc_idx] = 1'b1;
      entry_due[alloc_idx]  = cycle + 1 + alloc_latency;
    end
    if (u_dut.queue_count > max_queue) begin
      max_queue = u_dut.queue_count;
    end
    prev_valid = offer_valid;
    prev_take  = take;
    prev_slot  = offer_slot;
    prev_free  = free_count;
    prev_later = later_inflight;
  endtask

  task automatic run_cycle();
    @(negedge clk);
    observe();
    start = 1'b0;
    rsp_valid = 1'b0;
    rsp = '0;
    drive_models();
    #1;
    update_models();
    cycle++;
  endtask

  // One walk from start to done, or to a reset at reset_after cycles
  task automatic run_walk(scenario_t next, int reset_after);
    int limit;
    int slots_before;
    int later_before;
    int writebacks_before;
    slots_before = slots_taken;
    later_before = later_taken;
    writebacks_before = walk_writebacks;
    scen = next;
    fill_cache();
    next_first = 0;
    later_inflight = 0;
    results_due = 0;
    last_seen = 1'b0;
    late_taken = 1'b0;
    done_seen = 1'b0;
    need_retire = '0;
    need_late = '0;
    tail_from = SetsPerSlice - SetsPerSlice / 8;

    // Start in the next cycle, with a new command
    @(negedge clk);
    observe();
    cmd = random_cmd();
    start = 1'b1;
    walking = 1'b1;
    start_cycle = cycle;
    rsp_valid = 1'b0;
    rsp = '0;
    drive_models();
    #1;
    update_models();
    cycle++;

    limit = (reset_after > 0) ? reset_after : WalkTimeout;
    for (int step = 0; step < limit && walking; step++) begin
      run_cycle();
    end

    if (reset_after > 0) begin
      check(walking, "walk ended before the reset");
      return;
    end
    check(!walking, $sformatf("%s: walk not done after %0d cycles", scen.name, WalkTimeout));
    if (scen.timed && QueueDepth >= FullThroughputDepth) begin
      check(cycle - 1 - start_cycle <= SetsPerSlice + IdleSlack, $sformatf(
            "idle walk of %0d sets took %0d cycles", SetsPerSlice, cycle - 1 - start_cycle));
    end
    walks_done++;
    $display("walk: %s, %0d sets in %0d cycles, %0d slots, %0d later visits, %0d write-backs",
             scen.name, SetsPerSlice, cycle - 1 - start_cycle, slots_taken - slots_before,
             later_taken - later_before, walk_writebacks - writebacks_before);
    if (scen.rated) begin
      report_rate(walk_writebacks - writebacks_before, cycle - 1 - start_cycle);
    end
  endtask

  // Write-back rate of a walk against what the eviction buffer model can retire. An
  // entry allocated at S2 is live from the next cycle, retires hold cycles later and can
  // be allocated again in the cycle after that.
  task automatic report_rate(int writebacks, int cycles);
    real rate;
    real buffer_rate;
    rate = real'(writebacks) / real'(cycles);
    buffer_rate = real'(NumEvict) / real'(scen.latency_max + 2);
    $display(
        "walk: %s, write-back rate %0.3f lines per cycle, buffer limit %0.3f at a %0d-cycle hold",
        scen.name, rate, buffer_rate, scen.latency_max);
    if (SetsPerSlice >= RateSets && QueueDepth >= RateDepth) begin
      check(rate >= RateShare * buffer_rate, $sformatf(
            "%s: write-back rate %0.3f below %0.2f of the buffer limit %0.3f",
            scen.name,
            rate,
            RateShare,
            buffer_rate
            ));
    end
  endtask

  // Reset in mid-walk, then nothing may move until the next start
  task automatic reset_mid_walk();
    @(negedge clk);
    drive_idle();
    rst_n = 1'b0;
    #1;
    check(!offer_valid && !done, "offer or done in reset");
    repeat (ResetLength) @(negedge clk);
    clear_models();
    rst_n = 1'b1;
    cycle += ResetLength + 1;
    $display("walk: reset in mid-walk at cycle %0d", cycle);
    for (int step = 0; step < QuietCycles; step++) begin
      run_cycle();
      check(!offer_valid && !done, "offer or done after a reset in mid-walk");
    end
  endtask

  // Idle cycles between walks, with entries retiring
  task automatic gap(int cycles);
    scen.other_pct = 0;
    scen.port_evict_pct = 0;
    scen.port_write_pct = 0;
    scen.tail = 1'b0;
    for (int step = 0; step < cycles; step++) begin
      run_cycle();
    end
  endtask

  // Let every eviction entry retire, so a timed walk starts from an empty buffer
  task automatic drain_buffer();
    int steps;
    gap(0);
    steps = 0;
    while (free_entries() != NumEvict && steps < WalkTimeout) begin
      run_cycle();
      steps++;
    end
    check(free_entries() == NumEvict, "eviction buffer model never drained");
  endtask

  // The usual walks, a reset in mid-walk among them
  task automatic run_rounds();
    scenario_t idle_clean;
    scenario_t idle_dirty;
    scenario_t busy;
    scenario_t full_buffer;
    scenario_t tail;
    scenario_t stalls;
    scenario_t flush;

    idle_clean = '{"idle_clean", 0, 0, 100, 0, 0, 0, 0, 20, 60, 1'b0, 1'b1, 1'b0};
    idle_dirty = '{"idle_dirty", 3, 0, 100, 0, 0, 0, 0, 20, 90, 1'b0, 1'b0, 1'b0};
    busy = '{"busy", 4, 0, 50, 20, 5, 5, 10, 40, 250, 1'b0, 1'b0, 1'b0};
    full_buffer = '{"full_buffer", 4, 0, 80, 60, 10, 5, 5, 100, 400, 1'b0, 1'b0, 1'b0};
    tail = '{"tail", 1, 0, 60, 0, 0, 0, 0, 100, 200, 1'b1, 1'b0, 1'b0};
    stalls = '{"stalls", 2, 0, 25, 10, 5, 10, 20, 30, 150, 1'b0, 1'b0, 1'b0};
    flush = '{"flush", 16, 4, 70, 10, 5, 5, 5, 20, 200, 1'b0, 1'b0, 1'b0};

    for (int round = 0; round < Rounds; round++) begin
      drain_buffer();
      run_walk(idle_clean, 0);
      run_walk(idle_dirty, 0);
      gap($urandom_range(3));
      run_walk(busy, 0);
      run_walk(full_buffer, 0);
      gap($urandom_range(20));
      run_walk(tail, 0);
      run_walk(stalls, 0);
      run_walk(flush, 0);

      // Reset in mid-walk, then a whole walk
      run_walk(busy, $urandom_range(SetsPerSlice, 5));
      reset_mid_walk();
      run_walk(busy, 0);
      if (round % 2 == 1) begin
        $display("walk: round %0d, cycle %0d, %0d walks", round, cycle, walks_done);
      end
    end

    check(walks_done == Rounds * 8, "walks missing");
    check(later_taken > 0 && walk_writebacks > 0 && other_allocs > 0, "too little traffic");
  endtask

  // Flushes of many dirty lines per set with an idle pipeline and a 60-cycle hold
  task automatic run_rate();
    scenario_t rate_all;
    scenario_t rate_half;

    rate_all  = '{"rate_all", 16, 16, 100, 0, 0, 0, 0, 60, 60, 1'b0, 1'b0, 1'b1};
    rate_half = '{"rate_half", 8, 8, 100, 0, 0, 0, 0, 60, 60, 1'b0, 1'b0, 1'b1};

    drain_buffer();
    run_walk(rate_all, 0);
    drain_buffer();
    run_walk(rate_half, 0);

    check(walks_done == 2, "walks missing");
    check(walk_writebacks == SetsPerSlice * (NumWays + NumWays / 2), "write-backs missing");
  endtask

  initial begin
    int seed;
    string test;

    passed = 0;
    failed = 0;
    walks_done = 0;
    slots_taken = 0;
    later_taken = 0;
    walk_writebacks = 0;
    other_allocs = 0;
    max_queue = 0;
    max_later = 0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "rounds";
    end
    void'($urandom(seed));
    $display("walk: %0d sets, queue of %0d, seed %0d, test %s", SetsPerSlice, QueueDepth, seed,
             test);

    clear_models();
    drive_idle();
    cmd   = '0;
    rst_n = 1'b0;
    repeat (ResetLength) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    scen  = '{"idle", 0, 0, 100, 0, 0, 0, 0, 20, 60, 1'b0, 1'b0, 1'b0};

    if (test == "rate") begin
      run_rate();
    end else begin
      check(test == "rounds", $sformatf("unknown test %s", test));
      run_rounds();
    end

    $display("walk: %0d walks, %0d slots, %0d later visits, %0d write-backs, queue peak %0d of %0d",
             walks_done, slots_taken, later_taken, walk_writebacks, max_queue, QueueDepth);
    $display("walk: at most %0d later visits in flight", max_later);
    check(max_later == ((QueueDepth < MaxLater) ? QueueDepth : MaxLater),
          "later visits in flight never reached their limit");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "walk: FAIL");
    end
    $finish;
  end

endmodule
