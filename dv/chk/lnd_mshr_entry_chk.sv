// MSHR entry checker

module lnd_mshr_entry_chk
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input mshr_phase_e                 phase,
    input logic                        busy,
    input mshr_target_t                head,
    input logic         [NumPorts-1:0] head_credit
);

  logic [NumPorts-1:0] credit_need;

  // Port whose credit the head target needs
  always_comb begin
    credit_need = '0;
    if (!head.write && !head.prefill) begin
      credit_need[head.port] = 1'b1;
    end
  end

  // No replay in flight for a free entry
  assert property (@(posedge clk) disable iff (!rst_n) (phase == MshrFree) |-> !busy)
  else $error("lnd_mshr_entry_chk: a free MSHR has a replay in flight");

  // The kept credit port follows the head target
  assert property (@(posedge clk) disable iff (!rst_n)
      (phase != MshrFree) |-> (head_credit == credit_need))
  else $error("lnd_mshr_entry_chk: credit port out of step with the head target");

endmodule
