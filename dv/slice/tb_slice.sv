// Slice testbench

module tb_slice;

  localparam longint unsigned WatchdogCycles = 3_000_000;

  logic clk;
  logic rst_n;
  logic small_finished;
  logic large_finished;
  int small_passed;
  int small_failed;
  int large_passed;
  int large_failed;
  longint unsigned cycle;

  // Small slice: 16 sets, so evictions and set conflicts are frequent
  tb_slice_env #(
      .SliceIndex  (0),
      .SetsPerSlice(16),
      .MemIndex    (0),
      .Seed        (11)
  ) u_small (
      .clk         (clk),
      .rst_n       (rst_n),
      .finished    (small_finished),
      .tests_passed(small_passed),
      .tests_failed(small_failed)
  );

  // Full-size slice
  tb_slice_env #(
      .SliceIndex  (2),
      .SetsPerSlice(1024),
      .MemIndex    (1),
      .Seed        (23)
  ) u_large (
      .clk         (clk),
      .rst_n       (rst_n),
      .finished    (large_finished),
      .tests_passed(large_passed),
      .tests_failed(large_failed)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog: a hang of the whole bench is a failure
  always @(posedge clk) begin
    cycle++;
    if (cycle % 100_000 == 0) begin
      $display(
          "tb_slice: cycle %0d, small slice %0d passed %0d failed, large slice %0d passed %0d failed",
          cycle, small_passed, small_failed, large_passed, large_failed);
    end
    if (cycle >= WatchdogCycles) begin
      $display("%0d passed, %0d failed", small_passed + large_passed,
               small_failed + large_failed + 1);
      $fatal(1, "watchdog: the slice testbench did not finish in %0d cycles", WatchdogCycles);
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (small_finished === 1'b1 && large_finished === 1'b1);
    $display("%0d passed, %0d failed", small_passed + large_passed, small_failed + large_failed);
    if (small_failed + large_failed != 0) $fatal(1, "slice tests failed");
    $finish;
  end

endmodule
