// Crossbar unit testbench

module tb_xbar;
  import lnd_pkg::*;

  parameter int InQueueDepth = 4;
  parameter int WriteDataDepth = 2;
  parameter int RspQueueDepth = 3;
  parameter int Cycles = 40000;

  localparam int DrainCycles = 2000;

  logic clk;
  logic rst_n;

  logic [NumPorts-1:0] port_xbar_req_valid;
  slice_idx_t [NumPorts-1:0] port_xbar_req_slice;
  req_flit_t [NumPorts-1:0] port_xbar_req_flit;
  logic [NumPorts-1:0][NumSlices-1:0] xbar_port_req_ready;
  logic [NumPorts-1:0] xbar_port_rsp_valid;
  rsp_beat_t [NumPorts-1:0] xbar_port_rsp_beat;
  logic [NumPorts-1:0][NumSlices-1:0] xbar_port_wack_valid;
  wack_t [NumPorts-1:0][NumSlices-1:0] xbar_port_wack;
  logic [NumSlices-1:0][NumPorts-1:0] xbar_slice_req_valid;
  line_req_t [NumSlices-1:0][NumPorts-1:0] xbar_slice_req;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_req_issue;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_req_commit;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_req_rewind;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_rsp_valid;
  rsp_beat_t [NumSlices-1:0][NumPorts-1:0] slice_xbar_rsp_beat;
  logic [NumSlices-1:0][NumPorts-1:0] xbar_slice_rsp_credit;
  logic [NumSlices-1:0][NumPorts-1:0] slice_xbar_wack_valid;
  wack_t [NumSlices-1:0][NumPorts-1:0] slice_xbar_wack;

  lnd_xbar #(
      .InQueueDepth  (InQueueDepth),
      .WriteDataDepth(WriteDataDepth),
      .RspQueueDepth (RspQueueDepth)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .port_xbar_req_valid  (port_xbar_req_valid),
      .port_xbar_req_slice  (port_xbar_req_slice),
      .port_xbar_req_flit   (port_xbar_req_flit),
      .xbar_port_req_ready  (xbar_port_req_ready),
      .xbar_port_rsp_valid  (xbar_port_rsp_valid),
      .xbar_port_rsp_beat   (xbar_port_rsp_beat),
      .xbar_port_wack_valid (xbar_port_wack_valid),
      .xbar_port_wack       (xbar_port_wack),
      .xbar_slice_req_valid (xbar_slice_req_valid),
      .xbar_slice_req       (xbar_slice_req),
      .slice_xbar_req_issue (slice_xbar_req_issue),
      .slice_xbar_req_commit(slice_xbar_req_commit),
      .slice_xbar_req_rewind(slice_xbar_req_rewind),
      .slice_xbar_rsp_valid (slice_xbar_rsp_valid),
      .slice_xbar_rsp_beat  (slice_xbar_rsp_beat),
      .xbar_slice_rsp_credit(xbar_slice_rsp_credit),
      .slice_xbar_wack_valid(slice_xbar_wack_valid),
      .slice_xbar_wack      (slice_xbar_wack)
  );

  // Reference state
  line_req_t req_expected[NumSlices][NumPorts][$];
  int req_sent_cycle[NumSlices][NumPorts][$];
  int req_issued[NumSlices][NumPorts];
  rsp_beat_t rsp_expected[NumSlices][NumPorts][$];
  int rsp_credits[NumSlices][NumPorts];
  int rsp_priority[NumPorts];
  logic rsp_out_valid[NumPorts];
  rsp_beat_t rsp_out_beat[NumPorts];
  logic credit_out[NumSlices][NumPorts];
  logic wack_out_valid[NumSlices][NumPorts];
  wack_t wack_out[NumSlices][NumPorts];

  // Port generators: the flits of the request in flight and the next one to send
  req_flit_t port_flits[NumPorts][$];
  slice_idx_t port_slice[NumPorts];
  line_req_t port_line[NumPorts];

  // Space of each queue at the start of a cycle: an entry, and a data slot of each half
  bit entry_space[NumPorts][NumSlices];
  bit half_space[NumPorts][NumSlices][BeatsPerLine];

  // Directed traffic: a fixed kind and slice for the next requests of a port, or -1 for random
  int force_write[NumPorts];
  int force_halves[NumPorts];
  int force_slice[NumPorts];
  bit port_quiet[NumPorts];
  bit slice_stall[NumSlices];

  int passed;
  int failed;
  int cycle;
  int sent_requests;
  int two_flit_writes;
  int delivered_beats;
  int rewinds;
  int commits;
  int full_cycles;
  int bypass_issues;
  int issue_rewinds;
  int rsp_pushes;
  int wacks;
  int epoch_pushes;
  int epoch_delivered;
  int reads_past_full_data;
  int writes_held_for_data;

  // Stimulus rates in percent, changed by phase
  int rate_port;
  int rate_issue;
  int rate_commit;
  int rate_rewind;
  int rate_rsp;
  int rate_gap;
  logic draining;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] data;
    for (int word = 0; word < DataWidth / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Make the next line request of a port and the flits that carry it
  task automatic make_request(int port);
    req_hdr_t hdr;
    req_flit_t flit;
    logic [BeatsPerLine-1:0] halves;
    int count;
    hdr.write = (force_write[port] < 0) ? chance(50) : (force_write[port] != 0);
    hdr.line_addr = line_addr_t'({$urandom, $urandom});
    hdr.tag = req_tag_t'($urandom);
    do begin
      halves = BeatsPerLine'($urandom);
    end while (halves == '0);
    if (force_halves[port] > 0) begin
      halves = BeatsPerLine'(force_halves[port]);
    end
    hdr.halves = halves;
    hdr.mask = way_mask_t'($urandom);
    hdr.part = part_id_t'($urandom);
    hdr.stash = chance(20);
    hdr.consume_once = chance(20);
    hdr.partial = chance(20);
    port_slice[port] = (force_slice[port] < 0) ? slice_idx_t'($urandom) :
        slice_idx_t'(force_slice[port]);
    port_line[port].hdr = hdr;
    port_line[port].data = '0;
    port_line[port].strb = '0;
    port_flits[port].delete();
    count = 0;
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (halves[half] && (hdr.write || count == 0)) begin
        flit.hdr = hdr;
        flit.beat = half[0];
        flit.last = 1'b0;
        flit.data = hdr.write ? random_data() : '0;
        flit.strb = hdr.write ? StrbWidth'({$urandom}) : '0;
        port_line[port].data[half*DataWidth+:DataWidth] = flit.data;
        port_line[port].strb[half*StrbWidth+:StrbWidth] = flit.strb;
        port_flits[port].push_back(flit);
        count++;
      end
    end
    port_flits[port][count-1].last = 1'b1;
    if (count > 1) begin
      two_flit_writes++;
    end
  endtask

  // Writes held in a queue that own a data slot of one half
  function automatic int writes_held(int slice, int port, int half);
    int count;
    count = 0;
    for (int entry = 0; entry < req_expected[slice][port].size(); entry++) begin
      if (req_expected[slice][port][entry].hdr.write &&
          req_expected[slice][port][entry].hdr.halves[half]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Note the space of each queue at the start of a cycle
  task automatic sample_ready();
    for (int port = 0; port < NumPorts; port++) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        entry_space[port][slice] = req_expected[slice][port].size() < InQueueDepth;
        for (int half = 0; half < BeatsPerLine; half++) begin
          half_space[port][slice][half] = writes_held(slice, port, half) < WriteDataDepth;
        end
      end
    end
  endtask

  // A read needs an entry, a write also a data slot for each half it writes
  function automatic bit takes(int port, int slice, req_hdr_t hdr);
    bit ok;
    ok = entry_space[port][slice];
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (hdr.write && hdr.halves[half] && !half_space[port][slice][half]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // A queue whose data slots would refuse a write of both halves
  function automatic bit data_full(int port, int slice);
    bit full;
    full = 1'b0;
    for (int half = 0; half < BeatsPerLine; half++) begin
      if (!half_space[port][slice][half]) begin
        full = 1'b1;
      end
    end
    return full;
  endfunction

  // Compare the readies with the flits on the link
  task automatic check_ready(string when);
    for (int port = 0; port < NumPorts; port++) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        automatic req_hdr_t hdr = port_xbar_req_flit[port].hdr;
        check(xbar_port_req_ready[port][slice] === takes(port, slice, hdr), $sformatf(
              "%s: ready of port %0d to slice %0d for a %s of halves %b is %b with %0d requests, %0d and %0d writes of each half held",
              when,
              port,
              slice,
              hdr.write ? "write" : "read",
              hdr.halves,
              xbar_port_req_ready[port][slice],
              req_expected[slice][port].size(),
              writes_held(
                  slice, port, 0
              ),
              writes_held(
                  slice, port, 1
              )
              ));
      end
    end
  endtask

  // Reset the reference state
  task automatic model_reset();
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int port = 0; port < NumPorts; port++) begin
        req_expected[slice][port].delete();
        req_sent_cycle[slice][port].delete();
        req_issued[slice][port] = 0;
        rsp_expected[slice][port].delete();
        rsp_credits[slice][port] = RspQueueDepth;
        credit_out[slice][port] = 1'b0;
        wack_out_valid[slice][port] = 1'b0;
      end
    end
    epoch_pushes = 0;
    epoch_delivered = 0;
    for (int port = 0; port < NumPorts; port++) begin
      rsp_priority[port]  = 0;
      rsp_out_valid[port] = 1'b0;
      port_flits[port].delete();
    end
  endtask

  task automatic drive_idle();
    port_xbar_req_valid   = '0;
    port_xbar_req_slice   = '0;
    port_xbar_req_flit    = '0;
    slice_xbar_req_issue  = '0;
    slice_xbar_req_commit = '0;
    slice_xbar_req_rewind = '0;
    slice_xbar_rsp_valid  = '0;
    slice_xbar_rsp_beat   = '0;
    slice_xbar_wack_valid = '0;
    slice_xbar_wack       = '0;
  endtask

  // Check the outputs of this cycle against the reference
  task automatic check_outputs();
    sample_ready();
    check_ready("before the flits change");
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int port = 0; port < NumPorts; port++) begin
        automatic int waiting = req_expected[slice][port].size();
        automatic int issued = req_issued[slice][port];
        check(xbar_slice_req_valid[slice][port] === (issued < waiting), $sformatf(
              "request valid of slice %0d port %0d is %b with %0d held and %0d issued",
              slice,
              port,
              xbar_slice_req_valid[slice][port],
              waiting,
              issued
              ));
        if (issued < waiting && xbar_slice_req_valid[slice][port]) begin
          check(xbar_slice_req[slice][port] === req_expected[slice][port][issued], $sformatf(
                "request of slice %0d port %0d differs from entry %0d in order", slice, port, issued
                ));
        end
        check(xbar_slice_rsp_credit[slice][port] === credit_out[slice][port], $sformatf(
              "credit of slice %0d port %0d is %b", slice, port, xbar_slice_rsp_credit[slice][port]
              ));
        check(xbar_port_wack_valid[port][slice] === wack_out_valid[slice][port], $sformatf(
              "write ack valid of slice %0d to port %0d is %b",
              slice,
              port,
              xbar_port_wack_valid[port][slice]
              ));
        if (wack_out_valid[slice][port]) begin
          check(xbar_port_wack[port][slice] === wack_out[slice][port], $sformatf(
                "write ack of slice %0d to port %0d differs", slice, port));
        end
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      check(xbar_port_rsp_valid[port] === rsp_out_valid[port], $sformatf(
            "response valid of port %0d is %b", port, xbar_port_rsp_valid[port]));
      if (rsp_out_valid[port]) begin
        check(xbar_port_rsp_beat[port] === rsp_out_beat[port], $sformatf(
              "response beat of port %0d differs from the round-robin choice", port));
        delivered_beats++;
        epoch_delivered++;
      end
    end
  endtask

  // Drive one cycle of random traffic and advance the reference
  task automatic drive_cycle(bit first_after_reset);
    drive_idle();

    // Slices issue, commit and rewind
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int port = 0; port < NumPorts; port++) begin
        automatic int waiting = req_expected[slice][port].size();
        automatic int issued = req_issued[slice][port];
        automatic bit issue = (issued < waiting) && !slice_stall[slice] && chance(rate_issue);
        automatic bit commit = (issued > 0) && !slice_stall[slice] && chance(rate_commit);
        automatic
        bit
        rewind = !commit && (issued > 0) && !draining && !slice_stall[slice] && chance(
            rate_rewind
        );
        if (issue && !rewind && req_sent_cycle[slice][port][issued] == cycle - 1) begin
          bypass_issues++;
        end
        slice_xbar_req_issue[slice][port]  = issue;
        slice_xbar_req_commit[slice][port] = commit;
        slice_xbar_req_rewind[slice][port] = rewind;
        if (rewind) begin
          req_issued[slice][port] = 0;
          rewinds++;
          if (issue) begin
            issue_rewinds++;
          end
        end else begin
          if (commit) begin
            void'(req_expected[slice][port].pop_front());
            void'(req_sent_cycle[slice][port].pop_front());
            req_issued[slice][port]--;
            commits++;
          end
          if (issue) begin
            req_issued[slice][port]++;
          end
        end
      end
    end

    // Ports offer flits; a write's flits are consecutive. Readiness is the one sampled
    // before this cycle's commits, as the queues count them in registers.
    for (int port = 0; port < NumPorts; port++) begin
      if (port_flits[port].size() == 0 && !draining && !port_quiet[port] &&
          (first_after_reset || chance(
              rate_port
          ))) begin
        make_request(port);
      end
      if (port_flits[port].size() != 0 && (first_after_reset || !chance(rate_gap))) begin
        automatic int slice = int'(port_slice[port]);
        automatic bit write = port_flits[port][0].hdr.write;
        port_xbar_req_valid[port] = 1'b1;
        port_xbar_req_slice[port] = port_slice[port];
        port_xbar_req_flit[port]  = port_flits[port][0];
        if (!write && entry_space[port][slice] && data_full(port, slice)) begin
          reads_past_full_data++;
        end
        if (write && entry_space[port][slice] && !takes(port, slice, port_flits[port][0].hdr)) begin
          writes_held_for_data++;
        end
        if (takes(port, slice, port_flits[port][0].hdr)) begin
          void'(port_flits[port].pop_front());
          if (port_flits[port].size() == 0) begin
            req_expected[port_slice[port]][port].push_back(port_line[port]);
            req_sent_cycle[port_slice[port]][port].push_back(cycle);
            sent_requests++;
          end
        end else begin
          full_cycles++;
        end
      end
    end

    // Slices push response beats within their credits and send write acks
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (xbar_slice_rsp_credit[slice][port]) begin
          rsp_credits[slice][port]++;
        end
        check(rsp_credits[slice][port] <= RspQueueDepth, $sformatf(
              "slice %0d port %0d holds %0d credits", slice, port, rsp_credits[slice][port]));
        if (rsp_credits[slice][port] > 0 && !draining && chance(rate_rsp)) begin
          automatic rsp_beat_t beat;
          beat.rob_idx = req_tag_t'($urandom);
          beat.beat = 1'($urandom);
          beat.last = 1'($urandom);
          beat.slverr = 1'($urandom);
          beat.data = random_data();
          beat.data[15:0] = 16'(slice * NumPorts + port);
          slice_xbar_rsp_valid[slice][port] = 1'b1;
          slice_xbar_rsp_beat[slice][port] = beat;
          rsp_expected[slice][port].push_back(beat);
          rsp_credits[slice][port]--;
          rsp_pushes++;
          epoch_pushes++;
        end
        wack_out_valid[slice][port] = !draining && chance(30);
        wack_out[slice][port] = wack_t'($urandom);
        slice_xbar_wack_valid[slice][port] = wack_out_valid[slice][port];
        slice_xbar_wack[slice][port] = wack_out[slice][port];
        if (wack_out_valid[slice][port]) begin
          wacks++;
        end
      end
    end

    // The readies follow the kind of the flit now offered
    #1 check_ready("with the new flits");

    // Each port takes one beat in round-robin order over the slices
    for (int port = 0; port < NumPorts; port++) begin
      rsp_out_valid[port] = 1'b0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        credit_out[slice][port] = 1'b0;
      end
      for (int step = 0; step < NumSlices; step++) begin
        automatic int slice = (rsp_priority[port] + step) % NumSlices;
        if (!rsp_out_valid[port] && rsp_expected[slice][port].size() != 0) begin
          rsp_out_valid[port] = 1'b1;
          rsp_out_beat[port] = rsp_expected[slice][port].pop_front();
          credit_out[slice][port] = 1'b1;
          rsp_priority[port] = (slice + 1) % NumSlices;
        end
      end
    end
  endtask

  // Choose the stimulus rates of a phase
  task automatic set_phase(int phase);
    case (phase % 4)
      0: begin
        rate_port = 60;
        rate_issue = 70;
        rate_commit = 60;
        rate_rewind = 5;
        rate_rsp = 30;
        rate_gap = 10;
      end
      1: begin
        rate_port = 100;
        rate_issue = 15;
        rate_commit = 30;
        rate_rewind = 2;
        rate_rsp = 80;
        rate_gap = 0;
      end
      2: begin
        rate_port = 20;
        rate_issue = 100;
        rate_commit = 90;
        rate_rewind = 10;
        rate_rsp = 10;
        rate_gap = 30;
      end
      default: begin
        rate_port = 90;
        rate_issue = 50;
        rate_commit = 40;
        rate_rewind = 20;
        rate_rsp = 60;
        rate_gap = 5;
      end
    endcase
  endtask

  // One cycle of checks and stimulus
  task automatic step_cycle();
    check_outputs();
    drive_cycle(1'b0);
    @(negedge clk);
    cycle++;
  endtask

  // Send requests of one kind from one port to one stalled slice until its queue holds a
  // number of requests and of writes of each half, and count the flits refused meanwhile.
  // Only this port sends, so every refusal is its own.
  task automatic fill_queue(int port, int slice, bit write, int halves, int target_total,
                            int target_writes[BeatsPerLine], output int refused);
    int start;
    int full_before;
    bit done;
    start = cycle;
    full_before = full_cycles;
    force_write[port] = write;
    force_halves[port] = halves;
    port_quiet[port] = 1'b0;
    while (cycle - start < 200) begin
      done = port_flits[port].size() == 0 && req_expected[slice][port].size() >= target_total;
      for (int half = 0; half < BeatsPerLine; half++) begin
        if (writes_held(slice, port, half) < target_writes[half]) begin
          done = 1'b0;
        end
      end
      if (done) begin
        break;
      end
      step_cycle();
    end
    port_quiet[port] = 1'b1;
    refused = full_cycles - full_before;
  endtask

  // Let the stalled slice issue and commit everything
  task automatic release_slice(int slice);
    int start;
    start = cycle;
    slice_stall[slice] = 1'b0;
    while (cycle - start < 400) begin
      step_cycle();
    end
  endtask

  // Offer one write of some halves for a few cycles and withdraw it if still refused; the link
  // does not require an offered flit to stay
  task automatic offer_write(int port, int halves);
    force_write[port]  = 1;
    force_halves[port] = halves;
    port_quiet[port]   = 1'b0;
    step_cycle();
    port_quiet[port] = 1'b1;
    repeat (5) begin
      step_cycle();
    end
    port_flits[port].delete();
  endtask

  // Reads hold no data slot and pass while every data slot of their queue is held, and a write
  // of one half holds a slot of that half only
  task automatic data_split_test();
    int port;
    int slice;
    int refused;
    int reads_room;
    int slots;
    int held_before;
    int none[BeatsPerLine];
    int full[BeatsPerLine];
    int low_full[BeatsPerLine];
    port = 1;
    slice = 2;
    slots = (WriteDataDepth < InQueueDepth) ? WriteDataDepth : InQueueDepth;
    reads_room = InQueueDepth - slots;
    none = '{default: 0};
    full = '{default: slots};
    low_full = '{slots, 0};
    $display("tb_xbar: data slots of port %0d in slice %0d, %0d entries and %0d slots a half",
             port, slice, InQueueDepth, WriteDataDepth);
    draining = 1'b0;
    rate_port = 100;
    rate_gap = 0;
    rate_issue = 100;
    rate_commit = 100;
    rate_rewind = 0;
    rate_rsp = 0;
    for (int other = 0; other < NumPorts; other++) begin
      port_quiet[other]  = 1'b1;
      force_slice[other] = slice;
    end
    slice_stall[slice] = 1'b1;

    // Reads first, then every data slot still takes a write of both halves
    if (reads_room > 0) begin
      fill_queue(port, slice, 1'b0, 0, reads_room, none, refused);
      check(refused == 0, $sformatf("%0d reads refused with room in the queue", refused));
    end
    fill_queue(port, slice, 1'b1, 3, InQueueDepth, full, refused);
    check(refused == 0, $sformatf("%0d writes refused after %0d reads", refused, reads_room));
    check(req_expected[slice][port].size() == InQueueDepth && writes_held(slice, port, 0
          ) == slots && writes_held(slice, port, 1) == slots, $sformatf(
          "queue holds %0d requests after the reads and writes", req_expected[slice][port].size()));
    release_slice(slice);
    check(req_expected[slice][port].size() == 0, "queue not empty after the first release");
    $display("tb_xbar: cycle %0d, %0d reads and %0d writes of both halves filled the queue", cycle,
             reads_room, slots);

    // Every slot of the lower half taken: a write of that half waits, one of the upper half
    // and reads pass it
    slice_stall[slice] = 1'b1;
    fill_queue(port, slice, 1'b1, 1, slots, low_full, refused);
    check(refused == 0, $sformatf("%0d writes of the lower half refused", refused));
    held_before = req_expected[slice][port].size();
    offer_write(port, 1);
    offer_write(port, 3);
    check(req_expected[slice][port].size() == held_before, $sformatf(
          "write of the lower half taken with %0d of its slots held", writes_held(slice, port, 0)));
    if (reads_room > 0) begin
      offer_write(port, 2);
      check(writes_held(slice, port, 1) == 1, "write of the upper half refused");
    end
    if (reads_room > 1) begin
      fill_queue(port, slice, 1'b0, 0, InQueueDepth, none, refused);
      check(refused == 0, $sformatf("%0d reads refused while the data slots were full", refused));
      check(req_expected[slice][port].size() == InQueueDepth, $sformatf(
            "queue holds %0d requests after reads passed the full data slots",
            req_expected[slice][port].size()
            ));
    end
    release_slice(slice);
    check(req_expected[slice][port].size() == 0, "queue not empty after the second release");
    $display("tb_xbar: cycle %0d, writes of the full half waited while the others passed", cycle);
    for (int other = 0; other < NumPorts; other++) begin
      port_quiet[other]   = 1'b0;
      force_slice[other]  = -1;
      force_write[other]  = -1;
      force_halves[other] = -1;
    end
    draining = 1'b1;
  endtask

  initial begin
    int seed;
    int phase;
    bit first_after_reset;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display(
        "tb_xbar: seed %0d, input queues %0d with %0d data slots, response queues %0d, %0d cycles",
        seed, InQueueDepth, WriteDataDepth, RspQueueDepth, Cycles);
    passed = 0;
    failed = 0;
    cycle = 0;
    draining = 1'b0;
    reads_past_full_data = 0;
    writes_held_for_data = 0;
    for (int port = 0; port < NumPorts; port++) begin
      force_write[port]  = -1;
      force_halves[port] = -1;
      force_slice[port]  = -1;
      port_quiet[port]   = 1'b0;
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      slice_stall[slice] = 1'b0;
    end
    set_phase(0);
    model_reset();
    drive_idle();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1'b1;

    // Random traffic with a reset in the middle
    phase = 0;
    while (cycle < Cycles) begin
      check_outputs();
      drive_cycle(first_after_reset);
      first_after_reset = 1'b0;
      @(negedge clk);
      cycle++;
      if (cycle % 1000 == 0) begin
        phase++;
        set_phase(phase);
      end
      if (cycle % 5000 == 0) begin
        $display("tb_xbar: cycle %0d, %0d requests sent, %0d beats delivered, %0d checks passed",
                 cycle, sent_requests, delivered_beats, passed);
      end
      if (cycle == Cycles / 2) begin
        $display("tb_xbar: reset in mid-traffic at cycle %0d", cycle);
        #2 rst_n = 1'b0;
        drive_idle();
        model_reset();
        repeat (3) begin
          @(negedge clk);
          check(
              xbar_slice_req_valid == '0 && xbar_port_rsp_valid == '0
                && xbar_port_wack_valid == '0 && xbar_slice_rsp_credit == '0,
              "a valid output is high in reset");
        end
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end
    end

    // Drain: no new traffic, every request is issued and committed
    draining = 1'b1;
    rate_issue = 100;
    rate_commit = 100;
    repeat (DrainCycles) begin
      check_outputs();
      drive_cycle(1'b0);
      @(negedge clk);
      cycle++;
    end
    data_split_test();
    check_outputs();
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int port = 0; port < NumPorts; port++) begin
        check(req_expected[slice][port].size() == 0, $sformatf(
              "slice %0d port %0d still holds %0d requests after the drain",
              slice,
              port,
              req_expected[slice][port].size()
              ));
        check(rsp_expected[slice][port].size() == 0, $sformatf(
              "slice %0d port %0d still holds %0d beats after the drain",
              slice,
              port,
              rsp_expected[slice][port].size()
              ));
        check(rsp_credits[slice][port] == RspQueueDepth, $sformatf(
              "slice %0d port %0d ends with %0d credits", slice, port, rsp_credits[slice][port]));
      end
    end

    // The run must have met full queues, rewinds, bypasses and two-flit writes
    check(full_cycles > 0, "no port ever met a full input queue");
    check(rewinds > 0, "no rewind was exercised");
    if (InQueueDepth > 1) begin
      check(issue_rewinds > 0, "no rewind met an issue in the same cycle");
    end
    check(bypass_issues > 0, "no request was issued straight from an empty queue");
    check(two_flit_writes > 0, "no two-flit write was sent");
    check(reads_past_full_data > 0, "no read passed a queue whose data slots were full");
    check(writes_held_for_data > 0, "no write waited for a data slot");
    check(epoch_delivered == epoch_pushes,
          "response beats delivered since the reset differ from the beats pushed");
    $display("tb_xbar: %0d requests, %0d two-flit writes, %0d commits, %0d rewinds", sent_requests,
             two_flit_writes, commits, rewinds);
    $display("tb_xbar: %0d response beats, %0d write acks, %0d cycles with a full queue",
             delivered_beats, wacks, full_cycles);
    $display("tb_xbar: %0d reads taken with the slots of a half full, %0d writes held for a slot",
             reads_past_full_data, writes_held_for_data);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_xbar: FAIL");
    end
    $finish;
  end

endmodule
