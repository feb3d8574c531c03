// Scheduler down-counter with a registered zero compare

module lnd_dmc_sched_timer #(
    parameter int Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load,
    input  logic [Width-1:0] load_value,
    output logic             ready
);

  logic [Width-1:0] count_q;
  logic [Width-1:0] count_d;
  logic ready_q;

  // Restart or count down to zero
  always_comb begin
    if (load) begin
      count_d = load_value;
    end else if (count_q != '0) begin
      count_d = count_q - 1'b1;
    end else begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ready_q <= 1'b1;
    end else begin
      count_q <= count_d;
      ready_q <= (count_d == '0);
    end
  end

  assign ready = ready_q;

endmodule
