// MSHR replay pick test

module lnd_mshr_replay_tb;

  import lnd_pkg::*;
  import lnd_slice_pkg::*;

  localparam int ResetLength = 3;
  localparam int RandomCycles = 30000;
  localparam int SettleCycles = 1500;
  localparam int DrainLimit = 20000;
  localparam int MaxGapCycles = 2;

  typedef logic [MemIdWidth-1:0] mem_id_t;
  typedef logic [DataWidth-1:0] beat_data_t;

  // Design ports
  logic                               clk;
  logic                               rst_n;
  line_addr_t                         lookup_addr_s1;
  mshr_match_t                        match_s1;
  logic          [      NumMshrs-1:0] open;
  logic          [MshrCountWidth-1:0] free_count;
  mshr_idx_t                          free_idx;
  logic                               op_valid_s2;
  mshr_op_t                           op_s2;
  line_data_t                         wdata_s2;
  line_strb_t                         wstrb_s2;
  mshr_idx_t                          read_idx_s2;
  line_data_t                         read_data_s2;
  logic                               read_dirty_s2;
  mshr_target_t                       read_head_s2;
  logic                               read_last_s2;
  logic                               install_valid;
  mshr_install_t                      install;
  logic                               install_take;
  logic                               replay_valid;
  mshr_replay_t                       replay;
  logic                               replay_take;
  logic                               wake;
  logic          [      NumPorts-1:0] credit_ok;
  logic          [      NumPorts-1:0] credit_next;
  logic                               ack_valid;
  mshr_ack_t                          ack;
  logic                               ack_take;
  logic          [      NumPorts-1:0] ack_wait;
  logic                               pin_valid;
  evict_idx_t                         pin_idx;
  logic                               copy_req_valid;
  evict_idx_t                         copy_req_idx;
  mshr_idx_t                          copy_req_mshr;
  logic                               copy_valid;
  mshr_idx_t                          copy_mshr;
  line_data_t                         copy_data;
  logic                               ar_valid;
  logic                               ar_ready;
  line_addr_t                         ar_addr;
  mshr_idx_t                          ar_id;
  logic                               r_valid;
  mshr_idx_t                          r_id;
  logic                               r_beat;
  beat_data_t                         r_data;
  logic                               r_err;

  // Model of each MSHR
  typedef enum int {
    ModelFree,
    ModelFetch,
    ModelReady,
    ModelInstall,
    ModelReplay,
    ModelAck
  } model_phase_e;

  // A target waits for a slot, or is a write acknowledgement owed or already sent
  typedef enum int {
    TargetLive,
    TargetOwed,
    TargetSent
  } target_state_e;

  typedef struct {
    model_phase_e phase;
    line_addr_t   line;
    bit           allocating;
    bit           fill_err;
    bit           in_flight;
    int           beats;
    bit           ar_sent;
  } model_t;

  model_t model[NumMshrs];
  mshr_target_t targets[NumMshrs][$];
  target_state_e states[NumMshrs][$];

  // Pipeline slots between S0 and S2
  typedef enum int {
    SlotNone,
    SlotAlloc,
    SlotMerge,
    SlotInstall,
    SlotReplay
  } slot_kind_e;

  typedef struct {
    slot_kind_e   kind;
    int           idx;
    line_addr_t   line;
    bit           allocating;
    mshr_target_t target;
  } slot_t;

  slot_t slot_s1;
  slot_t slot_s2;

  // Requests waiting for S0
  slot_t requests[$];

  // Fill reads in the memory
  typedef struct {
    int idx;
    int due;
    int next_beat;
  } fill_t;
  fill_t fills[$];

  // Settings
  int install_percent;
  int replay_percent;
  int request_percent;
  int ar_percent;
  int ack_percent;
  int fill_latency_min;
  int fill_latency_max;
  int fill_err_percent;
  int credit_flip_percent;
  bit random_requests;

  int cycle;
  int passed;
  int failed;
  int gap;
  int max_gap;
  line_addr_t next_line;
  int replays_taken;
  int read_replays;
  int write_replays;
  int failed_write_replays;
  int installed_writes;
  int acks_taken;
  int installs_taken;
  int allocs;
  int merges;
  bit [NumPorts-1:0] port_replayed;

  lnd_mshr u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tag_mshr_lookup_addr_s1 (lookup_addr_s1),
      .mshr_tag_match_s1       (match_s1),
      .mshr_tag_open           (open),
      .mshr_tag_free_count     (free_count),
      .mshr_tag_free_idx       (free_idx),
      .tag_mshr_op_valid_s2    (op_valid_s2),
      .tag_mshr_op_s2          (op_s2),
      .tag_mshr_wdata_s2       (wdata_s2),
      .tag_mshr_wstrb_s2       (wstrb_s2),
      .tag_mshr_read_idx_s2    (read_idx_s2),
      .mshr_tag_read_data_s2   (read_data_s2),
      .mshr_tag_read_dirty_s2  (read_dirty_s2),
      .mshr_tag_read_head_s2   (read_head_s2),
      .mshr_tag_read_last_s2   (read_last_s2),
      .mshr_tag_install_valid  (install_valid),
      .mshr_tag_install        (install),
      .tag_mshr_install_take_s0(install_take),
      .mshr_tag_replay_valid   (replay_valid),
      .mshr_tag_replay         (replay),
      .tag_mshr_replay_take_s0 (replay_take),
      .tag_mshr_wake           (wake),
      .tag_mshr_credit_ok      (credit_ok),
      .mshr_tag_credit_wait    (),
      .mshr_tag_ack_valid      (ack_valid),
      .mshr_tag_ack            (ack),
      .tag_mshr_ack_take       (ack_take),
      .mshr_tag_ack_wait       (ack_wait),
      .mshr_evict_pin_valid    (pin_valid),
      .mshr_evict_pin_idx      (pin_idx),
      .mshr_evict_copy_valid   (copy_req_valid),
      .mshr_evict_copy_idx     (copy_req_idx),
      .mshr_evict_copy_mshr    (copy_req_mshr),
      .evict_mshr_copy_valid   (copy_valid),
      .evict_mshr_copy_mshr    (copy_mshr),
      .evict_mshr_copy_data    (copy_data),
      .mshr_evict_ar_valid     (ar_valid),
      .evict_mshr_ar_ready     (ar_ready),
      .mshr_evict_ar_addr      (ar_addr),
      .mshr_evict_ar_id        (ar_id),
      .evict_mshr_r_valid      (r_valid),
      .evict_mshr_r_id         (r_id),
      .evict_mshr_r_beat       (r_beat),
      .evict_mshr_r_data       (r_data),
      .evict_mshr_r_err        (r_err)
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

  function automatic bit percent(int value);
    return ($urandom() % 100) < value;
  endfunction

  function automatic mshr_target_t read_target(int port);
    mshr_target_t target;
    target = '0;
    target.port = port_idx_t'(port);
    target.tag = req_tag_t'($urandom());
    target.halves = halves_t'(1 + ($urandom() % 3));
    return target;
  endfunction

  function automatic mshr_target_t write_target(int port);
    mshr_target_t target;
    target = '0;
    target.write = 1'b1;
    target.port = port_idx_t'(port);
    target.tag = req_tag_t'($urandom());
    target.halves = halves_t'(1 + ($urandom() % 3));
    return target;
  endfunction

  function automatic mshr_target_t prefill_target();
    mshr_target_t target;
    target = '0;
    target.prefill = 1'b1;
    return target;
  endfunction

  // A target served now: a write or a prefill always, a read with credit on its port
  function automatic bit servable(mshr_target_t target);
    return target.write || target.prefill || credit_ok[target.port];
  endfunction

  function automatic int find_line(line_addr_t line);
    for (int i = 0; i < NumMshrs; i++) begin
      if (model[i].phase != ModelFree && model[i].line == line) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic clear_models();
    for (int i = 0; i < NumMshrs; i++) begin
      model[i].phase = ModelFree;
      model[i].in_flight = 1'b0;
      targets[i].delete();
      states[i].delete();
    end
    slot_s1.kind = SlotNone;
    slot_s2.kind = SlotNone;
    requests.delete();
    fills.delete();
  endtask

  task automatic set_traffic(int install_take, int replay_take, int request, int ar, int lat_min,
                             int lat_max, int fill_err, int credit_flip);
    install_percent     = install_take;
    replay_percent      = replay_take;
    request_percent     = request;
    ar_percent          = ar;
    ack_percent         = 100 - credit_flip;
    fill_latency_min    = lat_min;
    fill_latency_max    = lat_max;
    fill_err_percent    = fill_err;
    credit_flip_percent = credit_flip;
  endtask

  // Requests from the port queues
  task automatic add_alloc(line_addr_t line, bit allocating, mshr_target_t target);
    slot_t slot;
    slot.kind = SlotAlloc;
    slot.idx = -1;
    slot.line = line;
    slot.allocating = allocating;
    slot.target = target;
    requests.push_back(slot);
  endtask

  task automatic add_merge(line_addr_t line, mshr_target_t target);
    slot_t slot;
    slot.kind = SlotMerge;
    slot.idx = -1;
    slot.line = line;
    slot.allocating = 1'b1;
    slot.target = target;
    requests.push_back(slot);
  endtask

  // New random request: a miss, or a merge into an open MSHR
  task automatic add_random_request();
    int pick;
    int kind;
    mshr_target_t target;
    kind = int'($urandom() % 10);
    if (kind < 2) begin
      target = write_target(int'($urandom() % NumPorts));
    end else if (kind < 3) begin
      target = prefill_target();
    end else begin
      target = read_target(int'($urandom() % NumPorts));
    end
    pick = -1;
    if (!target.prefill && percent(60)) begin
      int start;
      start = int'($urandom() % NumMshrs);
      for (int offset = 0; offset < NumMshrs && pick < 0; offset++) begin
        int i;
        i = (start + offset) % NumMshrs;
        if (model[i].phase inside {ModelFetch, ModelReady} && model[i].allocating) begin
          pick = i;
        end
      end
    end
    if (pick >= 0) begin
      add_merge(model[pick].line, target);
    end else if (free_count > MshrCountWidth'(requests.size())) begin
      add_alloc(next_line, !(percent(10) && !target.write && !target.prefill), target);
      next_line++;
    end
  endtask

  // Drive the memory side
  task automatic drive_memory();
    int pick;
    ar_ready = percent(ar_percent);
    r_valid = 1'b0;
    r_id = '0;
    r_beat = 1'b0;
    r_data = beat_data_t'({$urandom(), $urandom()});
    r_err = 1'b0;
    pick = -1;
    foreach (fills[index]) begin
      if (pick < 0 && fills[index].due <= cycle) begin
        pick = index;
      end
    end
    if (pick >= 0) begin
      r_valid = 1'b1;
      r_id = mshr_idx_t'(fills[pick].idx);
      r_beat = fills[pick].next_beat[0];
      r_err = percent(fill_err_percent);
    end
  endtask

  // Choose the S0 slot and the S2 update
  task automatic drive_pipeline();
    slot_t slot_s0;
    install_take = 1'b0;
    replay_take = 1'b0;
    slot_s0.kind = SlotNone;

    // An acknowledgement leaves unless S6 uses its port
    ack_take = ack_valid && percent(ack_percent);

    // S0: install, replay, then a request. Like the pipeline, a read is never taken without
    // response credit.
    if (install_valid && percent(install_percent)) begin
      install_take = 1'b1;
      slot_s0.kind = SlotInstall;
      slot_s0.idx  = int'(install.idx);
    end else if (replay_valid && servable(replay.target) && percent(replay_percent)) begin
      replay_take = 1'b1;
      slot_s0.kind = SlotReplay;
      slot_s0.idx = int'(replay.idx);
      slot_s0.target = replay.target;
    end else if (requests.size() != 0 && percent(request_percent)) begin
      slot_s0 = requests.pop_front();
    end

    // S2: the update of the slot issued two cycles ago
    op_valid_s2 = 1'b0;
    op_s2 = '0;
    wdata_s2 = '0;
    wstrb_s2 = '0;
    case (slot_s2.kind)
      SlotAlloc: begin
        if (free_count != '0) begin
          op_valid_s2 = 1'b1;
          op_s2.op = MshrOpAlloc;
          op_s2.idx = free_idx;
          op_s2.line_addr = slot_s2.line;
          op_s2.way = way_idx_t'($urandom());
          op_s2.part = part_id_t'($urandom());
          op_s2.allocating = slot_s2.allocating;
          op_s2.fill = FillDram;
          op_s2.target = slot_s2.target;
          wdata_s2 = {16{$urandom()}};
          wstrb_s2 = slot_s2.target.write ? line_strb_t'({$urandom(), $urandom()}) : '0;
        end else begin
          requests.push_back(slot_s2);
        end
      end
      SlotMerge: begin
        int idx;
        idx = find_line(slot_s2.line);
        // Refused once the install is offered or the target list is full
        if (idx >= 0 && open[idx] && !(install_valid && install.idx == mshr_idx_t'(idx)) &&
            !(slot_s1.kind == SlotInstall && slot_s1.idx == idx) && targets[idx].size() <
            MaxTargets) begin
          op_valid_s2 = 1'b1;
          op_s2.op = MshrOpMerge;
          op_s2.idx = mshr_idx_t'(idx);
          op_s2.target = slot_s2.target;
          wdata_s2 = {16{$urandom()}};
          wstrb_s2 = slot_s2.target.write ? line_strb_t'({$urandom(), $urandom()}) : '0;
        end
      end
      SlotInstall: begin
        mshr_target_t head;
        head = targets[slot_s2.idx][0];
        op_valid_s2 = 1'b1;
        op_s2.op = head.prefill ? MshrOpInstallAck : MshrOpInstalled;
        op_s2.idx = mshr_idx_t'(slot_s2.idx);
      end
      SlotReplay: begin
        op_valid_s2 = 1'b1;
        op_s2.op = MshrOpPop;
        op_s2.idx = mshr_idx_t'(slot_s2.idx);
      end
      default: begin
      end
    endcase

    slot_s2 = slot_s1;
    slot_s1 = slot_s0;
  endtask

  // Check the offers against the model before the clock edge
  task automatic check_offers();
    bit waiting;

    if (install_valid) begin
      int idx;
      idx = int'(install.idx);
      check(model[idx].phase == ModelReady && model[idx].line == install.line_addr, $sformatf(
            "install offered for MSHR %0d, not ready in the model", idx));
    end

    if (replay_valid) begin
      int idx;
      idx = int'(replay.idx);
      check(model[idx].phase == ModelReplay && !model[idx].in_flight, $sformatf(
            "replay offered for MSHR %0d, not replaying in the model", idx));
      check(
          targets[idx].size() != 0 && replay.target == targets[idx][0] &&
                states[idx][0] == TargetLive,
          $sformatf("replay of MSHR %0d is not its oldest target", idx));
      check(replay.last == (count_state(idx, TargetLive) == 1), $sformatf(
            "replay of MSHR %0d marks its last target wrongly", idx));
      check(!replay.target.write || model[idx].fill_err, $sformatf(
            "write target of MSHR %0d replayed after an install", idx));
      check(replay.fill_err == model[idx].fill_err && replay.allocating == model[idx].allocating,
            $sformatf("replay of MSHR %0d carries the wrong fill state", idx));
      check(replay.line_addr == model[idx].line, $sformatf(
            "replay of MSHR %0d carries the wrong line", idx));
      check(servable(replay.target), $sformatf(
            "read replay offered for port %0d without credit", replay.target.port));
    end

    // An acknowledgement offered is owed by its MSHR
    if (ack_valid) begin
      check(find_owed(int'(ack.idx)) >= 0, $sformatf(
            "acknowledgement of port %0d tag %0h offered, not owed by MSHR %0d",
            ack.port,
            ack.tag,
            ack.idx
            ));
    end

    // An MSHR whose oldest target can be served is offered within a cycle or two
    waiting = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (model[i].phase == ModelReplay && !model[i].in_flight && targets[i].size() != 0 &&
          states[i][0] == TargetLive) begin
        waiting |= servable(targets[i][0]);
      end
    end
    gap = (waiting && !replay_valid) ? gap + 1 : 0;
    if (gap > max_gap) begin
      max_gap = gap;
    end
    check(gap <= MaxGapCycles, "an MSHR that can replay waits with no replay offered");
    check(free_count == MshrCountWidth'(NumMshrs - busy_count()), "free count differs");
  endtask

  function automatic int busy_count();
    int count;
    count = 0;
    for (int i = 0; i < NumMshrs; i++) begin
      count += int'(model[i].phase != ModelFree);
    end
    return count;
  endfunction

  function automatic int count_state(int idx, target_state_e state);
    int count;
    count = 0;
    foreach (states[idx][index]) count += int'(states[idx][index] == state);
    return count;
  endfunction

  // The owed acknowledgement that the offer names
  function automatic int find_owed(int idx);
    foreach (targets[idx][index]) begin
      if (states[idx][index] == TargetOwed && targets[idx][index].port == ack.port &&
          targets[idx][index].tag == ack.tag) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Leave Replay or Ack once no target needs a slot and no acknowledgement is owed
  function automatic void settle(int idx);
    if (model[idx].phase inside {ModelReplay, ModelAck} && count_state(idx, TargetLive) == 0) begin
      model[idx].phase = (count_state(idx, TargetOwed) == 0) ? ModelFree : ModelAck;
    end
  endfunction

  // Apply the cycle's events to the model, as the clock edge does
  task automatic update_models();
    int idx;

    // A sent acknowledgement at the head leaves the list, one per cycle
    for (int i = 0; i < NumMshrs; i++) begin
      if (states[i].size() != 0 && states[i][0] == TargetSent) begin
        void'(targets[i].pop_front());
        void'(states[i].pop_front());
      end
    end

    // Acknowledgement sent
    if (ack_take) begin
      int index;
      idx   = int'(ack.idx);
      index = find_owed(idx);
      if (index >= 0) begin
        states[idx][index] = TargetSent;
      end
      acks_taken++;
      settle(idx);
    end

    // Takes at S0
    if (install_take) begin
      model[int'(install.idx)].phase = ModelInstall;
      installs_taken++;
      installed_writes += count_writes(int'(install.idx), 0);
    end
    if (replay_take) begin
      model[int'(replay.idx)].in_flight = 1'b1;
      replays_taken++;
      port_replayed[replay.target.port] |= !replay.target.write && !replay.target.prefill;
      read_replays += int'(!replay.target.write && !replay.target.prefill);
      write_replays += int'(replay.target.write && !replay.fill_err);
      failed_write_replays += int'(replay.target.write && replay.fill_err);
    end

    // Updates at S2
    if (op_valid_s2) begin
      idx = int'(op_s2.idx);
      case (op_s2.op)
        MshrOpAlloc: begin
          check(model[idx].phase == ModelFree, "allocation of a busy MSHR");
          model[idx].phase = ModelFetch;
          model[idx].line = op_s2.line_addr;
          model[idx].allocating = op_s2.allocating;
          model[idx].fill_err = 1'b0;
          model[idx].in_flight = 1'b0;
          model[idx].beats = 0;
          model[idx].ar_sent = 1'b0;
          targets[idx].delete();
          states[idx].delete();
          targets[idx].push_back(op_s2.target);
          states[idx].push_back(TargetLive);
          allocs++;
        end
        MshrOpMerge: begin
          targets[idx].push_back(op_s2.target);
          states[idx].push_back(TargetLive);
          merges++;
        end
        MshrOpInstalled, MshrOpInstallAck: begin
          if (op_s2.op == MshrOpInstallAck) begin
            void'(targets[idx].pop_front());
            void'(states[idx].pop_front());
          end
          foreach (targets[idx][index]) begin
            if (targets[idx][index].write && states[idx][index] == TargetLive) begin
              states[idx][index] = TargetOwed;
            end
          end
          model[idx].phase = ModelReplay;
          settle(idx);
        end
        MshrOpPop: begin
          void'(targets[idx].pop_front());
          void'(states[idx].pop_front());
          model[idx].in_flight = 1'b0;
          settle(idx);
        end
        default: begin
        end
      endcase
    end

    // Fill reads
    if (ar_valid && ar_ready) begin
      fill_t fill;
      idx = int'(ar_id);
      check(model[idx].phase == ModelFetch && !model[idx].ar_sent && ar_addr == model[idx].line,
            $sformatf("fill read for MSHR %0d out of place", idx));
      model[idx].ar_sent = 1'b1;
      fill.idx = idx;
      fill.due = cycle + fill_latency_min +
          int'($urandom() % (fill_latency_max - fill_latency_min + 1));
      fill.next_beat = 0;
      fills.push_back(fill);
    end
    if (r_valid) begin
      idx = int'(r_id);
      model[idx].fill_err |= r_err;
      model[idx].beats++;
      foreach (fills[index]) begin
        if (fills[index].idx == idx) begin
          fills[index].next_beat++;
          if (fills[index].next_beat == BeatsPerLine) begin
            fills.delete(index);
            model[idx].phase =
                (model[idx].allocating && !model[idx].fill_err) ? ModelReady : ModelReplay;
          end
          break;
        end
      end
    end
  endtask

  // Write targets of an MSHR from a position on
  function automatic int count_writes(int idx, int skip);
    int count;
    count = 0;
    for (int index = skip; index < targets[idx].size(); index++) begin
      count += int'(targets[idx][index].write);
    end
    return count;
  endfunction

  task automatic step();
    @(negedge clk);
    if (percent(credit_flip_percent)) begin
      credit_next[$urandom()%NumPorts] ^= 1'b1;
    end
    credit_ok = credit_next;
    if (random_requests && percent(40)) begin
      add_random_request();
    end
    drive_memory();
    #1;
    drive_pipeline();
    #1;
    check_offers();
    update_models();
    cycle++;
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      step();
    end
  endtask

  // Run until every MSHR is free
  task automatic drain(string phase);
    int start;
    start = cycle;
    while ((busy_count() != 0 || requests.size() != 0 || slot_s1.kind != SlotNone ||
            slot_s2.kind != SlotNone) && cycle - start < DrainLimit) begin
      step();
    end
    step();
    check(busy_count() == 0 && free_count == MshrCountWidth'(NumMshrs), $sformatf(
          "%s: MSHRs busy after %0d cycles", phase, DrainLimit));
  endtask

  function automatic bit both_replaying(line_addr_t first_line, line_addr_t second_line);
    int first;
    int second;
    first  = find_line(first_line);
    second = find_line(second_line);
    return first >= 0 && second >= 0 && model[first].phase == ModelReplay &&
        model[second].phase == ModelReplay;
  endfunction

  // One port without credit: every other target still replays and its MSHR retires
  task automatic test_blocked_port();
    int blocked;
    int write_replays_before;
    int installed_before;
    int acks_before;
    $display("mshr: port 0 without response credit");
    set_traffic(100, 100, 100, 100, 150, 200, 0, 0);
    credit_next = 4'b1110;
    port_replayed = '0;
    write_replays_before = write_replays;
    installed_before = installed_writes;
    acks_before = acks_taken;
    for (int index = 0; index < 6; index++) begin
      add_alloc(next_line, 1'b1, read_target(0));
      add_merge(next_line, index % 2 ? read_target(0) : write_target(3));
      next_line++;
    end
    for (int index = 0; index < 6; index++) begin
      add_alloc(next_line, 1'b1, read_target(1));
      add_merge(next_line, read_target(2));
      next_line++;
    end
    for (int index = 0; index < 3; index++) begin
      add_alloc(next_line, 1'b1, write_target(2));
      repeat (3) add_merge(next_line, write_target(2));
      next_line++;
    end
    for (int index = 0; index < 2; index++) begin
      add_alloc(next_line, 1'b1, prefill_target());
      add_merge(next_line, read_target(1));
      next_line++;
    end
    add_alloc(next_line, 1'b1, read_target(1));
    add_merge(next_line, read_target(0));
    add_merge(next_line, write_target(1));
    next_line++;
    add_alloc(next_line, 1'b1, write_target(3));
    add_merge(next_line, read_target(0));
    add_merge(next_line, write_target(3));
    next_line++;
    run(SettleCycles);

    // Only the MSHRs whose oldest target is a read of port 0 are left
    blocked = 0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (model[i].phase != ModelFree) begin
        mshr_target_t head;
        head = targets[i][0];
        check(states[i][0] == TargetLive, $sformatf("MSHR %0d held by an acknowledgement", i));
        blocked++;
        check(model[i].phase == ModelReplay && !head.write && !head.prefill && head.port == '0,
              $sformatf("MSHR %0d held without a port 0 read", i));
      end
    end
    check(blocked == 8, $sformatf("%0d MSHRs held behind port 0, expected 8", blocked));
    check(!port_replayed[0] && port_replayed[1] && port_replayed[2],
          "reads of port 0 replayed or other ports held back");
    $display("mshr: %0d MSHRs wait for port 0, %0d free", blocked, free_count);

    credit_next = '1;
    drain("blocked port");
    $display("mshr: %0d write targets installed, %0d acknowledged, %0d replayed",
             installed_writes - installed_before, acks_taken - acks_before,
             write_replays - write_replays_before);
    check(installed_writes - installed_before == 18, "write targets not all installed");
    check(acks_taken - acks_before == installed_writes - installed_before,
          "installed write targets not acknowledged once each");
    check(write_replays == write_replays_before, "installed write targets took replay slots");
  endtask

  // An offer whose port loses its credit makes way for another one
  task automatic test_withdraw();
    int wait_cycles;
    bit settled;
    int first;
    int other;
    $display("mshr: offer withdrawn when its port loses credit");
    set_traffic(100, 0, 100, 100, 5, 10, 0, 0);
    credit_next = '1;
    add_alloc(next_line, 1'b1, read_target(0));
    add_alloc(next_line + 1, 1'b1, read_target(1));
    next_line += 2;
    // Wait for both lines to be installed and one of them offered
    wait_cycles = 0;
    settled = 1'b0;
    while (wait_cycles < 200 && !settled) begin
      step();
      wait_cycles++;
      settled = replay_valid && both_replaying(next_line - 2, next_line - 1);
    end
    check(replay_valid && both_replaying(next_line - 2, next_line - 1), "no replay offered");

    // Make the port 0 read the one on offer
    if (replay.target.port != 2'd0) begin
      credit_next[1] = 1'b0;
      repeat (2) step();
      credit_next[1] = 1'b1;
    end
    check(replay_valid && replay.target.port == 2'd0, "port 0 read not offered");
    first = int'(replay.idx);

    // Take away port 0's credit: the offer drops at once, port 1's read follows
    credit_next[0] = 1'b0;
    step();
    check(!replay_valid, "offer still valid after its port lost credit");
    step();
    check(replay_valid && replay.target.port == 2'd1, "port 1 read not offered in its place");
    other = int'(replay.idx);
    check(other != first, "withdrawn offer offered again");

    // Port 1 replays and retires while port 0 waits
    replay_percent = 100;
    run(40);
    check(model[other].phase == ModelFree && model[first].phase == ModelReplay,
          "port 1 read not served while port 0 waits");

    // Port 0 gets its credit back
    credit_next[0] = 1'b1;
    drain("withdraw");
  endtask

  // Random misses, merges, fills, errors and credit
  task automatic test_random(int cycles);
    $display("mshr: random traffic for %0d cycles", cycles);
    random_requests = 1'b1;
    for (int block = 0; block < cycles / 5000; block++) begin
      case (block % 3)
        0: set_traffic(90, 70, 80, 70, 5, 60, 3, 5);
        1: set_traffic(60, 40, 90, 30, 20, 200, 10, 1);
        default: set_traffic(100, 100, 60, 100, 1, 10, 1, 20);
      endcase
      run(5000);
      $display("mshr: cycle %0d, %0d allocations, %0d merges, %0d installs, %0d replays", cycle,
               allocs, merges, installs_taken, replays_taken);
    end
    random_requests = 1'b0;
    credit_next = '1;
    drain("random");
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    gap = 0;
    max_gap = 0;
    next_line = line_addr_t'(34'h1000);
    replays_taken = 0;
    read_replays = 0;
    write_replays = 0;
    failed_write_replays = 0;
    installed_writes = 0;
    acks_taken = 0;
    ack_take = 1'b0;
    installs_taken = 0;
    allocs = 0;
    merges = 0;
    random_requests = 1'b0;
    credit_ok = '1;
    credit_next = '1;
    lookup_addr_s1 = '0;
    read_idx_s2 = '0;
    wake = 1'b0;
    copy_valid = 1'b0;
    copy_mshr = '0;
    copy_data = '0;
    install_take = 1'b0;
    replay_take = 1'b0;
    op_valid_s2 = 1'b0;
    op_s2 = '0;
    wdata_s2 = '0;
    wstrb_s2 = '0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r_id = '0;
    r_beat = 1'b0;
    r_data = '0;
    r_err = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("mshr: seed %0d", seed);
    clear_models();

    rst_n = 1'b0;
    repeat (ResetLength) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_withdraw();
    test_blocked_port();
    test_random(RandomCycles);

    check(
        allocs > 2000 && merges > 500 && read_replays > 1000 && acks_taken > 100 &&
              failed_write_replays > 10,
        "too little traffic");
    check(write_replays == 0, "write targets replayed after an install");
    check(acks_taken == installed_writes, "installed write targets not acknowledged once each");
    $display(
        "mshr: %0d allocations, %0d merges, %0d replays (%0d reads, %0d writes of failed fills), longest wait %0d cycles",
        allocs, merges, replays_taken, read_replays, failed_write_replays, max_gap);
    $display("mshr: %0d write targets installed and acknowledged without a replay slot",
             acks_taken);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "mshr: FAIL");
    end
    $finish;
  end

endmodule
