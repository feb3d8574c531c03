// Error log of the partition control

module lnd_part_err_log
  import lnd_pkg::*;
#(
    parameter int EntryWidth = LineAddrWidth,
    parameter int CountWidth = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [ NumSlices-1:0]                 slice_log_valid,
    input  logic [ NumSlices-1:0][EntryWidth-1:0] slice_log_entry,
    input  logic                                  ctrl_log_clear,
    output logic                                  log_ctrl_any,
    output logic [EntryWidth-1:0]                 log_ctrl_entry,
    output logic [CountWidth-1:0]                 log_ctrl_count
);

  localparam int ErrorsWidth = $clog2(NumSlices + 1);

  logic                   err_any;
  logic [ErrorsWidth-1:0] err_new;
  logic [ EntryWidth-1:0] err_first;
  logic [ EntryWidth-1:0] entry_q;
  logic [ CountWidth-1:0] count_q;
  logic [   CountWidth:0] count_sum;
  logic [ CountWidth-1:0] count_next;
  logic                   log_clear;

  // Count this cycle's errors and find the lowest slice's
  always_comb begin
    err_new   = '0;
    err_first = '0;
    for (int slice = NumSlices - 1; slice >= 0; slice--) begin
      if (slice_log_valid[slice]) begin
        err_new   = err_new + 1'b1;
        err_first = slice_log_entry[slice];
      end
    end
  end

  assign err_any = |slice_log_valid;

  // Clearing the log keeps this cycle's errors as the start of the new one
  assign log_clear = ctrl_log_clear;
  assign count_sum = {1'b0, count_q} + (CountWidth + 1)'(err_new);
  assign count_next = log_clear ? CountWidth'(err_new)
      : count_sum[CountWidth] ? '1 : count_sum[CountWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (err_any || log_clear) begin
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (log_clear || (err_any && count_q == '0)) begin
      entry_q <= err_first;
    end
  end

  assign log_ctrl_any   = err_any;
  assign log_ctrl_entry = entry_q;
  assign log_ctrl_count = count_q;

endmodule
