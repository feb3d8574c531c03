// Occupancy counter unit testbench

module tb_part_count;
  import lnd_pkg::*;

  parameter int SetsPerSlice = 4;
  parameter int RandomCycles = 20000;

  localparam int SliceLines = SetsPerSlice * NumWays;

  logic clk;
  logic rst_n;
  logic tag_count_inc_valid;
  part_id_t tag_count_inc_part;
  way_mask_t tag_count_dec_ways;
  part_id_t [NumWays-1:0] tag_count_dec_owner;
  part_occ_t count_ctrl_occ;

  lnd_part_count u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .tag_count_inc_valid(tag_count_inc_valid),
      .tag_count_inc_part (tag_count_inc_part),
      .tag_count_dec_ways (tag_count_dec_ways),
      .tag_count_dec_owner(tag_count_dec_owner),
      .count_ctrl_occ     (count_ctrl_occ)
  );

  lnd_part_count_chk #(
      .SetsPerSlice(SetsPerSlice)
  ) u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .inc_valid(u_dut.inc_valid_q),
      .inc_part (u_dut.inc_part_q),
      .dec_ways (u_dut.dec_ways_q),
      .dec_owner(u_dut.dec_owner_q),
      .count    (u_dut.count_q)
  );

  // Lines of the slice as the tag RAM would hold them
  bit line_valid[SetsPerSlice][NumWays];
  part_id_t line_owner[SetsPerSlice][NumWays];

  // Counts after this cycle's events, and the two cycles before
  int model_count[NumParts];
  int expect_next[NumParts];
  int expect_now[NumParts];

  int passed;
  int failed;
  int cycle;
  int incs;
  int decs;
  int multi_decs;
  int full_seen;
  int peak;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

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

  // The counts trail the events by two clock edges: one for the input
  // register, one for the add
  always @(posedge clk) begin : monitor
    if (!rst_n) begin
      for (int part = 0; part < NumParts; part++) begin
        expect_next[part] = 0;
        expect_now[part]  = 0;
      end
    end else begin
      for (int part = 0; part < NumParts; part++) begin
        check(int'(count_ctrl_occ[part]) == expect_now[part], $sformatf(
              "partition %0d count %0d, expected %0d", part, count_ctrl_occ[part], expect_now[part]
              ));
        if (int'(count_ctrl_occ[part]) == SliceLines) begin
          full_seen++;
        end
        if (int'(count_ctrl_occ[part]) > peak) begin
          peak = int'(count_ctrl_occ[part]);
        end
        expect_now[part]  = expect_next[part];
        expect_next[part] = model_count[part];
      end
    end
  end

  // Drive one cycle: an optional install and a set of ways that leave
  task automatic drive(bit inc, int inc_set, int inc_way, part_id_t inc_part, int dec_set,
                       way_mask_t dec_ways);
    tag_count_inc_valid = 1'b0;
    tag_count_inc_part  = part_id_t'($urandom);
    tag_count_dec_ways  = '0;
    for (int way = 0; way < NumWays; way++) begin
      tag_count_dec_owner[way] = part_id_t'($urandom);
    end

    // Lines that leave were valid before this cycle
    for (int way = 0; way < NumWays; way++) begin
      if (dec_ways[way] && line_valid[dec_set][way]) begin
        tag_count_dec_ways[way]  = 1'b1;
        tag_count_dec_owner[way] = line_owner[dec_set][way];
      end
    end
    if (inc && !line_valid[inc_set][inc_way]) begin
      tag_count_inc_valid = 1'b1;
      tag_count_inc_part  = inc_part;
    end

    // Apply them to the slice and the counts
    for (int way = 0; way < NumWays; way++) begin
      if (tag_count_dec_ways[way]) begin
        line_valid[dec_set][way] = 1'b0;
        model_count[line_owner[dec_set][way]]--;
        decs++;
      end
    end
    if ($countones(tag_count_dec_ways) > 1) begin
      multi_decs++;
    end
    if (tag_count_inc_valid) begin
      line_valid[inc_set][inc_way] = 1'b1;
      line_owner[inc_set][inc_way] = inc_part;
      model_count[inc_part]++;
      incs++;
    end
    @(negedge clk);
    cycle++;
  endtask

  task automatic quiet();
    drive(1'b0, 0, 0, '0, 0, '0);
  endtask

  task automatic reset_slice();
    rst_n = 1'b0;
    for (int set = 0; set < SetsPerSlice; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        line_valid[set][way] = 1'b0;
        line_owner[set][way] = '0;
      end
    end
    for (int part = 0; part < NumParts; part++) begin
      model_count[part] = 0;
    end
    tag_count_inc_valid = 1'b0;
    tag_count_dec_ways  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Random installs, evictions and walks that invalidate several ways
  task automatic churn(int cycles, int inc_pct, int walk_pct);
    repeat (cycles) begin
      automatic int set = int'($urandom % SetsPerSlice);
      automatic way_mask_t ways = '0;
      if (chance(walk_pct)) begin
        ways = way_mask_t'($urandom);
      end else if (chance(30)) begin
        ways[$urandom%NumWays] = 1'b1;
      end
      drive(chance(inc_pct), int'($urandom % SetsPerSlice), int'($urandom % NumWays),
            part_id_t'($urandom % 3 == 0 ? 5 : $urandom), set, ways);
    end
  endtask

  // Walk every set and drop every line, with installs behind the walk
  task automatic flush(bit refill);
    for (int set = 0; set < SetsPerSlice; set++) begin
      drive(refill && set > 0, set - 1, int'($urandom % NumWays), part_id_t'($urandom), set, '1);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_part_count: seed %0d, %0d sets, %0d lines", seed, SetsPerSlice, SliceLines);
    passed = 0;
    failed = 0;
    cycle  = 0;
    reset_slice();
    @(negedge clk);

    // Zero after reset
    for (int part = 0; part < NumParts; part++) begin
      check(count_ctrl_occ[part] == '0, $sformatf("partition %0d not zero after reset", part));
    end

    // Random traffic
    $display("tb_part_count: random installs and evictions");
    churn(RandomCycles / 2, 60, 10);

    // Fill the whole slice with one partition
    $display("tb_part_count: fill one partition");
    flush(1'b0);
    for (int set = 0; set < SetsPerSlice; set++) begin
      for (int way = 0; way < NumWays; way++) begin
        drive(1'b1, set, way, 3'd6, 0, '0);
      end
    end
    repeat (3) quiet();
    check(int'(count_ctrl_occ[6]) == SliceLines, $sformatf(
          "full slice counts %0d", count_ctrl_occ[6]));

    // Drop it all, installing behind the walk
    $display("tb_part_count: walk with installs behind it");
    flush(1'b1);
    repeat (3) quiet();

    // More random traffic, then a reset in the middle of it
    $display("tb_part_count: random traffic and reset");
    churn(RandomCycles / 4, 70, 20);
    reset_slice();
    quiet();
    for (int part = 0; part < NumParts; part++) begin
      check(count_ctrl_occ[part] == '0, $sformatf("partition %0d not zero after reset", part));
    end
    churn(RandomCycles / 4, 50, 5);
    repeat (3) quiet();

    check(incs > RandomCycles / 4, "too few installs");
    check(decs > RandomCycles / 4, "too few lines left");
    check(multi_decs > 100, "too few cycles with several lines leaving");
    check(full_seen > 0, "the count never reached the slice's lines");
    $display("tb_part_count: %0d installs, %0d lines left, %0d multi-way cycles, peak %0d", incs,
             decs, multi_decs, peak);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_part_count: FAIL");
    end
    $finish;
  end

endmodule
