// Data array test

module lnd_data_array_tb
  import lnd_pkg::*;
#(
    parameter int SetsPerSlice = 16
);

  localparam int NumBanks = 4;
  localparam int SetBits = $clog2(SetsPerSlice);
  localparam int Rows = SetsPerSlice / NumBanks * NumWays;
  localparam int Lines = SetsPerSlice * NumWays;
  localparam int GranuleBits = 64;
  localparam int CodeBits = 72;
  localparam int Cycles = 20000;
  localparam int ResetCycle = Cycles / 2;
  localparam int PoolSize = 96;

  typedef logic [GranulesPerLine-1:0] gran_mask_t;

  logic                       clk;
  logic                       rst_n;
  logic                       req_valid_s3;
  da_req_t                    req_s3;
  logic                       wr_valid_s6;
  da_req_t                    wr_s6;
  logic                       rsp_valid_s5;
  da_rsp_t                    rsp_s5;
  logic                       out_valid;
  logic     [   NumBanks-1:0] out_offer;
  set_idx_t                   out_set;
  way_idx_t                   out_way;
  logic                       out_rsp_valid;
  da_rsp_t                    out_rsp;

  // Reference image, one entry per line of the slice
  logic     [GranuleBits-1:0] model_data     [Lines] [GranulesPerLine];
  logic                       model_poison   [Lines] [GranulesPerLine];
  int                         model_flips    [Lines] [GranulesPerLine];
  logic     [   CodeBits-1:0] model_flip_mask[Lines] [GranulesPerLine];
  bit                         model_written  [Lines];
  int                         pool           [    $];

  // Reads in flight
  typedef struct {
    int         due;
    line_data_t data;
    gran_mask_t gran_en;
    gran_mask_t corrected;
    gran_mask_t uncorrectable;
  } expect_t;
  expect_t expect_queue[$];
  expect_t out_queue[$];

  // Pending read-modify-write halves
  typedef struct {
    int         due;
    int         line;
    gran_mask_t gran_en;
  } rmw_t;
  rmw_t                rmw_queue   [$];

  // Bit flips through the RAM models
  event                flip_event;
  int                  flip_bank;
  int                  flip_column;
  int                  flip_row;
  logic [CodeBits-1:0] flip_mask;

  int                  cycle;
  int                  passed;
  int                  failed;
  int                  reads;
  int                  writes;
  int                  rmws;
  int                  flips;
  int                  readouts;

  lnd_data_array #(
      .SetsPerSlice(SetsPerSlice)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tag_data_req_valid_s3(req_valid_s3),
      .tag_data_req_s3      (req_s3),
      .tag_data_wr_valid_s6 (wr_valid_s6),
      .tag_data_wr_s6       (wr_s6),
      .data_tag_rsp_valid_s5(rsp_valid_s5),
      .data_tag_rsp_s5      (rsp_s5),
      .tag_data_out_offer   (out_offer),
      .tag_data_out_valid   (out_valid),
      .tag_data_out_set     (out_set),
      .tag_data_out_way     (out_way),
      .data_tag_out_valid   (out_rsp_valid),
      .data_tag_out         (out_rsp)
  );

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_flip_bank
    for (genvar column = 0; column < GranulesPerLine; column++) begin : g_flip_column
      always @(flip_event) begin
        if (flip_bank == bank && flip_column == column) begin
          u_dut.g_bank[bank].g_column[column].u_ram.g_array.flip_bits(flip_row, flip_mask);
        end
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic set_idx_t line_set(int line);
    return set_idx_t'(line / NumWays);
  endfunction

  function automatic way_idx_t line_way(int line);
    return way_idx_t'(line % NumWays);
  endfunction

  function automatic int line_bank(int line);
    return (line / NumWays) % NumBanks;
  endfunction

  function automatic int line_row(int line);
    return ((line / NumWays) / NumBanks) * NumWays + (line % NumWays);
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int word = 0; word < LineDataWidth / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  // Expected read result from the image
  function automatic expect_t expect_read(int line, gran_mask_t gran_en, int due);
    expect_t result;
    result.due = due;
    result.gran_en = gran_en;
    result.data = '0;
    result.corrected = '0;
    result.uncorrectable = '0;
    for (int granule = 0; granule < GranulesPerLine; granule++) begin
      if (gran_en[granule]) begin
        result.data[granule*GranuleBits+:GranuleBits] = model_data[line][granule];
        if (model_poison[line][granule] || model_flips[line][granule] >= 2) begin
          result.uncorrectable[granule] = 1'b1;
        end else if (model_flips[line][granule] == 1) begin
          result.corrected[granule] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // Image update for a write of whole granules
  task automatic model_write(int line, gran_mask_t gran_en, gran_mask_t poison, line_data_t data);
    for (int granule = 0; granule < GranulesPerLine; granule++) begin
      if (gran_en[granule]) begin
        model_data[line][granule] = data[granule*GranuleBits+:GranuleBits];
        model_poison[line][granule] = poison[granule];
        model_flips[line][granule] = 0;
        model_flip_mask[line][granule] = '0;
      end
    end
  endtask

  function automatic da_req_t make_req(logic write, int line, gran_mask_t gran_en,
                                       gran_mask_t poison, line_data_t data);
    da_req_t req;
    req.write = write;
    req.set = line_set(line);
    req.way = line_way(line);
    req.gran_en = gran_en;
    req.poison = poison;
    req.data = data;
    return req;
  endfunction

  function automatic gran_mask_t random_granules();
    gran_mask_t mask;
    mask = gran_mask_t'($urandom());
    if ($urandom_range(3) == 0) begin
      mask = '1;
    end
    return mask;
  endfunction

  // Compare a read-out with the oldest expected one
  task automatic check_out_response();
    expect_t expected;
    if (out_queue.size() != 0 && out_queue[0].due == cycle) begin
      expected = out_queue.pop_front();
      if (!out_rsp_valid) begin
        failed++;
        $display("FAIL cycle %0d: read-out response missing", cycle);
      end else begin
        logic ok;
        ok = (out_rsp.corrected === expected.corrected)
            && (out_rsp.uncorrectable === expected.uncorrectable);
        for (int granule = 0; granule < GranulesPerLine; granule++) begin
          if (!expected.uncorrectable[granule]
              && out_rsp.data[granule*GranuleBits+:GranuleBits]
                 !== expected.data[granule*GranuleBits+:GranuleBits]) begin
            ok = 1'b0;
          end
        end
        if (ok) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 10) begin
            $display("FAIL cycle %0d: read-out corrected %b/%b uncorrectable %b/%b", cycle,
                     out_rsp.corrected, expected.corrected, out_rsp.uncorrectable,
                     expected.uncorrectable);
          end
        end
      end
    end else if (out_rsp_valid) begin
      failed++;
      $display("FAIL cycle %0d: unexpected read-out response", cycle);
    end
  endtask

  // Read out a whole line in a bank that no other access of the cycle uses
  task automatic drive_readout(int busy_bank);
    int line;
    out_valid = 1'b0;
    out_offer = '0;
    out_set   = '0;
    out_way   = '0;
    if (pool.size() == 0 || $urandom_range(2) != 0) begin
      return;
    end
    line = pool[$urandom_range(pool.size()-1)];
    if (line_bank(
            line
        ) == busy_bank || (req_valid_s3 && int'(req_s3.set) % NumBanks == line_bank(
            line
        ))) begin
      return;
    end
    foreach (rmw_queue[index]) begin
      if (rmw_queue[index].line == line) begin
        return;
      end
    end
    // Sometimes only offer the line, as the lane does while it waits for the
    // eviction buffer, and expect nothing back
    out_offer = NumBanks'(1) << line_bank(line);
    out_set   = line_set(line);
    out_way   = line_way(line);
    if ($urandom_range(3) == 0) begin
      return;
    end
    out_valid = 1'b1;
    out_queue.push_back(expect_read(line, '1, cycle + 2));
    readouts++;
  endtask

  // Compare a response with the oldest expected read
  task automatic check_response();
    expect_t expected;
    if (expect_queue.size() != 0 && expect_queue[0].due == cycle) begin
      expected = expect_queue.pop_front();
      if (!rsp_valid_s5) begin
        failed++;
        $display("FAIL cycle %0d: read response missing", cycle);
      end else begin
        logic ok;
        ok = (rsp_s5.corrected === expected.corrected)
            && (rsp_s5.uncorrectable === expected.uncorrectable);
        for (int granule = 0; granule < GranulesPerLine; granule++) begin
          if (!expected.uncorrectable[granule]
              && rsp_s5.data[granule*GranuleBits+:GranuleBits]
                 !== expected.data[granule*GranuleBits+:GranuleBits]) begin
            ok = 1'b0;
          end
        end
        if (ok) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 10) begin
            $display("FAIL cycle %0d: gran %b corrected %b/%b uncorrectable %b/%b", cycle,
                     expected.gran_en, rsp_s5.corrected, expected.corrected, rsp_s5.uncorrectable,
                     expected.uncorrectable);
          end
        end
      end
    end else if (rsp_valid_s5) begin
      failed++;
      $display("FAIL cycle %0d: unexpected read response", cycle);
    end
  endtask

  // Flip one more bit of a clean, unpoisoned granule
  task automatic inject_flip();
    int line;
    int granule;
    int position;
    line = pool[$urandom_range(pool.size()-1)];
    granule = $urandom_range(GranulesPerLine - 1);
    if (model_poison[line][granule] || model_flips[line][granule] >= 2) begin
      return;
    end
    do begin
      position = $urandom_range(CodeBits - 1);
    end while (model_flip_mask[line][granule][position]);
    flip_bank = line_bank(line);
    flip_column = granule;
    flip_row = line_row(line);
    flip_mask = CodeBits'(1) << position;
    ->flip_event;
    #0;
    model_flips[line][granule]++;
    model_flip_mask[line][granule][position] = 1'b1;
    flips++;
  endtask

  // One cycle of stimulus, driven after the falling edge
  task automatic drive_cycle(bit allow_new);
    int busy_bank;
    drive_pipeline(allow_new, busy_bank);
    if (allow_new) begin
      drive_readout(busy_bank);
    end else begin
      out_valid = 1'b0;
      out_offer = '0;
    end
  endtask

  // S3 access and S6 write of a cycle, returning the bank of the S6 write
  task automatic drive_pipeline(bit allow_new, output int busy_bank);
    int line;
    gran_mask_t gran_en;
    gran_mask_t poison;
    line_data_t data;
    int choice;

    req_valid_s3 = 1'b0;
    wr_valid_s6 = 1'b0;
    req_s3 = '0;
    wr_s6 = '0;
    busy_bank = -1;

    // S6 write of a read-modify-write that read three cycles ago
    if (rmw_queue.size() != 0 && rmw_queue[0].due == cycle) begin
      rmw_t rmw;
      expect_t old;
      rmw  = rmw_queue.pop_front();
      old  = expect_read(rmw.line, rmw.gran_en, 0);
      data = random_line();
      for (int granule = 0; granule < GranulesPerLine; granule++) begin
        if ($urandom_range(1) == 0) begin
          data[granule*GranuleBits+:GranuleBits] = old.data[granule*GranuleBits+:GranuleBits];
        end
      end
      poison = old.uncorrectable;
      wr_valid_s6 = 1'b1;
      wr_s6 = make_req(1'b1, rmw.line, rmw.gran_en, poison, data);
      model_write(rmw.line, rmw.gran_en, poison, data);
      busy_bank = line_bank(rmw.line);
    end

    if (!allow_new || $urandom_range(9) == 0) begin
      return;
    end

    // Grow the pool with full-line writes, then mix reads, writes and RMWs
    if (pool.size() < PoolSize && $urandom_range(3) == 0) begin
      line = $urandom_range(Lines - 1);
      if (model_written[line] || line_bank(line) == busy_bank) begin
        return;
      end
      data = random_line();
      req_valid_s3 = 1'b1;
      req_s3 = make_req(1'b1, line, '1, '0, data);
      model_write(line, '1, '0, data);
      model_written[line] = 1'b1;
      pool.push_back(line);
      writes++;
      return;
    end
    if (pool.size() == 0) begin
      return;
    end

    line = pool[$urandom_range(pool.size()-1)];
    if (line_bank(line) == busy_bank) begin
      return;
    end
    foreach (rmw_queue[index]) begin
      if (rmw_queue[index].line == line) begin
        return;
      end
    end
    gran_en = random_granules();
    choice  = $urandom_range(9);
    if (choice < 5) begin
      req_valid_s3 = 1'b1;
      req_s3 = make_req(1'b0, line, gran_en, '0, random_line());
      expect_queue.push_back(expect_read(line, gran_en, cycle + 2));
      reads++;
    end else if (choice < 8) begin
      data = random_line();
      poison = ($urandom_range(7) == 0) ? gran_mask_t'($urandom()) : '0;
      req_valid_s3 = 1'b1;
      req_s3 = make_req(1'b1, line, gran_en, poison, data);
      model_write(line, gran_en, poison, data);
      writes++;
    end else begin
      if (gran_en == '0) begin
        gran_en = 8'h01;
      end
      req_valid_s3 = 1'b1;
      req_s3 = make_req(1'b0, line, gran_en, '0, random_line());
      expect_queue.push_back(expect_read(line, gran_en, cycle + 2));
      rmw_queue.push_back('{due: cycle + 3, line: line, gran_en: gran_en});
      reads++;
      rmws++;
    end
    return;
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    reads = 0;
    writes = 0;
    rmws = 0;
    flips = 0;
    readouts = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("data_array: %0d sets, seed %0d", SetsPerSlice, seed);
    for (int line = 0; line < Lines; line++) begin
      model_written[line] = 1'b0;
    end

    rst_n = 1'b0;
    req_valid_s3 = 1'b0;
    wr_valid_s6 = 1'b0;
    req_s3 = '0;
    wr_s6 = '0;
    out_valid = 1'b0;
    out_offer = '0;
    out_set = '0;
    out_way = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      check_response();
      check_out_response();

      // Reset in mid-traffic: reads in flight are lost, the RAM keeps its data
      if (cycle == ResetCycle) begin
        rst_n = 1'b0;
        req_valid_s3 = 1'b0;
        wr_valid_s6 = 1'b0;
        out_valid = 1'b0;
        out_offer = '0;
        #1;
        if (rsp_valid_s5 || out_rsp_valid) begin
          failed++;
          $display("FAIL cycle %0d: response valid in reset", cycle);
        end else begin
          passed++;
        end
        expect_queue.delete();
        out_queue.delete();
        rmw_queue.delete();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        $display("data_array: reset in mid-traffic at cycle %0d", cycle);
      end

      if (pool.size() != 0 && $urandom_range(15) == 0) begin
        inject_flip();
      end
      drive_cycle(1'b1);
      if (cycle % 5000 == 0) begin
        $display("data_array: cycle %0d, %0d reads, %0d writes, %0d RMWs, %0d read-outs, %0d flips",
                 cycle, reads, writes, rmws, readouts, flips);
      end
    end

    // Drain
    repeat (4) begin
      @(negedge clk);
      check_response();
      check_out_response();
      drive_cycle(1'b0);
      cycle++;
    end
    if (expect_queue.size() != 0 || out_queue.size() != 0) begin
      failed++;
      $display("FAIL: %0d reads and %0d read-outs never answered", expect_queue.size(),
               out_queue.size());
    end
    if (reads < 1000 || readouts < 1000 || flips < 100) begin
      failed++;
      $display("FAIL: too little traffic, %0d reads, %0d read-outs and %0d flips", reads, readouts,
               flips);
    end

    $display("data_array: %0d reads, %0d writes, %0d RMWs, %0d read-outs, %0d flips", reads,
             writes, rmws, readouts, flips);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "data_array: FAIL");
    end
    $finish;
  end

endmodule
