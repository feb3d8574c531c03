// Age matrix of a channel queue

module lnd_dmc_queue_age #(
    parameter int Depth = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [Depth-1:0]            valid,
    input  logic [Depth-1:0]            alloc,
    input  logic [Depth-1:0]            leave,
    output logic [Depth-1:0][Depth-1:0] older
);

  typedef logic [Depth-1:0] vec_t;

  vec_t [Depth-1:0] older_q;
  vec_t             stay;

  // Entries that are still queued after this cycle, other than the new one
  assign stay = valid & ~leave;

  // A new row takes every entry that stays; a row and its column clear when the entry comes or goes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int row = 0; row < Depth; row++) begin
        if (alloc[row]) begin
          older_q[row] <= stay & ~(vec_t'(1) << row);
        end else if (leave[row]) begin
          older_q[row] <= '0;
        end else begin
          older_q[row] <= older_q[row] & ~(alloc | leave);
        end
      end
    end
  end

  assign older = older_q;

endmodule
