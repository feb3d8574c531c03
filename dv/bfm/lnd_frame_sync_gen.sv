// Frame-sync pulse generator

module lnd_frame_sync_gen (
    input  logic clk,
    input  logic rst_n,
    output logic frame_sync
);

  int unsigned period = 0;
  int unsigned countdown = 0;
  bit request = 1'b0;
  longint cycle = 0;
  longint last_sample_cycle = -1;
  int pulses = 0;

  // The cycle count reads the same in every model of the testbench; last_sample_cycle is the edge
  // at which the design samples the last pulse

  initial frame_sync = 1'b0;

  // Start periodic pulses every given number of cycles, or stop them with zero
  function automatic void set_period(int unsigned cycles);
    period = cycles;
    countdown = cycles;
  endfunction

  // One pulse as soon as possible; returns at the edge that samples it
  task automatic pulse();
    int pulses_then;
    pulses_then = pulses;
    request = 1'b1;
    while (pulses == pulses_then) @(posedge clk);
  endtask

  // Drive pulses, one cycle wide
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      frame_sync <= 1'b0;
      countdown  <= period;
    end else if (request || (period != 0 && countdown <= 1)) begin
      frame_sync <= 1'b1;
      request = 1'b0;
      countdown <= period;
      last_sample_cycle <= cycle + 1;
      pulses <= pulses + 1;
    end else begin
      frame_sync <= 1'b0;
      if (countdown != 0) countdown <= countdown - 1;
    end
  end

endmodule
